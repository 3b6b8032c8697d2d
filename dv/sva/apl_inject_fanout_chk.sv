// Injection fan-out checker

module apl_inject_fanout_chk
  import apl_pkg::*;
#(
    parameter int unsigned TARGETS = 2,
    parameter bit ANSWER_UNOWNED = 1'b0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          upstream_valid,
    input logic                          upstream_done,
    input logic                          child_valid,
    input logic [           TARGETS-1:0] owned,
    input logic [           TARGETS-1:0] done,
    input logic [InjectLatencyWidth-1:0] latency       [TARGETS],
    input logic [InjectLatencyWidth-1:0] deepest
);

  localparam int unsigned LatencyLimit = 2 ** InjectLatencyWidth - 3;

  bit                            reset_seen;
  logic [InjectLatencyWidth-1:0] since;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Count the cycles since the request reached the children
  always_ff @(posedge clk) begin
    if (!rst_n || !child_valid) since <= '0;
    else if (since != '1) since <= since + 1'b1;
  end

  // Keep every latency in range, so that the sum above it cannot wrap
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(deepest) <= LatencyLimit)
  else $error("injection fan-out: target latency %0d past the limit %0d", deepest, LatencyLimit);

  // Raise owned no later than each child declares
  // A child declares its slowest path, so a shallower target below it can answer earlier.
  for (genvar index = 0; index < TARGETS; index++) begin : gen_child
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
        owned[index]
    ) |-> child_valid && since <= latency[index])
    else
      $error(
          "injection fan-out: child %0d owned %0d cycles after valid, declared %0d",
          index,
          since,
          latency[index]
      );
  end

  // Let one child at most own a request, and answer only while it is asked for
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(owned))
  else $error("injection fan-out: two children own one request");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |done |-> child_valid)
  else $error("injection fan-out: child done while no request is held");

  // Answer each request at the register side exactly once
  if (ANSWER_UNOWNED) begin : gen_source_side
    logic answered;

    always_ff @(posedge clk) begin
      if (!rst_n || !upstream_valid) answered <= 1'b0;
      else if (upstream_done) answered <= 1'b1;
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        upstream_done |-> upstream_valid && !answered)
    else $error("injection fan-out: done given twice, or without a request");
  end

endmodule
