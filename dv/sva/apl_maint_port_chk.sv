// Maintenance port checker

module apl_maint_port_chk
  import apl_pkg::*;
#(
    parameter apl_table_t  TABLE_ID  = TableNone,
    parameter int unsigned IN_FLIGHT = BankReadLatency
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              req_valid,
    input logic                              req_ready,
    input apl_maint_op_e                     req_op,
    input logic          [MaintTagWidth-1:0] req_tag,
    input logic                              rsp_valid,
    input apl_maint_op_e                     rsp_op,
    input logic          [MaintTagWidth-1:0] rsp_tag
);

  localparam int unsigned CountWidth = $clog2(IN_FLIGHT + 2);

  logic                              accept;
  logic          [   CountWidth-1:0] in_flight;
  logic          [   CountWidth-1:0] slot;
  logic          [MaintTagWidth-1:0] held_tag   [IN_FLIGHT+1];
  apl_maint_op_e                     held_op    [IN_FLIGHT+1];

  // Hold every check until a reset has been seen
  // Random initial values can give a clock edge at time zero, before the testbench drives rst_n.
  bit                                reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign accept = req_valid && req_ready;

  // Keep the port closed in reset and until init is done
  assert property (@(posedge clk) !rst_n |=> !req_ready)
  else $error("bank %0d: maintenance port ready in reset", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !init_done |-> !req_ready)
  else $error("bank %0d: maintenance port ready before init is done", TABLE_ID);

  // Queue the accepted requests, oldest first
  assign slot = in_flight - CountWidth'(rsp_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountWidth'(accept) - CountWidth'(rsp_valid);
    end
    if (rsp_valid) begin
      for (int index = 0; index < IN_FLIGHT; index++) begin
        held_tag[index] <= held_tag[index+1];
        held_op[index]  <= held_op[index+1];
      end
    end
    if (accept && 32'(slot) <= IN_FLIGHT) begin
      held_tag[slot] <= req_tag;
      held_op[slot]  <= req_op;
    end
  end

  // Answer every accepted request once, in order, with no more waiting than the bank can hold
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rsp_valid |-> in_flight != '0)
  else $error("bank %0d: maintenance response without a request", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_valid |-> rsp_tag == held_tag[0] && rsp_op == held_op[0])
  else $error("bank %0d: maintenance response out of request order", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(in_flight) <= IN_FLIGHT)
  else $error("bank %0d: %0d maintenance requests in flight", TABLE_ID, in_flight);

endmodule
