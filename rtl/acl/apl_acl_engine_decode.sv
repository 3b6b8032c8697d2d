// ACL command decode

module apl_acl_engine_decode
  import apl_pkg::*;
#(
    localparam int unsigned SlotWidth = $clog2(AclSlots)
) (
    input logic clk,

    // Accepted command
    input logic                           accept,
    input apl_acl_fields_t                fields,
    input logic            [SeqWidth-1:0] command_seq,

    // Fields
    output logic             [                     7:0] opcode,
    output logic             [            SeqWidth-1:0] seq,
    output logic             [         RuleIdWidth-1:0] rule_id,
    output apl_acl_slot_t                               rule_slot,
    output apl_acl_action_t                             rule_action,
    output logic             [         AclKeyWidth-1:0] rule_mask,
    output logic             [                     2:0] group,
    output logic             [         AclKeyWidth-1:0] pattern,
    output apl_table_t                                  range_table,
    output logic             [$clog2(RangeEntries)-1:0] range_index,
    output apl_range_entry_t                            range_entry,
    output apl_table_t                                  audit_table,
    output logic             [                     4:0] audit_lane,
    output logic             [           SlotWidth-1:0] audit_slot,
    output logic             [                     4:0] audit_slot_lane,
    output logic             [      TableAddrWidth-1:0] audit_addr,
    output logic             [                   127:0] audit_data,
    output logic                                        zero_lanes,

    // Decoded opcode and checks
    output logic is_insert,
    output logic is_delete,
    output logic is_pattern,
    output logic is_range_write,
    output logic is_range_swap,
    output logic is_audit_read,
    output logic is_audit_write,
    output logic is_audit_repair,
    output logic command_bad
);

  localparam int unsigned AclActions = 4;
  localparam int unsigned Policers = 1 << PolicerWidth;
  localparam int unsigned Counters = 1 << CounterWidth;
  localparam int unsigned SlotLanes = ($bits(apl_acl_slot_t) + 127) / 128;
  localparam int unsigned BucketLanes = AclSlots * SlotLanes;
  localparam int unsigned OverflowLanes = SlotLanes;
  localparam int unsigned FirstBucketTable = int'(TableAclBucket0);
  localparam int unsigned BucketTables = 2 * AclGroups;

  logic [15:0] target_field;
  logic [15:0] priority_field;
  logic [31:0] word_field;
  logic [7:0] action_field;
  logic policer_valid_field;
  logic counter_valid_field;
  logic [15:0] redirect_field;
  logic [15:0] policer_field;
  logic [15:0] counter_field;
  logic range_valid_field;
  logic [AclKeyWidth-1:0] value_field;
  logic [AclKeyWidth-1:0] mask_field;
  logic [127:0] data_field;

  logic insert_bad;
  logic range_field_bad;
  logic audit_table_bad;
  logic audit_flop_table;
  logic [31:0] audit_depth;
  logic [7:0] audit_lanes;
  logic audit_bad;

  // Latch the fields
  always_ff @(posedge clk) begin
    if (accept) begin
      opcode <= fields.opcode;
      seq <= command_seq;
      zero_lanes <= fields.zero_lanes;
      target_field <= fields.target;
      priority_field <= fields.prio;
      word_field <= fields.word;
      policer_field <= fields.policer;
      counter_field <= fields.counter;
      value_field <= fields.value;
      mask_field <= fields.mask;
    end
  end

  // Name the fields that share bytes 18 to 23
  assign action_field = word_field[7:0];
  assign policer_valid_field = word_field[8];
  assign counter_valid_field = word_field[9];
  assign redirect_field = word_field[31:16];
  assign range_valid_field = priority_field[0];
  assign data_field = value_field[127:0];

  // Decode the opcode
  assign is_insert = opcode == 8'(OpRuleInsert);
  assign is_delete = opcode == 8'(OpRuleDelete);
  assign is_pattern = opcode == 8'(OpGroupPattern);
  assign is_range_write = opcode == 8'(OpRangeWrite);
  assign is_range_swap = opcode == 8'(OpRangeSwap);
  assign is_audit_read = opcode == 8'(OpAuditRead);
  assign is_audit_write = opcode == 8'(OpAuditWrite);
  assign is_audit_repair = opcode == 8'(OpAuditRepair);

  // Build the rule, storing the value already masked
  assign rule_id = target_field[RuleIdWidth-1:0];
  assign rule_mask = mask_field;

  always_comb begin
    rule_action.action = apl_acl_action_e'(action_field[1:0]);
    rule_action.redirect = redirect_field;
    rule_action.policer_valid = policer_valid_field;
    rule_action.policer = policer_field[PolicerWidth-1:0];
    rule_action.counter_valid = counter_valid_field;
    rule_action.counter = counter_field[CounterWidth-1:0];
    rule_slot.valid = 1'b1;
    rule_slot.rule_id = target_field[RuleIdWidth-1:0];
    rule_slot.prio = priority_field;
    rule_slot.mask = mask_field;
    rule_slot.value = value_field & mask_field;
  end

  assign group = target_field[2:0];
  assign pattern = value_field;

  // Range writes name a field and an entry
  assign range_table = target_field[0] ? TableDstRange : TableSrcRange;
  assign range_index = target_field[8+:$clog2(RangeEntries)];

  always_comb begin
    range_entry.valid = range_valid_field;
    range_entry.boundary = word_field[15:0];
    range_entry.labels = word_field[31:16];
  end

  // Audit fields
  assign audit_table = apl_table_t'(target_field[7:0]);
  assign audit_lane  = target_field[12:8];

  // Find the slot that holds a bucket lane, since bucket lanes never cross a slot
  always_comb begin
    audit_slot = '0;
    for (int slot = 1; slot < AclSlots; slot++) begin
      if (32'(audit_lane) >= slot * SlotLanes && audit_table != TableRule &&
          audit_table != TableOverflow) begin
        audit_slot = SlotWidth'(slot);
      end
    end
    audit_slot_lane = audit_lane - 5'(32'(audit_slot) * SlotLanes);
  end
  assign audit_addr = word_field[TableAddrWidth-1:0];
  assign audit_data = data_field;

  // Check the fields at their full width
  assign insert_bad = 32'(target_field) >= AclRules || 32'(action_field) >= AclActions ||
      (action_field == 8'(AclRedirect) && 32'(redirect_field) >= NextHopDepth) ||
      32'(policer_field) >= Policers || 32'(counter_field) >= Counters;
  assign range_field_bad = target_field[7:0] > 8'd1;

  always_comb begin
    audit_table_bad = 1'b0;
    audit_flop_table = 1'b0;
    audit_depth = AclBuckets;
    audit_lanes = 8'(BucketLanes);
    if (target_field[7:0] == 8'(TableRule)) begin
      audit_depth = AclRules;
      audit_lanes = 8'd1;
    end else if (target_field[7:0] == 8'(TableSrcRange) || target_field[7:0] == 8'(TableDstRange)) begin
      audit_flop_table = 1'b1;
      audit_depth = RangeEntries;
      audit_lanes = 8'd1;
    end else if (target_field[7:0] == 8'(TableOverflow)) begin
      audit_flop_table = 1'b1;
      audit_depth = AclOverflow;
      audit_lanes = 8'(OverflowLanes);
    end else if (32'(target_field[7:0]) < FirstBucketTable ||
                 32'(target_field[7:0]) >= FirstBucketTable + BucketTables) begin
      audit_table_bad = 1'b1;
    end
  end

  assign audit_bad = audit_table_bad || target_field[15:8] >= audit_lanes ||
      word_field >= audit_depth || ((is_audit_write || is_audit_repair) && audit_flop_table);

  always_comb begin
    command_bad = 1'b1;
    if (is_insert) command_bad = insert_bad;
    if (is_delete) command_bad = 32'(target_field) >= AclRules;
    if (is_pattern) command_bad = 32'(target_field[7:0]) >= AclGroups;
    if (is_range_write) command_bad = range_field_bad || target_field[15:8] >= 8'(RangeEntries);
    if (is_range_swap) command_bad = range_field_bad;
    if (is_audit_read || is_audit_write || is_audit_repair) command_bad = audit_bad;
  end

endmodule
