// ACL update engine

module apl_acl_engine
  import apl_pkg::*;
#(
    localparam int unsigned BucketTables = 2 * AclGroups,
    localparam int unsigned RuleCountWidth = $clog2(AclRules + 1),
    localparam int unsigned OverflowCountWidth = $clog2(AclOverflow + 1),
    localparam int unsigned RangeIndexWidth = $clog2(RangeEntries)
) (
    input logic clk,
    input logic rst_n,

    // Commands and commits
    apl_command_if.engine command,
    apl_commit_if.engine  commit,

    // Tables
    apl_maint_if.engine rule_maint,
    apl_maint_if.engine bucket_maint  [BucketTables],
    apl_maint_if.engine overflow_maint,

    // Group patterns
    output logic                   pattern_write_valid,
    output logic [            2:0] pattern_write_group,
    output logic [AclKeyWidth-1:0] pattern_write_value,

    // Range tables, written in the shadow copy and read in the active one
    output logic                                   range_write_valid,
    output apl_table_t                             range_write_table,
    output logic             [RangeIndexWidth-1:0] range_write_index,
    output apl_range_entry_t                       range_write_entry,
    output apl_table_t                             range_read_table,
    output logic             [RangeIndexWidth-1:0] range_read_index,
    input  apl_range_entry_t                       range_read_entry,

    // Rule IDs back from deferred free
    input  logic                   rule_release_valid,
    output logic                   rule_release_ready,
    input  logic [RuleIdWidth-1:0] rule_release_id,

    // Use counts for software
    output logic [    RuleCountWidth-1:0] rules_used,
    output logic [OverflowCountWidth-1:0] overflow_used
);

  localparam int unsigned MaxMoves = 8;
  localparam int unsigned GroupSelWidth = width_of(AclGroups);
  localparam int unsigned MoveWidth = $clog2(MaxMoves + 1);
  localparam int unsigned BucketWidth = width_of(AclBuckets);
  localparam int unsigned SlotWidth = $clog2(AclSlots);
  localparam int unsigned OverflowIndexWidth = width_of(AclOverflow);
  localparam int unsigned SlotAddrWidth = BucketWidth > OverflowIndexWidth ? BucketWidth :
      OverflowIndexWidth;
  localparam int unsigned BankIndexWidth = $clog2(BucketTables + 1);
  localparam int unsigned RuleAddrWidth = width_of(AclRules);
  localparam int unsigned BucketWordWidth = $bits(apl_acl_bucket_word_t);
  localparam int unsigned SlotWordWidth = $bits(apl_acl_slot_t);
  localparam int unsigned RuleWordWidth = $bits(apl_rule_word_t);
  localparam logic [BankIndexWidth-1:0] OverflowBank = BankIndexWidth'(BucketTables);

  typedef enum logic [4:0] {
    StateIdle,
    StateDecode,
    StateRelease,
    StateRuleRead,
    StateRuleWait,
    StateGroupNext,
    StateGroupHash,
    StatePlan,
    StatePlanWait,
    StateMove,
    StateOverflow,
    StateSlotRead,
    StateSlotWait,
    StateDeleteRule,
    StateAuditRead,
    StateAuditWait,
    StateAuditDecide,
    StateStage,
    StateSettle,
    StateFree,
    StateCommit,
    StateCommitWait
  } state_e;

  // Control state
  typedef struct packed {
    state_e             state;
    apl_status_e        status;
    apl_ecc_e           ecc;
    apl_table_t         table_id;
    logic               unlinks;
    logic               chain_pass;
    logic [2:0]         group;
    logic [3:0]         cursor;
    logic               overflow;
    logic               slot_match;
    logic               stage_open;
    apl_rule_location_t location;
  } control_t;

  // Words and addresses of the command
  typedef struct packed {
    apl_acl_bucket_word_t      word;
    apl_rule_word_t            rule_word;
    logic [BankIndexWidth-1:0] stage_bank;
    logic [SlotAddrWidth-1:0]  stage_addr;
    logic [AclKeyWidth-1:0]    group_pattern;
    logic [AclGroups-1:0]      eligible;
    logic [BucketWidth-1:0]    home0;
    logic [BucketWidth-1:0]    home1;
    logic [127:0]              reply_data;
  } datapath_t;

  logic                                                           out_of_reset;
  control_t                                                       now;
  control_t                                                       next;
  datapath_t                                                      path;
  datapath_t                                                      path_next;

  // Command fields
  logic                 [                   7:0]                  opcode;
  logic                 [          SeqWidth-1:0]                  seq;
  logic                 [       RuleIdWidth-1:0]                  rule_id;
  apl_acl_slot_t                                                  rule_slot;
  apl_acl_action_t                                                rule_action;
  logic                 [       AclKeyWidth-1:0]                  rule_mask;
  logic                 [                   2:0]                  field_group;
  logic                 [       AclKeyWidth-1:0]                  pattern;
  apl_table_t                                                     range_table;
  logic                 [   RangeIndexWidth-1:0]                  range_index;
  apl_range_entry_t                                               range_entry;
  apl_table_t                                                     audit_table;
  logic                 [                   4:0]                  audit_lane;
  // verilator lint_off UNUSEDSIGNAL
  // The address is range checked at decode, so its upper bits are zero.
  logic                 [    TableAddrWidth-1:0]                  audit_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic                 [                 127:0]                  audit_data;
  logic                                                           zero_lanes;
  logic                                                           is_insert;
  logic                                                           is_delete;
  logic                                                           is_pattern;
  logic                                                           is_range_write;
  logic                                                           is_range_swap;
  logic                                                           is_audit_read;
  logic                                                           is_audit_write;
  logic                                                           is_audit_repair;
  logic                                                           command_bad;

  // Directory
  logic                 [         AclGroups-1:0][AclKeyWidth-1:0] patterns;
  logic                 [         AclGroups-1:0]                  group_empty;
  logic                                                           overflow_free;
  logic                 [OverflowIndexWidth-1:0]                  overflow_lowest;
  logic                                                           lookup_pending;
  logic                                                           pending_full;
  logic                                                           commit_fire;
  logic                                                           commit_ok;
  logic                                                           free_fire;

  // Bank ports
  logic                                                           slot_req_valid;
  logic                                                           slot_req_ready;
  logic                 [    BankIndexWidth-1:0]                  slot_req_bank;
  apl_maint_op_e                                                  slot_req_op;
  logic                 [     SlotAddrWidth-1:0]                  slot_req_addr;
  apl_acl_bucket_word_t                                           slot_req_data;
  logic                 [     MaintTagWidth-1:0]                  slot_req_tag;
  logic                                                           slot_rsp_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Each step knows which answer it waits for, so the answered operation is not decoded.
  apl_maint_op_e                                                  slot_rsp_op;
  apl_maint_op_e                                                  rule_rsp_op;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Only probe reads are tagged, with the table they read.
  logic                 [     MaintTagWidth-1:0]                  slot_rsp_tag;
  // verilator lint_on UNUSEDSIGNAL
  apl_acl_bucket_word_t                                           slot_rsp_data;
  apl_ecc_e                                                       slot_rsp_ecc;
  logic                                                           rule_req_valid;
  logic                                                           rule_req_ready;
  apl_maint_op_e                                                  rule_req_op;
  logic                 [     RuleAddrWidth-1:0]                  rule_req_addr;
  apl_rule_word_t                                                 rule_req_data;
  logic                                                           rule_rsp_valid;
  apl_rule_word_t                                                 rule_rsp_data;
  apl_ecc_e                                                       rule_rsp_ecc;
  logic                                                           staged;
  logic                                                           commit_done;

  // Planner and its client
  logic                                                           plan_start;
  logic                                                           plan_ready;
  logic                                                           plan_read_valid;
  logic                                                           plan_read_ready;
  logic                                                           plan_read_table;
  logic                 [       BucketWidth-1:0]                  plan_read_bucket;
  logic                                                           probe_valid;
  logic                                                           probe_table;
  apl_ecc_e                                                       probe_ecc;
  logic                 [          AclSlots-1:0]                  probe_used;
  logic                 [          AclSlots-1:0][BucketWidth-1:0] probe_home;
  logic                 [          AclSlots-1:0][BucketWidth-1:0] slot_home0;
  logic                 [          AclSlots-1:0][BucketWidth-1:0] slot_home1;
  logic                                                           plan_done;
  logic                                                           plan_found;
  logic                                                           plan_error;
  logic                 [         MoveWidth-1:0]                  plan_moves;
  logic                 [            MaxMoves:0]                  plan_table;
  logic                 [            MaxMoves:0][BucketWidth-1:0] plan_bucket;
  logic                 [            MaxMoves:0][  SlotWidth-1:0] plan_slot;
  logic                 [       BucketWidth-1:0]                  item_home0;
  logic                 [       BucketWidth-1:0]                  item_home1;

  // Mover and rule table updates
  logic                                                           mover_busy;
  logic                                                           mover_error;
  logic                                                           mover_req_valid;
  logic                                                           mover_req_table;
  apl_maint_op_e                                                  mover_req_op;
  logic                 [       BucketWidth-1:0]                  mover_req_bucket;
  apl_acl_bucket_word_t                                           mover_req_data;
  logic                                                           moved_valid;
  logic                 [       RuleIdWidth-1:0]                  moved_rule_id;
  logic                                                           moved_table;
  logic                 [       BucketWidth-1:0]                  moved_bucket;
  logic                 [         SlotWidth-1:0]                  moved_slot;
  logic                                                           update_valid;
  logic                                                           update_ready;
  logic                                                           update_relocate;
  logic                 [       RuleIdWidth-1:0]                  update_rule_id;
  apl_rule_word_t                                                 update_word;
  logic                                                           update_busy;
  logic                                                           update_req_valid;
  apl_maint_op_e                                                  update_req_op;
  logic                 [     RuleAddrWidth-1:0]                  update_req_addr;
  apl_rule_word_t                                                 update_req_data;

  // Audit lanes
  logic                 [                 127:0]                  bucket_lane;
  apl_acl_bucket_word_t                                           bucket_merged;
  logic                 [                 127:0]                  overflow_lane;
  // verilator lint_off UNUSEDSIGNAL
  // The flop tables are never written by audit, so their merged word is not used.
  apl_acl_slot_t                                                  overflow_merged;
  // verilator lint_on UNUSEDSIGNAL
  logic                 [                 127:0]                  rule_lane;
  apl_rule_word_t                                                 rule_merged;
  logic                                                           audit_rule;
  logic                                                           audit_overflow;
  logic                                                           audit_range;
  logic                                                           audit_multi_lane;

  // Placement results
  apl_rule_location_t                                             placed_location;
  apl_rule_location_t                                             overflow_location;
  apl_rule_location_t                                             moved_location;
  // verilator lint_off UNUSEDSIGNAL
  // A delete compares only the valid bit and the rule ID of its slot.
  apl_acl_slot_t                                                  read_slot;
  // verilator lint_on UNUSEDSIGNAL
  apl_acl_bucket_word_t                                           cleared_word;
  logic                                                           location_in_group;
  logic                                                           location_in_overflow;
  logic                 [         AclGroups-1:0]                  groups_left;
  logic                 [                   2:0]                  first_left;
  logic                 [    BankIndexWidth-1:0]                  group_bank;

  // Refuse commands in a reset cycle, where the idle state would otherwise take one
  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Latch and check the command
  assign command.ready = out_of_reset && now.state == StateIdle;

  apl_acl_command u_command (
      .clk            (clk),
      .accept         (command.valid && command.ready),
      .descriptor     (command.descriptor),
      .command_seq    (command.seq),
      .opcode         (opcode),
      .seq            (seq),
      .rule_id        (rule_id),
      .rule_slot      (rule_slot),
      .rule_action    (rule_action),
      .rule_mask      (rule_mask),
      .group          (field_group),
      .pattern        (pattern),
      .range_table    (range_table),
      .range_index    (range_index),
      .range_entry    (range_entry),
      .audit_table    (audit_table),
      .audit_lane     (audit_lane),
      .audit_addr     (audit_addr),
      .audit_data     (audit_data),
      .zero_lanes     (zero_lanes),
      .is_insert      (is_insert),
      .is_delete      (is_delete),
      .is_pattern     (is_pattern),
      .is_range_write (is_range_write),
      .is_range_swap  (is_range_swap),
      .is_audit_read  (is_audit_read),
      .is_audit_write (is_audit_write),
      .is_audit_repair(is_audit_repair),
      .command_bad    (command_bad)
  );

  // Patterns, rule counts, overflow use and pending rule IDs
  apl_acl_directory u_directory (
      .clk            (clk),
      .rst_n          (rst_n),
      .pattern_write  (pattern_write_valid),
      .pattern_group  (GroupSelWidth'(field_group)),
      .pattern_value  (pattern),
      .patterns       (patterns),
      .group_add      (commit_ok && is_insert && !now.overflow),
      .group_remove   (commit_ok && is_delete && location_in_group),
      .count_group    (GroupSelWidth'(is_insert ? now.group : now.location.group)),
      .group_empty    (group_empty),
      .overflow_set   (commit_ok && is_insert && now.overflow),
      .overflow_clear (commit_ok && is_delete && location_in_overflow && now.slot_match),
      .overflow_index (OverflowIndexWidth'(now.location[6:0])),
      .overflow_free  (overflow_free),
      .overflow_lowest(overflow_lowest),
      .pending_push   (free_fire),
      .pending_id     (rule_id),
      .release_valid  (rule_release_valid),
      .release_ready  (rule_release_ready),
      .release_id     (rule_release_id),
      .lookup_id      (rule_id),
      .lookup_pending (lookup_pending),
      .pending_full   (pending_full),
      .rule_added     (commit_ok && is_insert),
      .rules_used     (rules_used),
      .overflow_used  (overflow_used)
  );

  // Classify the location read from the rule table
  assign location_in_group = !now.location.overflow && 32'(now.location.group) < AclGroups;
  assign location_in_overflow = now.location.overflow && 32'(now.location[6:0]) < AclOverflow;

  // Pick the next eligible group at or after the cursor
  always_comb begin
    groups_left = '0;
    for (int group = 0; group < AclGroups; group++) begin
      groups_left[group] = path.eligible[group] && group >= int'(now.cursor);
    end
    first_left = '0;
    for (int group = AclGroups - 1; group >= 0; group--) begin
      if (groups_left[group]) first_left = 3'(group);
    end
  end

  assign group_bank = BankIndexWidth'({now.group, 1'b0});

  // Hash the new rule for the group being tried
  apl_acl_hash u_item_hash (
      .value  (rule_slot.value),
      .pattern(path.group_pattern),
      .home0  (item_home0),
      .home1  (item_home1)
  );

  // Locations in a group and in the overflow array
  always_comb begin
    placed_location = '0;
    placed_location.group = now.group;
    placed_location.table_sel = plan_table[0];
    placed_location.bucket = 9'(plan_bucket[0]);
    placed_location.slot = plan_slot[0];
    overflow_location = '0;
    overflow_location.overflow = 1'b1;
    overflow_location[6:0] = 7'(overflow_lowest);
    moved_location = '0;
    moved_location.group = now.group;
    moved_location.table_sel = moved_table;
    moved_location.bucket = 9'(moved_bucket);
    moved_location.slot = moved_slot;
  end

  // Find the slot a delete names, and the word with it emptied
  always_comb begin
    read_slot = slot_rsp_data[now.location.slot];
    cleared_word = slot_rsp_data;
    cleared_word[now.location.slot] = '0;
    if (now.location.overflow) begin
      read_slot = slot_rsp_data[0];
      cleared_word = '0;
    end
  end

  // Select and merge audit lanes
  assign audit_rule = audit_table == TableRule;
  assign audit_overflow = audit_table == TableOverflow;
  assign audit_range = audit_table == TableSrcRange || audit_table == TableDstRange;
  assign audit_multi_lane = !audit_rule;
  assign range_read_table = audit_table;
  assign range_read_index = RangeIndexWidth'(audit_addr);

  apl_acl_lane #(
      .WIDTH(BucketWordWidth)
  ) u_bucket_lane (
      .word       (path.word),
      .lane       (audit_lane),
      .new_data   (audit_data),
      .zero_others(zero_lanes),
      .lane_data  (bucket_lane),
      .merged     (bucket_merged)
  );

  apl_acl_lane #(
      .WIDTH(SlotWordWidth)
  ) u_overflow_lane (
      .word       (path.word[0]),
      .lane       (audit_lane),
      .new_data   (audit_data),
      .zero_others(zero_lanes),
      .lane_data  (overflow_lane),
      .merged     (overflow_merged)
  );

  apl_acl_lane #(
      .WIDTH(RuleWordWidth)
  ) u_rule_lane (
      .word       (path.rule_word),
      .lane       (audit_lane),
      .new_data   (audit_data),
      .zero_others(zero_lanes),
      .lane_data  (rule_lane),
      .merged     (rule_merged)
  );

  // Sequence the command
  always_comb begin
    next = now;
    path_next = path;
    plan_start = 1'b0;
    update_valid = 1'b0;
    update_relocate = 1'b0;
    update_rule_id = rule_id;
    update_word = '0;

    case (now.state)
      StateIdle: begin
        if (command.valid && command.ready) next.state = StateDecode;
      end

      StateDecode: begin
        next.status = StatusOk;
        next.ecc = EccClean;
        next.table_id = TableNone;
        next.unlinks = 1'b0;
        next.chain_pass = 1'b0;
        next.cursor = '0;
        next.overflow = 1'b0;
        next.slot_match = 1'b0;
        next.stage_open = 1'b0;
        next.state = StateCommit;
        path_next.reply_data = '0;
        for (int group = 0; group < AclGroups; group++) begin
          path_next.eligible[group] = (rule_mask & patterns[group]) == patterns[group];
        end
        if (command_bad) begin
          next.status = StatusBadCommand;
        end else if (is_insert) begin
          next.state = StateRelease;
        end else if (is_delete) begin
          if (lookup_pending) next.status = StatusNotFound;
          else next.state = StateRuleRead;
        end else if (is_pattern) begin
          if (!group_empty[GroupSelWidth'(field_group)]) next.status = StatusGroupNotEmpty;
        end else if (is_range_swap) begin
          next.table_id = range_table;
        end else if (is_audit_read && audit_range) begin
          path_next.reply_data = 128'(range_read_entry);
        end else if (is_audit_read || is_audit_write || is_audit_repair) begin
          next.state = StateAuditRead;
        end
      end

      // Wait until a deleted rule ID is back from deferred free
      StateRelease: begin
        if (!lookup_pending) next.state = StateRuleRead;
      end

      StateRuleRead: begin
        if (rule_req_ready) next.state = StateRuleWait;
      end

      StateRuleWait: begin
        if (rule_rsp_valid) begin
          path_next.rule_word = rule_rsp_data;
          next.location = rule_rsp_data.location;
          next.state = StateCommit;
          if (rule_rsp_ecc == EccUncorrectable) next.status = StatusEccError;
          else if (is_insert && rule_rsp_data.valid) next.status = StatusExists;
          else if (is_delete && !rule_rsp_data.valid) next.status = StatusNotFound;
          else if (is_insert) next.state = StateGroupNext;
          else next.state = StateSlotRead;
        end
      end

      // Try step 1 in every eligible group, then step 2, then the overflow array
      StateGroupNext: begin
        if (groups_left != '0) begin
          next.group = first_left;
          next.cursor = 4'(first_left) + 4'd1;
          path_next.group_pattern = patterns[GroupSelWidth'(first_left)];
          next.state = StateGroupHash;
        end else if (!now.chain_pass) begin
          next.chain_pass = 1'b1;
          next.cursor = '0;
        end else begin
          next.state = StateOverflow;
        end
      end

      StateGroupHash: begin
        path_next.home0 = item_home0;
        path_next.home1 = item_home1;
        next.state = StatePlan;
      end

      StatePlan: begin
        plan_start = 1'b1;
        if (plan_ready) next.state = StatePlanWait;
      end

      StatePlanWait: begin
        if (slot_rsp_valid) path_next.word = slot_rsp_data;
        if (plan_done) begin
          next.location = placed_location;
          next.table_id = TableAclBucket0 + apl_table_t'({now.group, plan_table[0]});
          if (plan_error) begin
            next.status = StatusEccError;
            next.table_id = TableNone;
            next.state = StateCommit;
          end else if (plan_found) begin
            next.state = StateMove;
          end else begin
            next.table_id = TableNone;
            next.state = StateGroupNext;
          end
        end
      end

      // Report each move's new location, then write the new rule's entry
      StateMove: begin
        update_valid = moved_valid;
        update_relocate = 1'b1;
        update_rule_id = moved_rule_id;
        update_word.location = moved_location;
        if (!mover_busy) begin
          next.state = StateSettle;
          if (mover_error) begin
            next.status = StatusEccError;
          end else begin
            update_valid = 1'b1;
            update_relocate = 1'b0;
            update_rule_id = rule_id;
            update_word = '{valid: 1'b1, location: now.location, action: rule_action};
            if (!update_ready) next.state = StateMove;
          end
        end
      end

      StateOverflow: begin
        next.state = StateCommit;
        if (!overflow_free) begin
          next.status = StatusTableFull;
        end else begin
          update_valid = 1'b1;
          update_word  = '{valid: 1'b1, location: overflow_location, action: rule_action};
          if (update_ready) begin
            next.overflow = 1'b1;
            next.location = overflow_location;
            next.table_id = TableOverflow;
            next.state = StateStage;
            path_next.word = '0;
            path_next.word[0] = rule_slot;
            path_next.stage_bank = OverflowBank;
            path_next.stage_addr = SlotAddrWidth'(overflow_lowest);
          end else begin
            next.state = StateOverflow;
          end
        end
      end

      // Read the slot the rule table names, unless the location is out of range
      StateSlotRead: begin
        path_next.stage_bank = location_in_overflow ? OverflowBank :
            BankIndexWidth'({now.location.group, now.location.table_sel});
        path_next.stage_addr = location_in_overflow ? SlotAddrWidth'(now.location[6:0]) :
            SlotAddrWidth'(now.location.bucket);
        if (!location_in_overflow && !(location_in_group &&
                                       32'(now.location.bucket) < AclBuckets)) begin
          next.state = StateDeleteRule;
        end else if (slot_req_ready) begin
          next.state = StateSlotWait;
        end
      end

      StateSlotWait: begin
        if (slot_rsp_valid) begin
          path_next.word = cleared_word;
          next.slot_match = read_slot.valid && read_slot.rule_id == rule_id;
          next.state = StateDeleteRule;
          if (slot_rsp_ecc == EccUncorrectable) begin
            next.status = StatusEccError;
            next.state  = StateCommit;
          end else if (read_slot.valid && read_slot.rule_id == rule_id) begin
            next.table_id = location_in_overflow ? TableOverflow :
                TableAclBucket0 + apl_table_t'({now.location.group, now.location.table_sel});
          end
        end
      end

      // Clear the entry's valid bit and keep its action for lookups still in flight
      StateDeleteRule: begin
        update_valid = 1'b1;
        update_word = path.rule_word;
        update_word.valid = 1'b0;
        next.unlinks = 1'b1;
        if (update_ready) next.state = now.slot_match ? StateStage : StateSettle;
      end

      StateAuditRead: begin
        path_next.stage_bank = audit_overflow ? OverflowBank :
            BankIndexWidth'(audit_table - TableAclBucket0);
        path_next.stage_addr = SlotAddrWidth'(audit_addr);
        if (audit_rule ? rule_req_ready : slot_req_ready) next.state = StateAuditWait;
      end

      StateAuditWait: begin
        if (audit_rule ? rule_rsp_valid : slot_rsp_valid) begin
          path_next.word = slot_rsp_data;
          path_next.rule_word = rule_rsp_data;
          next.ecc = audit_rule ? rule_rsp_ecc : slot_rsp_ecc;
          next.state = StateAuditDecide;
        end
      end

      // Answer a read, or commit the merged word once the ECC rules allow it
      StateAuditDecide: begin
        next.state = StateCommit;
        if (is_audit_read) begin
          if (audit_rule) path_next.reply_data = rule_lane;
          else if (audit_overflow) path_next.reply_data = overflow_lane;
          else path_next.reply_data = bucket_lane;
        end else begin
          next.ecc = EccClean;
          if (is_audit_repair && now.ecc != EccUncorrectable) begin
            next.status = StatusNotRepaired;
          end else if (!zero_lanes && audit_multi_lane && now.ecc == EccUncorrectable) begin
            next.status = StatusEccError;
          end else begin
            next.table_id = audit_table;
            next.state = StateStage;
            path_next.word = bucket_merged;
            path_next.rule_word = rule_merged;
          end
        end
      end

      StateStage: begin
        if (now.table_id == TableRule ? rule_req_ready : slot_req_ready) begin
          next.stage_open = 1'b1;
          next.state = StateSettle;
        end
      end

      // Wait for the staged word and every rule table write
      StateSettle: begin
        if (now.stage_open && (slot_rsp_valid || (rule_rsp_valid && now.table_id == TableRule))) begin
          next.stage_open = 1'b0;
        end
        if (!update_busy && !next.stage_open) begin
          next.state = now.unlinks && now.status == StatusOk ? StateFree : StateCommit;
        end
      end

      StateFree: begin
        if (free_fire) next.state = StateCommit;
      end

      StateCommit: begin
        if (commit_fire) begin
          next.state = commit.req_table == TableNone || commit.req_table == TableSrcRange ||
              commit.req_table == TableDstRange ? StateIdle : StateCommitWait;
        end
      end

      StateCommitWait: begin
        if (commit_done) next.state = StateIdle;
      end

      default: next.state = StateIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '{
          state: StateIdle,
          status: StatusOk,
          ecc: EccClean,
          table_id: TableNone,
          default: '0
      };
    end else begin
      now <= next;
    end
  end

  always_ff @(posedge clk) begin
    path <= path_next;
  end

  // Cuckoo search in the group being tried
  apl_cuckoo_plan #(
      .BUCKET_W (BucketWidth),
      .SLOTS    (AclSlots),
      .MAX_MOVES(MaxMoves)
  ) u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (plan_start),
      .start_ready   (plan_ready),
      .start_chain   (now.chain_pass),
      .start_home0   (path.home0),
      .start_home1   (path.home1),
      .read_valid    (plan_read_valid),
      .read_ready    (plan_read_ready),
      .read_table    (plan_read_table),
      .read_bucket   (plan_read_bucket),
      .rsp_valid     (probe_valid),
      .rsp_error     (probe_ecc == EccUncorrectable),
      .rsp_used      (probe_used),
      .rsp_other_home(probe_home),
      .done          (plan_done),
      .plan_found    (plan_found),
      .plan_error    (plan_error),
      .plan_moves    (plan_moves),
      .plan_table    (plan_table),
      .plan_bucket   (plan_bucket),
      .plan_slot     (plan_slot)
  );

  // Register each probed bucket, then hash its rules into the other table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= now.state == StatePlanWait && slot_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_rsp_valid) begin
      probe_table <= slot_rsp_tag[0];
      probe_ecc   <= slot_rsp_ecc;
    end
  end

  for (genvar slot = 0; slot < AclSlots; slot++) begin : gen_probe
    apl_acl_hash u_slot_hash (
        .value  (path.word[slot].value),
        .pattern(path.group_pattern),
        .home0  (slot_home0[slot]),
        .home1  (slot_home1[slot])
    );

    assign probe_used[slot] = path.word[slot].valid;
    assign probe_home[slot] = probe_table ? slot_home0[slot] : slot_home1[slot];
  end

  // Move the victims and stage the new rule
  apl_acl_mover #(
      .MAX_MOVES(MaxMoves)
  ) u_mover (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (now.state == StatePlanWait && plan_done && plan_found && !plan_error),
      .moves        (plan_moves),
      .plan_table   (plan_table),
      .plan_bucket  (plan_bucket),
      .plan_slot    (plan_slot),
      .item         (rule_slot),
      .busy         (mover_busy),
      .error        (mover_error),
      .req_valid    (mover_req_valid),
      .req_ready    (slot_req_ready),
      .req_table    (mover_req_table),
      .req_op       (mover_req_op),
      .req_bucket   (mover_req_bucket),
      .req_data     (mover_req_data),
      .rsp_valid    (slot_rsp_valid && now.state == StateMove),
      .rsp_data     (slot_rsp_data),
      .rsp_ecc      (slot_rsp_ecc),
      .moved_valid  (moved_valid),
      .moved_rule_id(moved_rule_id),
      .moved_table  (moved_table),
      .moved_bucket (moved_bucket),
      .moved_slot   (moved_slot)
  );

  // Rule table writes run alongside the bucket moves
  apl_acl_rule_update #(
      .DEPTH(MaxMoves + 1)
  ) u_rule_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (update_valid),
      .push_ready   (update_ready),
      .push_relocate(update_relocate),
      .push_rule_id (update_rule_id),
      .push_word    (update_word),
      .busy         (update_busy),
      .req_valid    (update_req_valid),
      .req_ready    (rule_req_ready),
      .req_op       (update_req_op),
      .req_addr     (update_req_addr),
      .req_data     (update_req_data),
      .rsp_valid    (rule_rsp_valid && update_busy),
      .rsp_data     (rule_rsp_data),
      .rsp_ecc      (rule_rsp_ecc)
  );

  // Drive the bucket and overflow port of the current step
  always_comb begin
    slot_req_valid = 1'b0;
    slot_req_bank = path.stage_bank;
    slot_req_op = MaintRead;
    slot_req_addr = path.stage_addr;
    slot_req_data = path.word;
    slot_req_tag = '0;
    plan_read_ready = 1'b0;
    case (now.state)
      StatePlanWait: begin
        slot_req_valid = plan_read_valid;
        slot_req_bank = group_bank | BankIndexWidth'(plan_read_table);
        slot_req_addr = SlotAddrWidth'(plan_read_bucket);
        slot_req_tag = MaintTagWidth'(plan_read_table);
        plan_read_ready = slot_req_ready;
      end
      StateMove: begin
        slot_req_valid = mover_req_valid;
        slot_req_bank = group_bank | BankIndexWidth'(mover_req_table);
        slot_req_op = mover_req_op;
        slot_req_addr = SlotAddrWidth'(mover_req_bucket);
        slot_req_data = mover_req_data;
      end
      StateSlotRead: begin
        slot_req_valid = location_in_overflow || (location_in_group &&
                                                  32'(now.location.bucket) < AclBuckets);
        slot_req_bank = path_next.stage_bank;
        slot_req_addr = path_next.stage_addr;
      end
      StateAuditRead: begin
        slot_req_valid = !audit_rule;
        slot_req_bank  = path_next.stage_bank;
        slot_req_addr  = path_next.stage_addr;
      end
      StateStage: begin
        slot_req_valid = now.table_id != TableRule;
        slot_req_op = MaintStage;
      end
      default: ;
    endcase
  end

  // Drive the rule table port, shared with the update queue
  always_comb begin
    rule_req_valid = update_req_valid;
    rule_req_op = update_req_op;
    rule_req_addr = update_req_addr;
    rule_req_data = update_req_data;
    if (!update_busy) begin
      rule_req_valid = 1'b0;
      rule_req_op = MaintRead;
      rule_req_addr = RuleAddrWidth'(rule_id);
      rule_req_data = path.rule_word;
      case (now.state)
        StateRuleRead: rule_req_valid = 1'b1;
        StateAuditRead: begin
          rule_req_valid = audit_rule;
          rule_req_addr  = RuleAddrWidth'(audit_addr);
        end
        StateStage: begin
          rule_req_valid = now.table_id == TableRule;
          rule_req_op = MaintStage;
          rule_req_addr = RuleAddrWidth'(audit_addr);
        end
        default: ;
      endcase
    end
  end

  apl_acl_ports u_ports (
      .slot_req_valid(slot_req_valid),
      .slot_req_ready(slot_req_ready),
      .slot_req_bank (slot_req_bank),
      .slot_req_op   (slot_req_op),
      .slot_req_addr (slot_req_addr),
      .slot_req_data (slot_req_data),
      .slot_req_tag  (slot_req_tag),
      .slot_rsp_valid(slot_rsp_valid),
      .slot_rsp_op   (slot_rsp_op),
      .slot_rsp_tag  (slot_rsp_tag),
      .slot_rsp_data (slot_rsp_data),
      .slot_rsp_ecc  (slot_rsp_ecc),
      .rule_req_valid(rule_req_valid),
      .rule_req_ready(rule_req_ready),
      .rule_req_op   (rule_req_op),
      .rule_req_addr (rule_req_addr),
      .rule_req_data (rule_req_data),
      .rule_rsp_valid(rule_rsp_valid),
      .rule_rsp_op   (rule_rsp_op),
      .rule_rsp_data (rule_rsp_data),
      .rule_rsp_ecc  (rule_rsp_ecc),
      .commit_table  (commit.req_table),
      .staged        (staged),
      .commit_done   (commit_done),
      .rule_maint    (rule_maint),
      .bucket_maint  (bucket_maint),
      .overflow_maint(overflow_maint)
  );

  // File the deleted rule ID with the commit
  assign commit.free_valid = now.state == StateFree && !pending_full;
  assign commit.free = '{
          allocator: AllocatorIdWidth'(RuleAllocator),
          addr: BlockAddrWidth'(rule_id),
          size_class: '0
      };
  assign free_fire = commit.free_valid && commit.free_ready;

  // Request the commit only while the bank holds the word it will write
  assign commit.req_valid = now.state == StateCommit && staged;
  assign commit.req_table = now.status == StatusOk ? now.table_id : TableNone;
  assign commit.req_unlinks = now.unlinks && now.status == StatusOk;
  assign commit.req_last = 1'b1;
  assign commit.req_completion = '{
          data: path.reply_data,
          reserved: '0,
          ecc: now.ecc,
          status: now.status,
          opcode: apl_opcode_e'(opcode),
          seq: seq
      };
  assign commit_fire = commit.req_valid && commit.req_ready;
  assign commit_ok = commit_fire && now.status == StatusOk;

  // Write patterns and shadow range entries at the command's turn
  assign pattern_write_valid = commit_ok && is_pattern;
  assign pattern_write_group = field_group;
  assign pattern_write_value = pattern;
  assign range_write_valid = commit_ok && is_range_write;
  assign range_write_table = range_table;
  assign range_write_index = range_index;
  assign range_write_entry = range_entry;

endmodule
