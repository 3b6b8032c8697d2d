// Walk stage test harness

module apl_walk_stage_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input logic clk,
    input logic rst_n,

    input apl_walk_context_t                    context_in,
    input logic                                 node_valid_in,
    input logic              [NodePtrWidth-1:0] node_addr_in,

    output logic                     slot_read,
    output logic                     slot_commit,
    output logic [ NodePtrWidth-1:0] slot_addr,
    input  logic [NodeWordWidth-1:0] slot_data,
    input  logic                     slot_single_error,
    input  logic                     slot_double_error,

    output apl_walk_context_t                    context_out,
    output logic                                 node_valid_out,
    output logic              [NodePtrWidth-1:0] node_addr_out
);

  apl_lookup_if #(
      .ADDR_W(bank_address_width(STAGE)),
      .DATA_W(NodeWordWidth)
  ) slot ();

  apl_walk_stage #(
      .TABLE_ID (node_table(STAGE)),
      .DEPTH    (NodeDepth[STAGE]),
      .NIBBLE   (STAGE + 1),
      .LAST     (STAGE == Stages),
      .IPV4_LAST(STAGE >= Ipv4LastStage)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .context_in    (context_in),
      .node_valid_in (node_valid_in),
      .node_addr_in  (node_addr_in),
      .slot          (slot),
      .context_out   (context_out),
      .node_valid_out(node_valid_out),
      .node_addr_out (node_addr_out),
      .next_reserve  ()
  );

  // Stand in for the bank
  assign slot_read = slot.read;
  assign slot_commit = slot.commit;
  assign slot_addr = NodePtrWidth'(slot.addr);
  assign slot.data = slot_data;
  assign slot.single_error = slot_single_error;
  assign slot.double_error = slot_double_error;

endmodule
