// FIFO occupancy checker

module apl_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1),
    // The simulator sums a cover point over every instance of one parameter set, so WIDTH only
    // gives queues of one depth but different entries a point of their own
    // verilator lint_off UNUSEDPARAM
    parameter int WIDTH = 1
    // verilator lint_on UNUSEDPARAM
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Refuse input when full
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) push |-> count < COUNT_WIDTH'(DEPTH))
  else $error("push while full");

  // Offer output only when holding data
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) out_valid |-> count != '0)
  else $error("output valid while empty");

  // Stay within depth, where the count width allows more
  if (DEPTH < 2 ** COUNT_WIDTH - 1) begin : gen_depth_bound
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) count <= COUNT_WIDTH'(DEPTH))
    else $error("count %0d above depth", count);
  end

  // Follow pushes and pops
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) 1'b1 |=> count == $past(
      count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop)
  ))
  else $error("count %0d does not follow pushes and pops", count);

  // Cover a full queue
  cover_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) count == COUNT_WIDTH'(DEPTH) && in_valid);

endmodule
