// ACL lookup testbench wrapper

module apl_acl_lookup_tb
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    localparam int unsigned Ports = AclBanks + 1,
    localparam int unsigned PortSelectWidth = 5,
    localparam int unsigned ActionWidth = $bits(apl_acl_action_t),
    localparam int unsigned BucketWordWidth = $bits(apl_acl_bucket_word_t),
    localparam int unsigned RuleWordWidth = $bits(apl_rule_word_t),
    localparam int unsigned SlotWidth = $bits(apl_acl_slot_t),
    localparam int unsigned MaintAddrWidth = 16,
    localparam int unsigned BankIndexWidth = $clog2(AclBanks),
    localparam int unsigned SlotAddrWidth = AclBucketAddrWidth > AclOverflowAddrWidth ?
        AclBucketAddrWidth : AclOverflowAddrWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                         key_valid,
    input logic       [AclKeyWidth-1:0] key,
    input logic                         token_valid,
    input apl_table_t                   token_table,
    input logic                         token_advance,

    input  logic [ActionWidth-1:0] default_action,
    output logic                   acl_hit,
    output logic [RuleIdWidth-1:0] acl_rule_id,
    output logic [ActionWidth-1:0] acl_action,
    output logic                   acl_ecc_error,

    // One request port, steered to bucket table p, the rule table (p = 2G), the overflow array
    // (p = 2G + 1) or a slot bank index past it
    input  logic [PortSelectWidth-1:0] maint_select,
    input  logic                       maint_req_valid,
    output logic                       maint_req_ready,
    input  logic [                1:0] maint_req_op,
    input  logic [ MaintAddrWidth-1:0] maint_req_addr,
    input  logic [                1:0] maint_req_slice,
    input  logic [BucketWordWidth-1:0] maint_req_data,
    input  logic [  MaintTagWidth-1:0] maint_req_tag,
    output logic [          Ports-1:0] maint_rsp_valid,
    output logic [                1:0] maint_rsp_op,
    output logic [  MaintTagWidth-1:0] maint_rsp_tag,
    output logic [BucketWordWidth-1:0] maint_rsp_data,
    output logic [                1:0] maint_rsp_ecc,
    output logic [          Ports-1:0] maint_staged,
    output logic [          Ports-1:0] maint_commit_done,

    input logic                   pattern_write_valid,
    input logic [            2:0] pattern_write_group,
    input logic [AclKeyWidth-1:0] pattern_write_value,

    input  logic                                     inject_valid,
    input  logic            [                   1:0] inject_flip_count,
    input  logic            [                   4:0] inject_lane,
    input  apl_table_t                               inject_table,
    input  logic            [    TableAddrWidth-1:0] inject_addr,
    output logic                                     inject_owned,
    output logic                                     inject_done,
    output logic                                     inject_skipped,
    input  logic            [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                     init_done,
    output apl_bank_error_t [          AclBanks-1:0] error
);

  logic reset_held;

  // Hold the unit in reset until the test releases it. The simulator starts from random values
  // and can see a clock edge before the test writes its first input.
  initial reset_held = 1'b1;

  apl_side_if side ();
  apl_inject_if inject ();

  apl_acl_slot_if slot ();

  apl_maint_if #(
      .ADDR_W(AclRuleAddrWidth),
      .DATA_W(RuleWordWidth)
  ) rule_maint ();

  localparam int unsigned RulePort = AclTables;
  localparam int unsigned OverflowPort = AclTables + 1;

  logic rule_selected;
  logic [BankIndexWidth-1:0] slot_bank;
  logic [BankIndexWidth-1:0] answer_bank;

  // Steer the rule port's number to the rule table and every other number to the slot port, those
  // above the rule port one bank lower, so that the overflow array is bank AclTables and the
  // numbers past it reach the indices that address no bank
  assign rule_selected = 32'(maint_select) == RulePort;
  assign slot_bank = 32'(maint_select) < RulePort ? BankIndexWidth'(maint_select) :
      BankIndexWidth'(maint_select - 1'b1);

  assign slot.req_valid = maint_req_valid && !rule_selected;
  assign slot.req_bank = slot_bank;
  assign slot.req_op = apl_maint_op_e'(maint_req_op);
  assign slot.req_addr = maint_req_addr[SlotAddrWidth-1:0];
  assign slot.req_slice = maint_req_slice;
  assign slot.req_data = maint_req_data[SlotWidth-1:0];
  assign slot.req_tag = maint_req_tag;

  assign rule_maint.req_valid = maint_req_valid && rule_selected;
  assign rule_maint.req_op = apl_maint_op_e'(maint_req_op);
  assign rule_maint.req_addr = maint_req_addr[AclRuleAddrWidth-1:0];
  assign rule_maint.req_data = maint_req_data[RuleWordWidth-1:0];
  assign rule_maint.req_tag = maint_req_tag;

  // Tie each slot answer to the port of the last slot grant
  // The bench keeps one request in flight, so the answer belongs to the last grant.
  always_ff @(posedge clk) begin
    if (slot.req_valid && slot.req_ready) answer_bank <= slot_bank;
  end

  for (genvar port = 0; port < AclTables; port++) begin : gen_bucket_port
    assign maint_rsp_valid[port] = slot.rsp_valid && 32'(answer_bank) == port;
    assign maint_staged[port] = slot.staged[port];
    assign maint_commit_done[port] = slot.commit_done[port];
  end

  assign maint_rsp_valid[RulePort] = rule_maint.rsp_valid;
  assign maint_staged[RulePort] = rule_maint.staged;
  assign maint_commit_done[RulePort] = rule_maint.commit_done;

  assign maint_rsp_valid[OverflowPort] = slot.rsp_valid && 32'(answer_bank) == AclTables;
  assign maint_staged[OverflowPort] = slot.staged[AclTables];
  assign maint_commit_done[OverflowPort] = slot.commit_done[AclTables];

  // Return the selected port's answer
  assign maint_req_ready = rule_selected ? rule_maint.req_ready : slot.req_ready;
  assign maint_rsp_op = rule_selected ? rule_maint.rsp_op : slot.rsp_op;
  assign maint_rsp_tag = rule_selected ? rule_maint.rsp_tag : slot.rsp_tag;
  assign maint_rsp_data = rule_selected ? BucketWordWidth'(rule_maint.rsp_data) :
      BucketWordWidth'(slot.rsp_data);
  assign maint_rsp_ecc = rule_selected ? rule_maint.rsp_ecc : slot.rsp_ecc;

  // Connect error injection
  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane = inject_lane;
  assign inject.table_id = inject_table;
  assign inject.allocator = 1'b0;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  // Unpack the result
  assign acl_hit = side.acl.hit;
  assign acl_rule_id = side.acl.rule_id;
  assign acl_action = side.acl.action;
  assign acl_ecc_error = side.acl.ecc_error;

  apl_acl_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n && !reset_held),
      .key_valid(key_valid),
      .key(apl_acl_key_t'(key)),
      .token('{valid: token_valid, table_id: token_table, epoch_advance: token_advance}),
      .default_action(apl_acl_action_t'(default_action)),
      .side(side),
      .slot(slot),
      .rule_maint(rule_maint),
      .pattern_write_valid(pattern_write_valid),
      .pattern_write_group(pattern_write_group),
      .pattern_write_value(pattern_write_value),
      .inject(inject),
      .scrub_interval(scrub_interval),
      .init_done(init_done),
      .error(error)
  );

endmodule
