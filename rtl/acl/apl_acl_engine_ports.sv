// ACL engine bank ports

module apl_acl_engine_ports
  import apl_pkg::*;
#(
    localparam int unsigned BucketTables = 2 * AclGroups,
    localparam int unsigned BankIndexWidth = $clog2(BucketTables + 1),
    localparam int unsigned BucketWidth = width_of(AclBuckets),
    localparam int unsigned OverflowIndexWidth = width_of(AclOverflow),
    localparam int unsigned SlotAddrWidth = BucketWidth > OverflowIndexWidth ? BucketWidth :
        OverflowIndexWidth,
    localparam int unsigned RuleAddrWidth = width_of(AclRules),
    localparam int unsigned SlotWidth = $clog2(AclSlots)
) (
    // Bucket tables, then the overflow array as the last bank
    input  logic                               slot_req_valid,
    output logic                               slot_req_ready,
    input  logic          [BankIndexWidth-1:0] slot_req_bank,
    input  apl_maint_op_e                      slot_req_op,
    input  logic          [ SlotAddrWidth-1:0] slot_req_addr,
    input  logic          [     SlotWidth-1:0] slot_req_slice,
    input  apl_acl_slot_t                      slot_req_data,
    input  logic          [ MaintTagWidth-1:0] slot_req_tag,
    output logic                               slot_rsp_valid,
    output apl_maint_op_e                      slot_rsp_op,
    output logic          [ MaintTagWidth-1:0] slot_rsp_tag,
    output apl_acl_slot_t                      slot_rsp_data,
    output apl_ecc_e                           slot_rsp_ecc,
    output apl_ecc_e      [    MaintLanes-1:0] slot_rsp_lane_ecc,

    // Rule table
    input  logic                               rule_req_valid,
    output logic                               rule_req_ready,
    input  apl_maint_op_e                      rule_req_op,
    input  logic           [RuleAddrWidth-1:0] rule_req_addr,
    input  apl_rule_word_t                     rule_req_data,
    output logic                               rule_rsp_valid,
    output apl_maint_op_e                      rule_rsp_op,
    output apl_rule_word_t                     rule_rsp_data,
    output apl_ecc_e                           rule_rsp_ecc,
    output apl_ecc_e       [   MaintLanes-1:0] rule_rsp_lane_ecc,

    // Staged word of the table being committed
    input  apl_table_t commit_table,
    output logic       staged,
    output logic       commit_done,

    apl_maint_if.engine rule_maint,
    apl_maint_if.engine bucket_maint  [BucketTables],
    apl_maint_if.engine overflow_maint
);

  localparam int unsigned OverflowBank = BucketTables;

  logic [BucketTables-1:0] bucket_ready;
  logic [BucketTables-1:0] bucket_hit;
  logic [BucketTables-1:0] bucket_rsp_valid;
  apl_maint_op_e [BucketTables-1:0] bucket_rsp_op;
  logic [BucketTables-1:0][MaintTagWidth-1:0] bucket_rsp_tag;
  apl_acl_slot_t [BucketTables-1:0] bucket_rsp_data;
  apl_ecc_e [BucketTables-1:0] bucket_rsp_ecc;
  apl_ecc_e [BucketTables-1:0][MaintLanes-1:0] bucket_rsp_lane_ecc;
  logic [BucketTables-1:0] bucket_staged;
  logic [BucketTables-1:0] bucket_commit_done;

  // verilator lint_off UNUSEDSIGNAL
  // Rule table requests carry no tag, because only one rule operation is open at a time.
  logic [MaintTagWidth-1:0] unused_rule_tag;
  // verilator lint_on UNUSEDSIGNAL

  // Fan requests out to the bucket tables
  for (genvar bank = 0; bank < BucketTables; bank++) begin : gen_bucket
    assign bucket_maint[bank].req_valid = slot_req_valid && 32'(slot_req_bank) == bank;
    assign bucket_maint[bank].req_op = slot_req_op;
    assign bucket_maint[bank].req_addr = slot_req_addr[BucketWidth-1:0];
    assign bucket_maint[bank].req_slice = slot_req_slice;
    assign bucket_maint[bank].req_data = slot_req_data;
    assign bucket_maint[bank].req_tag = slot_req_tag;
    assign bucket_ready[bank] = bucket_maint[bank].req_ready;
    assign bucket_rsp_valid[bank] = bucket_maint[bank].rsp_valid;
    assign bucket_rsp_op[bank] = bucket_maint[bank].rsp_op;
    assign bucket_rsp_tag[bank] = bucket_maint[bank].rsp_tag;
    assign bucket_rsp_data[bank] = bucket_maint[bank].rsp_data;
    assign bucket_rsp_ecc[bank] = bucket_maint[bank].rsp_ecc;
    assign bucket_rsp_lane_ecc[bank] = bucket_maint[bank].rsp_lane_ecc;
    assign bucket_staged[bank] = bucket_maint[bank].staged;
    assign bucket_commit_done[bank] = bucket_maint[bank].commit_done;
  end

  assign overflow_maint.req_valid = slot_req_valid && 32'(slot_req_bank) == OverflowBank;
  assign overflow_maint.req_op = slot_req_op;
  assign overflow_maint.req_addr = slot_req_addr[OverflowIndexWidth-1:0];
  assign overflow_maint.req_data = slot_req_data;
  assign overflow_maint.req_tag = slot_req_tag;

  // Select the addressed bank's ready as an AND-OR, because the bank compares are exclusive and a
  // priority chain of them sits on the engine's longest path
  always_comb begin
    bucket_hit = '0;
    for (int bank = 0; bank < BucketTables; bank++) begin
      bucket_hit[bank] = 32'(slot_req_bank) == bank;
    end
    slot_req_ready = |(bucket_hit & bucket_ready) || (bucket_hit == '0 && overflow_maint.req_ready);
  end

  // Merge the answers, since reads answer a fixed time after their grant, the engine sends nothing
  // while a write is open, and at most one request is granted per cycle. The data is an AND-OR of
  // the one answering bank, which maps to fewer cells than a priority chain.
  always_comb begin
    slot_rsp_valid = overflow_maint.rsp_valid;
    slot_rsp_op = overflow_maint.rsp_op;
    slot_rsp_tag = overflow_maint.rsp_tag;
    slot_rsp_data = overflow_maint.rsp_valid ? overflow_maint.rsp_data : '0;
    slot_rsp_ecc = overflow_maint.rsp_ecc;
    slot_rsp_lane_ecc = overflow_maint.rsp_lane_ecc;
    for (int bank = 0; bank < BucketTables; bank++) begin
      if (bucket_rsp_valid[bank]) begin
        slot_rsp_valid = 1'b1;
        slot_rsp_op = bucket_rsp_op[bank];
        slot_rsp_tag = bucket_rsp_tag[bank];
        slot_rsp_ecc = bucket_rsp_ecc[bank];
        slot_rsp_lane_ecc = bucket_rsp_lane_ecc[bank];
      end
      slot_rsp_data = slot_rsp_data | (bucket_rsp_valid[bank] ? bucket_rsp_data[bank] : '0);
    end
  end

  // Rule table
  assign rule_maint.req_valid = rule_req_valid;
  assign rule_maint.req_op = rule_req_op;
  assign rule_maint.req_addr = rule_req_addr;
  assign rule_maint.req_data = rule_req_data;
  assign rule_maint.req_tag = '0;
  assign rule_req_ready = rule_maint.req_ready;
  assign rule_rsp_valid = rule_maint.rsp_valid;
  assign rule_rsp_op = rule_maint.rsp_op;
  assign rule_rsp_data = rule_maint.rsp_data;
  assign rule_rsp_ecc = rule_maint.rsp_ecc;
  assign rule_rsp_lane_ecc = rule_maint.rsp_lane_ecc;
  assign unused_rule_tag = rule_maint.rsp_tag;

  // Select the staging flags of the committed table
  always_comb begin
    staged = 1'b1;
    commit_done = 1'b0;
    if (commit_table == TableRule) begin
      staged = rule_maint.staged;
      commit_done = rule_maint.commit_done;
    end else if (commit_table == TableOverflow) begin
      staged = overflow_maint.staged;
      commit_done = overflow_maint.commit_done;
    end
    for (int bank = 0; bank < BucketTables; bank++) begin
      if (commit_table == TableAclBucket0 + apl_table_t'(bank)) begin
        staged = bucket_staged[bank];
        commit_done = bucket_commit_done[bank];
      end
    end
  end

endmodule
