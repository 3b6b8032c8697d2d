// ECC injection fan-out

module apl_inject_fanout
  import apl_pkg::*;
#(
    parameter int unsigned TARGETS = 2,
    // Set only where no other unit can own the request, at the register block's side.
    parameter bit ANSWER_UNOWNED = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
          apl_inject_if.target upstream,
          apl_inject_if.source downstream[TARGETS]
);

  localparam int unsigned WaitWidth = InjectLatencyWidth + 1;
  localparam int unsigned LatencySteps = 2 ** InjectLatencyWidth - 1;

  logic                                valid_q;
  logic       [                   1:0] flip_count_q;
  logic       [                   4:0] lane_q;
  apl_table_t                          table_q;
  logic                                allocator_q;
  logic       [    TableAddrWidth-1:0] addr_q;

  logic       [           TARGETS-1:0] owned;
  logic       [           TARGETS-1:0] done;
  logic       [           TARGETS-1:0] skipped;
  logic       [InjectLatencyWidth-1:0] latency      [TARGETS];
  logic       [      LatencySteps-1:0] longer;
  logic       [InjectLatencyWidth-1:0] deepest;
  logic                                unowned;
  logic                                owned_q;
  logic                                done_q;
  logic                                skipped_q;

  // Register the request
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= upstream.valid;
  end

  always_ff @(posedge clk) begin
    flip_count_q <= upstream.flip_count;
    lane_q       <= upstream.lane;
    table_q      <= upstream.table_id;
    allocator_q  <= upstream.allocator;
    addr_q       <= upstream.addr;
  end

  // Broadcast the request
  for (genvar index = 0; index < TARGETS; index++) begin : gen_target
    assign downstream[index].valid = valid_q;
    assign downstream[index].flip_count = flip_count_q;
    assign downstream[index].lane = lane_q;
    assign downstream[index].table_id = table_q;
    assign downstream[index].allocator = allocator_q;
    assign downstream[index].addr = addr_q;

    assign owned[index] = downstream[index].owned;
    assign done[index] = downstream[index].done;
    assign skipped[index] = downstream[index].skipped;
    assign latency[index] = downstream[index].owned_latency;
  end

  // Find the deepest target's latency through a thermometer code
  // A chain of compares across 16 children took 30 logic levels from ports that are constants of
  // the build but not of a layout unit.
  always_comb begin
    longer = '0;
    for (int index = 0; index < TARGETS; index++) begin
      for (int step = 0; step < LatencySteps; step++) begin
        longer[step] |= latency[index] > InjectLatencyWidth'(step);
      end
    end
    deepest = '0;
    for (int step = 0; step < LatencySteps; step++) begin
      if (longer[step]) deepest = InjectLatencyWidth'(step + 1);
    end
  end

  // Add the request and answer flops, and register the sum although it is a constant of the build
  // The fan-outs sit in different layout units, where the children's latencies are ports. Reset
  // holds it at 0, and it settles within the depth of the tree, long before init ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upstream.owned_latency <= '0;
    end else begin
      upstream.owned_latency <= deepest + InjectLatencyWidth'(2);
    end
  end

  // Complete a request that no target owns once the deepest target has answered
  if (ANSWER_UNOWNED) begin : gen_answer_unowned
    logic [WaitWidth-1:0] waited;
    logic [WaitWidth-1:0] decision;

    // Count one cycle past the decision, so that it is taken exactly once per request
    assign decision = WaitWidth'(deepest) + WaitWidth'(1);

    always_ff @(posedge clk) begin
      if (!rst_n || !upstream.valid) waited <= '0;
      else if (waited <= decision) waited <= waited + WaitWidth'(1);
    end

    assign unowned = upstream.valid && waited == decision && !(|owned);
  end else begin : gen_pass_answer
    assign unowned = 1'b0;
  end

  // Register the gathered answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q   <= 1'b0;
      done_q    <= 1'b0;
      skipped_q <= 1'b0;
    end else begin
      owned_q   <= |owned;
      done_q    <= |done || unowned;
      skipped_q <= |skipped || unowned;
    end
  end

  assign upstream.owned   = owned_q;
  assign upstream.done    = done_q;
  assign upstream.skipped = skipped_q;

endmodule
