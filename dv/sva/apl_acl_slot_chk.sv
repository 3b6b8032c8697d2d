// ACL slot port checker

module apl_acl_slot_chk
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    localparam int unsigned BankIndexWidth = $clog2(AclBanks)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               req_valid,
    input logic                               req_ready,
    input logic          [BankIndexWidth-1:0] req_bank,
    input apl_maint_op_e                      req_op,
    input logic                               rsp_valid
);

  default disable iff (!rst_n || $time == 0);

  logic grant;
  logic write_open;

  assign grant = req_valid && req_ready;

  // Address only the bucket tables and the overflow array
  assert property (@(posedge clk) req_valid |-> 32'(req_bank) <= AclTables)
  else $error("slot request to bank %0d past the overflow array", req_bank);

  // Grant nothing between a write and its answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (grant && req_op == MaintWrite) begin
      write_open <= 1'b1;
    end else if (rsp_valid) begin
      write_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) write_open && !rsp_valid |-> !grant)
  else $error("slot request granted while a write is open");

endmodule
