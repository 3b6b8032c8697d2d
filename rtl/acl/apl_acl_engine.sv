// ACL update engine

module apl_acl_engine
  import apl_pkg::*;
  import apl_acl_engine_pkg::*;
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
    apl_acl_slot_if.engine slot,
    apl_maint_if.engine    rule_maint,

    // Group patterns
    output logic                   pattern_write_valid,
    output logic [            2:0] pattern_write_group,
    output logic [AclKeyWidth-1:0] pattern_write_value,

    // Range tables, written in the shadow copy and read in the active one
    output logic                                   range_write_valid,
    output apl_table_t                             range_write_table,
    output logic             [RangeIndexWidth-1:0] range_write_index,
    output apl_range_entry_t                       range_write_entry,
    output logic             [RangeIndexWidth-1:0] range_read_index,
    input  apl_range_entry_t                       range_src_entry,
    input  apl_range_entry_t                       range_dst_entry,
    input  logic                                   range_swapped,

    // Rule IDs back from deferred free
    input  logic                   rule_release_valid,
    output logic                   rule_release_ready,
    input  logic [RuleIdWidth-1:0] rule_release_id,

    // Use counts for software
    output logic [    RuleCountWidth-1:0] rules_used,
    output logic [OverflowCountWidth-1:0] overflow_used
);

  logic                                                              out_of_reset;

  // Sequencer step and words
  // verilator lint_off UNUSEDSIGNAL
  // The sequencer keeps its own step fields in the same words, so not every field is read here.
  apl_acl_engine_control_t                                           now;
  apl_acl_engine_path_t                                              path;
  // verilator lint_on UNUSEDSIGNAL

  // Command fields
  logic                    [                   7:0]                  opcode;
  logic                    [          SeqWidth-1:0]                  seq;
  logic                    [       RuleIdWidth-1:0]                  rule_id;
  apl_acl_slot_t                                                     rule_slot;
  apl_acl_action_t                                                   rule_action;
  logic                    [       AclKeyWidth-1:0]                  rule_mask;
  logic                    [                   2:0]                  field_group;
  logic                    [       AclKeyWidth-1:0]                  pattern;
  apl_table_t                                                        range_table;
  logic                    [   RangeIndexWidth-1:0]                  range_index;
  apl_range_entry_t                                                  range_entry;
  apl_table_t                                                        audit_table;
  logic                    [                   4:0]                  audit_lane;
  logic                    [         SlotWidth-1:0]                  audit_slice;
  logic                    [                   4:0]                  audit_slot_lane;
  // verilator lint_off UNUSEDSIGNAL
  // The address is range checked at decode, so its upper bits are zero.
  logic                    [    TableAddrWidth-1:0]                  audit_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic                    [                 127:0]                  audit_data;
  logic                                                              zero_lanes;
  logic                                                              is_insert;
  logic                                                              is_delete;
  logic                                                              is_pattern;
  logic                                                              is_range_write;
  logic                                                              is_range_swap;
  logic                                                              is_audit_read;
  logic                                                              is_audit_write;
  logic                                                              is_audit_repair;
  logic                                                              command_bad;

  // Directory
  logic                    [         AclGroups-1:0][AclKeyWidth-1:0] patterns;
  logic                    [         AclGroups-1:0]                  group_empty;
  logic                                                              overflow_free;
  logic                    [OverflowIndexWidth-1:0]                  overflow_lowest;
  logic                                                              lookup_pending;
  logic                                                              pending_full;
  logic                                                              commit_fire;
  logic                                                              commit_ok;
  logic                                                              free_fire;
  apl_rule_location_t                                                moved_location;
  apl_rule_location_t                                                overflow_location;

  // Bank ports
  logic                                                              slot_accept_ready;
  logic                                                              slot_req_valid;
  logic                                                              slot_req_ready;
  logic                    [    BankIndexWidth-1:0]                  slot_req_bank;
  apl_maint_op_e                                                     slot_req_op;
  logic                    [     SlotAddrWidth-1:0]                  slot_req_addr;
  logic                    [         SlotWidth-1:0]                  slot_req_slice;
  apl_acl_slot_t                                                     slot_req_data;
  logic                    [     MaintTagWidth-1:0]                  slot_req_tag;
  logic                                                              slot_rsp_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Each step knows which answer it waits for, so the answered operation is not decoded. Only
  // probe reads are tagged, with the table they read in bit 0 and the slot above it.
  apl_maint_op_e                                                     slot_rsp_op;
  apl_maint_op_e                                                     rule_rsp_op;
  logic                    [     MaintTagWidth-1:0]                  slot_rsp_tag;
  // Rule table requests carry no tag, because only one rule operation is open at a time.
  logic                    [     MaintTagWidth-1:0]                  unused_rule_tag;
  // verilator lint_on UNUSEDSIGNAL
  apl_acl_slot_t                                                     slot_rsp_data;
  apl_ecc_e                                                          slot_rsp_ecc;
  logic                                                              rule_accept_ready;
  logic                                                              rule_req_valid;
  logic                                                              rule_req_ready;
  apl_maint_op_e                                                     rule_req_op;
  logic                    [     RuleAddrWidth-1:0]                  rule_req_addr;
  apl_rule_word_t                                                    rule_req_data;
  logic                                                              rule_rsp_valid;
  apl_rule_word_t                                                    rule_rsp_data;
  apl_ecc_e                                                          rule_rsp_ecc;
  apl_ecc_e                [        MaintLanes-1:0]                  rule_rsp_lane_ecc;
  apl_ecc_e                [        MaintLanes-1:0]                  slot_rsp_lane_ecc;
  logic                                                              staged;

  // Planner and its client
  logic                                                              plan_start;
  logic                                                              plan_ready;
  logic                                                              plan_read_valid;
  logic                                                              plan_read_ready;
  logic                                                              plan_read_table;
  logic                    [       BucketWidth-1:0]                  plan_read_bucket;
  logic                                                              probe_valid;
  logic                                                              probe_error;
  logic                    [          AclSlots-1:0]                  probe_used;
  logic                    [          AclSlots-1:0][BucketWidth-1:0] probe_home;
  logic                                                              plan_done;
  logic                                                              plan_found;
  logic                                                              plan_error;
  logic                    [         MoveWidth-1:0]                  plan_moves;
  logic                    [            MaxMoves:0]                  plan_table;
  logic                    [            MaxMoves:0][BucketWidth-1:0] plan_bucket;
  logic                    [            MaxMoves:0][  SlotWidth-1:0] plan_slot;
  logic                    [       BucketWidth-1:0]                  item_home0;
  logic                    [       BucketWidth-1:0]                  item_home1;

  // Mover and rule table updates
  logic                                                              move_start;
  logic                                                              mover_busy;
  logic                                                              mover_error;
  logic                                                              mover_req_valid;
  logic                                                              mover_req_table;
  apl_maint_op_e                                                     mover_req_op;
  logic                    [       BucketWidth-1:0]                  mover_req_bucket;
  logic                    [         SlotWidth-1:0]                  mover_req_slot;
  apl_acl_slot_t                                                     mover_req_data;
  logic                                                              moved_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the rule ID of a moved slot goes to the rule table.
  apl_acl_slot_t                                                     moved_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                    [       RuleIdWidth-1:0]                  moved_rule_id;
  logic                                                              moved_table;
  logic                    [       BucketWidth-1:0]                  moved_bucket;
  logic                    [         SlotWidth-1:0]                  moved_slot;
  logic                                                              update_valid;
  logic                                                              update_ready;
  logic                                                              update_relocate;
  logic                    [       RuleIdWidth-1:0]                  update_rule_id;
  apl_rule_word_t                                                    update_word;
  logic                                                              update_busy;
  logic                                                              update_error;
  logic                                                              update_req_valid;
  apl_maint_op_e                                                     update_req_op;
  logic                    [     RuleAddrWidth-1:0]                  update_req_addr;
  apl_rule_word_t                                                    update_req_data;

  // Audit lanes
  logic                    [                 127:0]                  slot_lane;
  apl_acl_slot_t                                                     slot_merged;
  logic                    [                 127:0]                  rule_lane;
  apl_rule_word_t                                                    rule_merged;

  // Rule location
  logic                                                              location_in_group;
  logic                                                              location_in_overflow;

  // Refuse commands in a reset cycle, where the idle state would otherwise take one
  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Latch and check the command
  assign command.ready = out_of_reset && now.state == StateIdle;

  apl_acl_engine_decode u_command (
      .clk            (clk),
      .accept         (command.valid && command.ready),
      .fields         (command.fields),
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
      .audit_slot     (audit_slice),
      .audit_slot_lane(audit_slot_lane),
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
  apl_acl_engine_directory u_directory (
      .clk            (clk),
      .rst_n          (rst_n),
      .pattern_write  (commit_ok && is_pattern),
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

  // Read ranges and merge audit lanes
  assign range_read_index = RangeIndexWidth'(audit_addr);

  apl_acl_engine_lane #(
      .WIDTH(SlotWordWidth)
  ) u_slot_lane (
      .word       (path.slot),
      .lane       (audit_slot_lane),
      .new_data   (audit_data),
      .zero_others(zero_lanes),
      .lane_data  (slot_lane),
      .merged     (slot_merged)
  );

  apl_acl_engine_lane #(
      .WIDTH(RuleWordWidth)
  ) u_rule_lane (
      .word       (path.rule_word),
      .lane       (audit_lane),
      .new_data   (audit_data),
      .zero_others(zero_lanes),
      .lane_data  (rule_lane),
      .merged     (rule_merged)
  );

  // Sequence the command and drive the bank ports
  apl_acl_engine_sequencer u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .command_valid       (command.valid),
      .out_of_reset        (out_of_reset),
      .rule_id             (rule_id),
      .rule_slot           (rule_slot),
      .rule_mask           (rule_mask),
      .field_group         (GroupSelWidth'(field_group)),
      .range_table         (range_table),
      .audit_table         (audit_table),
      .audit_lane          (audit_lane),
      .audit_slice         (audit_slice),
      .audit_addr          (audit_addr),
      .is_insert           (is_insert),
      .is_delete           (is_delete),
      .is_pattern          (is_pattern),
      .is_range_swap       (is_range_swap),
      .is_audit_read       (is_audit_read),
      .is_audit_write      (is_audit_write),
      .is_audit_repair     (is_audit_repair),
      .zero_lanes          (zero_lanes),
      .command_bad         (command_bad),
      .range_src_entry     (range_src_entry),
      .range_dst_entry     (range_dst_entry),
      .patterns            (patterns),
      .group_empty         (group_empty),
      .lookup_pending      (lookup_pending),
      .overflow_free       (overflow_free),
      .overflow_lowest     (overflow_lowest),
      .location_in_group   (location_in_group),
      .location_in_overflow(location_in_overflow),
      .pending_full        (pending_full),
      .item_home0          (item_home0),
      .item_home1          (item_home1),
      .plan_start          (plan_start),
      .plan_ready          (plan_ready),
      .plan_done           (plan_done),
      .plan_found          (plan_found),
      .plan_error          (plan_error),
      .place_table         (plan_table[0]),
      .place_bucket        (plan_bucket[0]),
      .place_slot          (plan_slot[0]),
      .plan_read_valid     (plan_read_valid),
      .plan_read_ready     (plan_read_ready),
      .plan_read_table     (plan_read_table),
      .plan_read_bucket    (plan_read_bucket),
      .mover_busy          (mover_busy),
      .mover_error         (mover_error),
      .mover_req_valid     (mover_req_valid),
      .mover_req_table     (mover_req_table),
      .mover_req_op        (mover_req_op),
      .mover_req_bucket    (mover_req_bucket),
      .mover_req_slot      (mover_req_slot),
      .mover_req_data      (mover_req_data),
      .update_ready        (update_ready),
      .update_busy         (update_busy),
      .update_req_valid    (update_req_valid),
      .update_req_op       (update_req_op),
      .update_req_addr     (update_req_addr),
      .update_req_data     (update_req_data),
      .slot_lane           (slot_lane),
      .rule_lane           (rule_lane),
      .slot_merged         (slot_merged),
      .rule_merged         (rule_merged),
      .slot_accept_ready   (slot_accept_ready),
      .slot_req_valid      (slot_req_valid),
      .slot_req_ready      (slot_req_ready),
      .slot_req_bank       (slot_req_bank),
      .slot_req_op         (slot_req_op),
      .slot_req_addr       (slot_req_addr),
      .slot_req_slice      (slot_req_slice),
      .slot_req_data       (slot_req_data),
      .slot_req_tag        (slot_req_tag),
      .slot_rsp_valid      (slot_rsp_valid),
      .slot_rsp_data       (slot_rsp_data),
      .slot_rsp_ecc        (slot_rsp_ecc),
      .slot_rsp_lane_ecc   (slot_rsp_lane_ecc),
      .rule_accept_ready   (rule_accept_ready),
      .rule_req_valid      (rule_req_valid),
      .rule_req_ready      (rule_req_ready),
      .rule_req_op         (rule_req_op),
      .rule_req_addr       (rule_req_addr),
      .rule_req_data       (rule_req_data),
      .rule_rsp_valid      (rule_rsp_valid),
      .rule_rsp_data       (rule_rsp_data),
      .rule_rsp_ecc        (rule_rsp_ecc),
      .rule_rsp_lane_ecc   (rule_rsp_lane_ecc),
      .staged              (staged),
      .commit_ready        (commit.req_ready),
      .free_ready          (commit.free_ready),
      .slot_commit_done    (slot.commit_done),
      .rule_commit_done    (rule_maint.commit_done),
      .range_swapped       (range_swapped),
      .now                 (now),
      .path                (path)
  );

  // Hash the new rule for the group being tried
  apl_acl_hash u_item_hash (
      .value  (rule_slot.value),
      .pattern(path.group_pattern),
      .home0  (item_home0),
      .home1  (item_home1)
  );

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
      .rsp_error     (probe_error),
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

  // Hash the rules of each probed bucket into the other table
  apl_acl_engine_probe u_probe (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsp_valid  (now.state == StatePlanWait && slot_rsp_valid),
      .rsp_table  (slot_rsp_tag[0]),
      .rsp_slice  (slot_rsp_tag[SlotWidth:1]),
      .rsp_ecc    (slot_rsp_ecc),
      .slot       (path.slot),
      .pattern    (path.group_pattern),
      .probe_valid(probe_valid),
      .probe_error(probe_error),
      .probe_used (probe_used),
      .probe_home (probe_home)
  );

  // Move the victims and stage the new rule
  assign move_start = now.state == StatePlanWait && plan_done && plan_found && !plan_error;

  apl_mover #(
      .ENTRY_T  (apl_acl_slot_t),
      .SLOTS    (AclSlots),
      .BUCKET_W (BucketWidth),
      .MAX_MOVES(MaxMoves),
      .RELOCATE (1'b1),
      .SLICED   (1'b1)
  ) u_mover (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (move_start),
      .moves           (plan_moves),
      .plan_table      (plan_table),
      .plan_bucket     (plan_bucket),
      .plan_slot       (plan_slot),
      .item            (rule_slot),
      .busy            (mover_busy),
      .error           (mover_error),
      .relocations_done(!update_busy),
      .relocation_error(update_error),
      .req_valid       (mover_req_valid),
      .req_ready       (slot_accept_ready),
      .req_table       (mover_req_table),
      .req_op          (mover_req_op),
      .req_bucket      (mover_req_bucket),
      .req_slot        (mover_req_slot),
      .req_data        (mover_req_data),
      .rsp_valid       (slot_rsp_valid && now.state == StateMove),
      .rsp_data        (slot_rsp_data),
      .rsp_ecc         (slot_rsp_ecc),
      .moved_valid     (moved_valid),
      .moved_entry     (moved_entry),
      .moved_table     (moved_table),
      .moved_bucket    (moved_bucket),
      .moved_slot      (moved_slot)
  );

  assign moved_rule_id = moved_entry.rule_id;

  // Queue each move's new location, then the new rule's entry or a delete's cleared one
  always_comb begin
    moved_location = '0;
    moved_location.group = now.group;
    moved_location.table_sel = moved_table;
    moved_location.bucket = 9'(moved_bucket);
    moved_location.slot = moved_slot;
    overflow_location = '0;
    overflow_location.overflow = 1'b1;
    overflow_location[6:0] = 7'(overflow_lowest);
    update_valid = 1'b0;
    update_relocate = 1'b0;
    update_rule_id = rule_id;
    update_word = '0;
    case (now.state)
      StateMove: begin
        update_valid = moved_valid;
        update_relocate = 1'b1;
        update_rule_id = moved_rule_id;
        update_word.location = moved_location;
        if (!mover_busy && !mover_error) begin
          update_valid = 1'b1;
          update_relocate = 1'b0;
          update_rule_id = rule_id;
          update_word = '{valid: 1'b1, location: now.location, action: rule_action};
        end
      end
      StateOverflow: begin
        update_valid = overflow_free;
        update_word  = '{valid: 1'b1, location: overflow_location, action: rule_action};
      end
      StateDeleteRule: begin
        update_valid = 1'b1;
        update_word = path.rule_word;
        update_word.valid = 1'b0;
      end
      default: ;
    endcase
  end

  // Rule table writes run alongside the bucket moves
  apl_acl_engine_rules #(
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
      .clear_error  (move_start),
      .read_error   (update_error),
      .req_valid    (update_req_valid),
      .req_ready    (rule_accept_ready),
      .req_op       (update_req_op),
      .req_addr     (update_req_addr),
      .req_data     (update_req_data),
      .rsp_valid    (rule_rsp_valid && update_busy),
      .rsp_data     (rule_rsp_data),
      .rsp_ecc      (rule_rsp_ecc)
  );

  // Drive the slot port
  assign slot.req_valid = slot_req_valid;
  assign slot.req_bank = slot_req_bank;
  assign slot.req_op = slot_req_op;
  assign slot.req_addr = slot_req_addr;
  assign slot.req_slice = slot_req_slice;
  assign slot.req_data = slot_req_data;
  assign slot.req_tag = slot_req_tag;
  assign slot_req_ready = slot.req_ready;
  assign slot_rsp_valid = slot.rsp_valid;
  assign slot_rsp_op = slot.rsp_op;
  assign slot_rsp_tag = slot.rsp_tag;
  assign slot_rsp_data = slot.rsp_data;
  assign slot_rsp_ecc = slot.rsp_ecc;
  assign slot_rsp_lane_ecc = slot.rsp_lane_ecc;

  // Drive the rule port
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

  // Select the staging flag of the committed table
  always_comb begin
    staged = 1'b1;
    if (commit.req_table == TableRule) begin
      staged = rule_maint.staged;
    end else if (commit.req_table == TableOverflow) begin
      staged = slot.staged[BucketTables];
    end
    for (int bank = 0; bank < BucketTables; bank++) begin
      if (commit.req_table == TableAclBucket0 + apl_table_t'(bank)) staged = slot.staged[bank];
    end
  end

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

  // Write patterns and shadow range entries in the cycle after the command's turn
  // Both leave flops, because the grant comes late in the cycle. The next command decodes two
  // cycles later at the earliest, so no swap or audit read sees the shadow before the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pattern_write_valid <= 1'b0;
      range_write_valid   <= 1'b0;
    end else begin
      pattern_write_valid <= commit_ok && is_pattern;
      range_write_valid   <= commit_ok && is_range_write;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_ok && is_pattern) begin
      pattern_write_group <= field_group;
      pattern_write_value <= pattern;
    end
    if (commit_ok && is_range_write) begin
      range_write_table <= range_table;
      range_write_index <= range_index;
      range_write_entry <= range_entry;
    end
  end

endmodule
