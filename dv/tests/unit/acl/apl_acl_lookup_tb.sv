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
    localparam int unsigned MaintAddrWidth = 16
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

    // One request port, steered to bucket table p, the rule table (p = 2G) or the overflow array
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

  apl_maint_if #(
      .ADDR_W(AclBucketAddrWidth),
      .DATA_W(SlotWidth),
      .SLICES(AclSlots)
  ) bucket_maint[AclTables] ();

  apl_maint_if #(
      .ADDR_W(AclRuleAddrWidth),
      .DATA_W(RuleWordWidth)
  ) rule_maint ();

  apl_maint_if #(
      .ADDR_W(AclOverflowAddrWidth),
      .DATA_W(SlotWidth)
  ) overflow_maint ();

  logic [Ports-1:0] req_ready;
  logic [Ports-1:0][1:0] rsp_op;
  logic [Ports-1:0][MaintTagWidth-1:0] rsp_tag;
  logic [Ports-1:0][BucketWordWidth-1:0] rsp_data;
  logic [Ports-1:0][1:0] rsp_ecc;

  // Steer the request port
  for (genvar port = 0; port < AclTables; port++) begin : gen_bucket_port
    assign bucket_maint[port].req_valid = maint_req_valid && 32'(maint_select) == port;
    assign bucket_maint[port].req_op = apl_maint_op_e'(maint_req_op);
    assign bucket_maint[port].req_addr = maint_req_addr[AclBucketAddrWidth-1:0];
    assign bucket_maint[port].req_slice = maint_req_slice;
    assign bucket_maint[port].req_data = maint_req_data[SlotWidth-1:0];
    assign bucket_maint[port].req_tag = maint_req_tag;
    assign req_ready[port] = bucket_maint[port].req_ready;
    assign maint_rsp_valid[port] = bucket_maint[port].rsp_valid;
    assign rsp_op[port] = bucket_maint[port].rsp_op;
    assign rsp_tag[port] = bucket_maint[port].rsp_tag;
    assign rsp_data[port] = BucketWordWidth'(bucket_maint[port].rsp_data);
    assign rsp_ecc[port] = bucket_maint[port].rsp_ecc;
    assign maint_staged[port] = bucket_maint[port].staged;
    assign maint_commit_done[port] = bucket_maint[port].commit_done;
  end

  assign rule_maint.req_valid = maint_req_valid && 32'(maint_select) == AclTables;
  assign rule_maint.req_op = apl_maint_op_e'(maint_req_op);
  assign rule_maint.req_addr = maint_req_addr[AclRuleAddrWidth-1:0];
  assign rule_maint.req_data = maint_req_data[RuleWordWidth-1:0];
  assign rule_maint.req_tag = maint_req_tag;
  assign req_ready[AclTables] = rule_maint.req_ready;
  assign maint_rsp_valid[AclTables] = rule_maint.rsp_valid;
  assign rsp_op[AclTables] = rule_maint.rsp_op;
  assign rsp_tag[AclTables] = rule_maint.rsp_tag;
  assign rsp_data[AclTables] = BucketWordWidth'(rule_maint.rsp_data);
  assign rsp_ecc[AclTables] = rule_maint.rsp_ecc;
  assign maint_staged[AclTables] = rule_maint.staged;
  assign maint_commit_done[AclTables] = rule_maint.commit_done;

  assign overflow_maint.req_valid = maint_req_valid && 32'(maint_select) == AclTables + 1;
  assign overflow_maint.req_op = apl_maint_op_e'(maint_req_op);
  assign overflow_maint.req_addr = maint_req_addr[AclOverflowAddrWidth-1:0];
  assign overflow_maint.req_data = maint_req_data[SlotWidth-1:0];
  assign overflow_maint.req_tag = maint_req_tag;
  assign req_ready[AclTables+1] = overflow_maint.req_ready;
  assign maint_rsp_valid[AclTables+1] = overflow_maint.rsp_valid;
  assign rsp_op[AclTables+1] = overflow_maint.rsp_op;
  assign rsp_tag[AclTables+1] = overflow_maint.rsp_tag;
  assign rsp_data[AclTables+1] = BucketWordWidth'(overflow_maint.rsp_data);
  assign rsp_ecc[AclTables+1] = overflow_maint.rsp_ecc;
  assign maint_staged[AclTables+1] = overflow_maint.staged;
  assign maint_commit_done[AclTables+1] = overflow_maint.commit_done;

  // Return the selected port's answer
  assign maint_req_ready = req_ready[maint_select];
  assign maint_rsp_op = rsp_op[maint_select];
  assign maint_rsp_tag = rsp_tag[maint_select];
  assign maint_rsp_data = rsp_data[maint_select];
  assign maint_rsp_ecc = rsp_ecc[maint_select];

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
      .bucket_maint(bucket_maint),
      .rule_maint(rule_maint),
      .overflow_maint(overflow_maint),
      .pattern_write_valid(pattern_write_valid),
      .pattern_write_group(pattern_write_group),
      .pattern_write_value(pattern_write_value),
      .inject(inject),
      .scrub_interval(scrub_interval),
      .init_done(init_done),
      .error(error)
  );

endmodule
