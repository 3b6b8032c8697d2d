// Route engine bank issue checker

module apl_route_issue_chk
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic          [RouteBanks-1:0] rsp_valid,
    input apl_maint_op_e [RouteBanks-1:0] rsp_op,
    input logic                           read_valid
);

  logic [RouteBanks-1:0] rsp_read;

  for (genvar bank = 0; bank < RouteBanks; bank++) begin : gen_read
    assign rsp_read[bank] = rsp_valid[bank] && rsp_op[bank] == MaintRead;
  end

  // Pass on only read responses that a bank returned
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) read_valid |-> $past(
      rsp_read != '0
  ))
  else $error("read response with no bank read behind it");

endmodule
