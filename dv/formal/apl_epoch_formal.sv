// Reclamation safety harness

module apl_epoch_formal
  import apl_pkg::*;
#(
    parameter int unsigned IN_FLIGHT_LIMIT = 4,
    localparam int unsigned InFlightWidth = $clog2(IN_FLIGHT_LIMIT + 1),
    localparam int unsigned TotalWidth = $clog2(Epochs * IN_FLIGHT_LIMIT + 1),
    localparam int unsigned DeferredCountWidth = $clog2(DeferredFreeDepth + 1)
) (
    input logic clk,

    // Lookups entering and leaving their last table read
    input logic                  enter,
    input logic                  retire,
    input logic [EpochWidth-1:0] retire_epoch,

    // Commit sequencer
    input logic                        advance,
    input logic                        free_valid,
    input logic [AllocatorIdWidth-1:0] free_allocator,

    // Allocators
    input logic [Allocators-1:0] release_ready,
    input logic [Allocators-1:0] release_busy
);

  apl_epoch_if epoch ();

  logic                               rst_n = 1'b0;
  logic                               past_valid = 1'b0;
  logic      [     InFlightWidth-1:0] in_flight         [Epochs];
  logic      [     InFlightWidth-1:0] in_flight_next    [Epochs];
  logic      [     InFlightWidth-1:0] reader            [Epochs] [Epochs];
  logic      [        TotalWidth-1:0] total;
  logic      [        EpochWidth-1:0] current;
  logic                               push;
  logic                               pop;
  logic      [        EpochWidth-1:0] release_epoch;
  logic                               readers_gone;
  logic                               wrapped;
  apl_free_t                          free;
  logic                               free_ready;
  logic      [        Allocators-1:0] release_valid;
  logic      [    BlockAddrWidth-1:0] release_addr;
  logic      [    SizeClassWidth-1:0] release_size;
  logic                               epoch_can_advance;
  logic                               frees_pending;
  logic      [        Allocators-1:0] allocator_pending;
  logic      [DeferredCountWidth-1:0] deferred_level;

  // Note a full turn of the epoch counter
  always_ff @(posedge clk) begin
    if (!rst_n) wrapped <= 1'b0;
    else if (advance && current == EpochWidth'(Epochs - 1)) wrapped <= 1'b1;
  end

  // Hold reset for the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end

  // Keep the lookup load and the sequencer within their rules
  always_comb begin
    total = '0;
    for (int e = 0; e < Epochs; e++) total = total + TotalWidth'(in_flight[e]);
  end

  always_comb begin
    if (rst_n) begin
      assume (!enter || total < TotalWidth'(IN_FLIGHT_LIMIT));
      assume (!retire || in_flight[retire_epoch] != '0);
      assume (!advance || epoch_can_advance);
      assume (int'(free_allocator) < Allocators);
    end
  end

  // Model the front end with its own lookup counts
  always_comb begin
    for (int e = 0; e < Epochs; e++) begin
      in_flight_next[e] = in_flight[e] + InFlightWidth'(enter && current == EpochWidth'(e))
          - InFlightWidth'(retire && retire_epoch == EpochWidth'(e));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      for (int e = 0; e < Epochs; e++) in_flight[e] <= '0;
    end else begin
      if (advance) current <= current + EpochWidth'(1);
      for (int e = 0; e < Epochs; e++) in_flight[e] <= in_flight_next[e];
    end
  end

  assign epoch.current = current;

  for (genvar e = 0; e < Epochs; e++) begin : gen_busy
    assign epoch.busy[e] = in_flight[e] != '0;
  end

  // File frees under the current epoch
  assign push = free_valid && free_ready;

  assign free.allocator = free_allocator;
  assign free.addr = '0;
  assign free.size_class = '0;

  // Count, per filing epoch, the lookups that entered by its latest filing
  // Every block filed under an epoch can only be read by these lookups. A retire is charged to
  // the oldest lookup of its epoch, because lookups leave in entry order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < Epochs; f++) begin
        for (int e = 0; e < Epochs; e++) reader[f][e] <= '0;
      end
    end else begin
      for (int f = 0; f < Epochs; f++) begin
        for (int e = 0; e < Epochs; e++) begin
          if (push && current == EpochWidth'(f)) begin
            reader[f][e] <= in_flight_next[e];
          end else if (retire && retire_epoch == EpochWidth'(e) && reader[f][e] != '0) begin
            reader[f][e] <= reader[f][e] - 1'b1;
          end
        end
      end
    end
  end

  apl_epoch_unit u_epoch_unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch            (epoch),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free             (free),
      .free_epoch       (current),
      .release_valid    (release_valid),
      .release_ready    (release_ready),
      .release_addr     (release_addr),
      .release_size     (release_size),
      .release_busy     (release_busy),
      .epoch_can_advance(epoch_can_advance),
      .frees_pending    (frees_pending),
      .allocator_pending(allocator_pending),
      .deferred_level   (deferred_level)
  );

  assign pop = |(release_valid & release_ready);
  assign release_epoch = u_epoch_unit.head.epoch;

  always_comb begin
    readers_gone = 1'b1;
    for (int e = 0; e < Epochs; e++) if (reader[release_epoch][e] != '0) readers_gone = 1'b0;
  end

  // Check every release against the readers of its epoch
  always_ff @(posedge clk) begin
    if (past_valid) begin
      assert ((release_valid & (release_valid - 1'b1)) == '0);
      assert (!pop || readers_gone);
      assert (deferred_level <= DeferredCountWidth'(DeferredFreeDepth));
    end
  end

  // Reach a release that passes newer lookups and one that follows an epoch wrap
  always_ff @(posedge clk) begin
    if (past_valid) begin
      cover (pop && total != '0);
      cover (pop && wrapped);
    end
  end

  // Check the lookup model, which makes the release check inductive
  // A reader of a filing epoch is at least as far behind the current epoch as the filing epoch.
  always_ff @(posedge clk) begin
    if (past_valid) begin
      assert (total <= TotalWidth'(IN_FLIGHT_LIMIT));
      for (int f = 0; f < Epochs; f++) begin
        for (int e = 0; e < Epochs; e++) begin
          assert (reader[f][e] <= in_flight[e]);
          assert (reader[f][e] == '0
                  || EpochWidth'(current - EpochWidth'(e)) >= EpochWidth'(current - EpochWidth'(f)));
        end
      end
    end
  end

endmodule
