// Epoch unit and deferred-free queue

module apl_epoch_unit
  import apl_pkg::*;
#(
    localparam int unsigned DeferredCountWidth = $clog2(DeferredFreeDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Epoch state kept by the front end
    apl_epoch_if.observer epoch,

    // Frees filed by the commit sequencer
    input  logic                       free_valid,
    output logic                       free_ready,
    input  apl_free_t                  free,
    input  logic      [EpochWidth-1:0] free_epoch,

    // Releases, one port per allocator id
    output logic [    Allocators-1:0] release_valid,
    input  logic [    Allocators-1:0] release_ready,
    output logic [BlockAddrWidth-1:0] release_addr,
    output logic [SizeClassWidth-1:0] release_size,
    input  logic [    Allocators-1:0] release_busy,

    // Reclamation state
    output logic                          epoch_can_advance,
    output logic                          frees_pending,
    output logic [        Allocators-1:0] allocator_pending,
    output logic [DeferredCountWidth-1:0] deferred_level
);

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    apl_free_t             free;
  } entry_t;

  entry_t                          head;
  logic                            head_valid;
  logic                            push;
  logic                            pop;
  logic   [        EpochWidth-1:0] head_lag;
  logic                            older_busy;
  logic                            releasable;
  logic   [        EpochWidth-1:0] next_epoch;
  logic   [DeferredCountWidth-1:0] epoch_count    [    Epochs];
  logic   [DeferredCountWidth-1:0] allocator_count[Allocators];

  // Queue the frees in filing order
  apl_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DeferredFreeDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  ({free_epoch, free}),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (deferred_level)
  );

  assign push = free_valid && free_ready;

  // Release the head once its epoch and every older one have drained
  // The lag of an epoch is its distance behind the current one, so the epochs from current + 1
  // forward to the head's are those with a lag at least the head's.
  assign head_lag = epoch.current - head.epoch;

  always_comb begin
    older_busy = 1'b0;
    for (int e = 0; e < Epochs; e++) begin
      if (epoch.busy[e] && epoch.current - EpochWidth'(e) >= head_lag) older_busy = 1'b1;
    end
  end

  assign releasable = head_valid && head_lag != '0 && !older_busy;

  always_comb begin
    for (int allocator = 0; allocator < Allocators; allocator++) begin
      release_valid[allocator] = releasable && head.free.allocator == AllocatorIdWidth'(allocator);
    end
  end

  assign release_addr = head.free.addr;
  assign release_size = head.free.size_class;
  assign pop = |(release_valid & release_ready);

  // Count entries by epoch and by allocator
  for (genvar e = 0; e < Epochs; e++) begin : gen_epoch
    logic filed;
    logic released;

    assign filed = push && free_epoch == EpochWidth'(e);
    assign released = pop && head.epoch == EpochWidth'(e);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        epoch_count[e] <= '0;
      end else begin
        epoch_count[e] <= epoch_count[e] + DeferredCountWidth'(filed)
            - DeferredCountWidth'(released);
      end
    end
  end

  for (genvar allocator = 0; allocator < Allocators; allocator++) begin : gen_allocator
    logic filed;

    assign filed = push && free.allocator == AllocatorIdWidth'(allocator);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        allocator_count[allocator] <= '0;
      end else begin
        allocator_count[allocator] <= allocator_count[allocator]
            + DeferredCountWidth'(filed) - DeferredCountWidth'(release_valid[allocator] && pop);
      end
    end

    assign allocator_pending[allocator] = allocator_count[allocator] != '0;
  end

  // Let the epoch advance only onto an epoch with no lookups and no frees
  assign next_epoch = epoch.current + EpochWidth'(1);
  assign epoch_can_advance = !epoch.busy[next_epoch] && epoch_count[next_epoch] == '0;

  assign frees_pending = deferred_level != '0 || release_busy != '0;

endmodule
