// Valid-ready handshake checker

module apl_handshake_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Hold valid until accepted
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  // Hold data while stalled
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid && !ready |=> $stable(
      data
  ))
  else $error("data changed while valid and not ready");

  // Keep valid known out of reset
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !$isunknown(valid))
  else $error("valid is unknown");

endmodule
