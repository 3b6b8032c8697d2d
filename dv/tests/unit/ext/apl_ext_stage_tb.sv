// Extension stage test harness

module apl_ext_stage_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    parameter int unsigned STAGE = ExtFirstStage,
    localparam int unsigned BankAddrWidth = width_of(ExtDepth),
    localparam apl_table_t TableId = ext_table(STAGE)
) (
    input logic clk,
    input logic rst_n,

    input  apl_walk_context_t                    context_in,
    input  logic                                 node_valid_in,
    input  logic              [NodePtrWidth-1:0] node_addr_in,
    input  logic                                 slot_reserve,
    output apl_walk_context_t                    context_out,
    output logic                                 node_valid_out,
    output logic              [NodePtrWidth-1:0] node_addr_out,
    output logic                                 slot_read,
    output logic                                 slot_commit,

    input  logic                     req_valid,
    output logic                     req_ready,
    input  logic [              1:0] req_op,
    input  logic [BankAddrWidth-1:0] req_addr,
    input  logic [NodeWordWidth-1:0] req_data,
    output logic                     rsp_valid,
    output logic [              1:0] rsp_op,
    output logic [NodeWordWidth-1:0] rsp_data,
    output logic [              1:0] rsp_ecc,
    output logic                     staged,
    output logic                     commit_done,

    input  logic                          inject_valid,
    input  logic [                   1:0] inject_flip_count,
    input  logic [      TableIdWidth-1:0] inject_table,
    input  logic [    TableAddrWidth-1:0] inject_addr,
    output logic                          inject_done,
    output logic                          inject_skipped,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                          init_done,

    output logic                      error_valid,
    output logic                      error_double,
    output logic [TableAddrWidth-1:0] error_addr
);

  apl_lookup_if #(
      .ADDR_W(BankAddrWidth),
      .DATA_W(NodeWordWidth)
  ) slot ();

  apl_maint_if #(
      .ADDR_W(BankAddrWidth),
      .DATA_W(NodeWordWidth)
  ) maint ();

  apl_inject_if inject ();

  apl_bank_error_t error;
  // verilator lint_off UNUSEDSIGNAL
  logic inject_owned;
  apl_error_source_e error_source;
  // verilator lint_on UNUSEDSIGNAL

  // Stage and bank as the extension builds them
  apl_walk_stage #(
      .TABLE_ID (TableId),
      .DEPTH    (ExtDepth),
      .NIBBLE   (STAGE - 1),
      .LAST     (STAGE == ExtLastStage),
      .IPV4_LAST(STAGE == ExtLastStage)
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

  apl_table_bank #(
      .TABLE_ID(TableId),
      .DEPTH   (ExtDepth),
      .DATA_W  (NodeWordWidth)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (slot),
      .maint         (maint),
      .inject        (inject),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

  // Flatten the slot, maintenance and injection ports
  // The stage before reserves this stage's slot, so the testbench drives it.
  assign slot.reserve = slot_reserve;
  assign slot_read = slot.read;
  assign slot_commit = slot.commit;

  assign maint.req_valid = req_valid;
  assign req_ready = maint.req_ready;
  assign maint.req_op = apl_maint_op_e'(req_op);
  assign maint.req_addr = req_addr;
  assign maint.req_data = req_data;
  assign maint.req_tag = '0;
  assign rsp_valid = maint.rsp_valid;
  assign rsp_op = maint.rsp_op;
  assign rsp_data = maint.rsp_data;
  assign rsp_ecc = maint.rsp_ecc;
  assign staged = maint.staged;
  assign commit_done = maint.commit_done;

  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane = '0;
  assign inject.table_id = apl_table_t'(inject_table);
  assign inject.allocator = 1'b0;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  assign error_valid = error.valid;
  assign error_double = error.double_error;
  assign error_addr = error.addr;
  assign error_source = error.source;

endmodule
