// ACL engine command sequencer

module apl_acl_engine_sequencer
  import apl_pkg::*;
  import apl_acl_engine_pkg::*;
#(
    localparam int unsigned BucketTables = 2 * AclGroups
) (
    input logic clk,
    input logic rst_n,

    // Decoded command
    input logic                                  command_valid,
    input logic                                  out_of_reset,
    input logic             [   RuleIdWidth-1:0] rule_id,
    input apl_acl_slot_t                         rule_slot,
    input logic             [   AclKeyWidth-1:0] rule_mask,
    input logic             [ GroupSelWidth-1:0] field_group,
    input apl_table_t                            range_table,
    input apl_table_t                            audit_table,
    input logic             [               4:0] audit_lane,
    input logic             [     SlotWidth-1:0] audit_slice,
    // verilator lint_off UNUSEDSIGNAL
    // The address is range checked at decode, so its upper bits are zero.
    input logic             [TableAddrWidth-1:0] audit_addr,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  is_insert,
    input logic                                  is_delete,
    input logic                                  is_pattern,
    input logic                                  is_range_swap,
    input logic                                  is_audit_read,
    input logic                                  is_audit_write,
    input logic                                  is_audit_repair,
    input logic                                  zero_lanes,
    input logic                                  command_bad,
    input apl_range_entry_t                      range_src_entry,
    input apl_range_entry_t                      range_dst_entry,

    // Directory
    input logic [         AclGroups-1:0][AclKeyWidth-1:0] patterns,
    input logic [         AclGroups-1:0]                  group_empty,
    input logic                                           lookup_pending,
    input logic                                           overflow_free,
    input logic [OverflowIndexWidth-1:0]                  overflow_lowest,
    input logic                                           location_in_group,
    input logic                                           location_in_overflow,
    input logic                                           pending_full,

    // Planner
    input  logic [BucketWidth-1:0] item_home0,
    input  logic [BucketWidth-1:0] item_home1,
    output logic                   plan_start,
    input  logic                   plan_ready,
    input  logic                   plan_done,
    input  logic                   plan_found,
    input  logic                   plan_error,
    input  logic                   place_table,
    input  logic [BucketWidth-1:0] place_bucket,
    input  logic [  SlotWidth-1:0] place_slot,
    input  logic                   plan_read_valid,
    output logic                   plan_read_ready,
    input  logic                   plan_read_table,
    input  logic [BucketWidth-1:0] plan_read_bucket,

    // Mover
    input logic                            mover_busy,
    input logic                            mover_error,
    input logic                            mover_req_valid,
    input logic                            mover_req_table,
    input apl_maint_op_e                   mover_req_op,
    input logic          [BucketWidth-1:0] mover_req_bucket,
    input logic          [  SlotWidth-1:0] mover_req_slot,
    input apl_acl_slot_t                   mover_req_data,

    // Rule table update queue
    input logic                               update_ready,
    input logic                               update_busy,
    input logic                               update_req_valid,
    input apl_maint_op_e                      update_req_op,
    input logic           [RuleAddrWidth-1:0] update_req_addr,
    input apl_rule_word_t                     update_req_data,

    // Audit lanes
    input logic           [127:0] slot_lane,
    input logic           [127:0] rule_lane,
    input apl_acl_slot_t          slot_merged,
    input apl_rule_word_t         rule_merged,

    // Bucket and overflow port, with the ready of its buffer for the mover
    output logic                               slot_accept_ready,
    output logic                               slot_req_valid,
    input  logic                               slot_req_ready,
    output logic          [BankIndexWidth-1:0] slot_req_bank,
    output apl_maint_op_e                      slot_req_op,
    output logic          [ SlotAddrWidth-1:0] slot_req_addr,
    output logic          [     SlotWidth-1:0] slot_req_slice,
    output apl_acl_slot_t                      slot_req_data,
    output logic          [ MaintTagWidth-1:0] slot_req_tag,
    input  logic                               slot_rsp_valid,
    input  apl_acl_slot_t                      slot_rsp_data,
    input  apl_ecc_e                           slot_rsp_ecc,
    input  apl_ecc_e      [    MaintLanes-1:0] slot_rsp_lane_ecc,

    // Rule table port, with the ready of its buffer for the update queue
    output logic                               rule_accept_ready,
    output logic                               rule_req_valid,
    input  logic                               rule_req_ready,
    output apl_maint_op_e                      rule_req_op,
    output logic           [RuleAddrWidth-1:0] rule_req_addr,
    output apl_rule_word_t                     rule_req_data,
    input  logic                               rule_rsp_valid,
    input  apl_rule_word_t                     rule_rsp_data,
    input  apl_ecc_e                           rule_rsp_ecc,
    input  apl_ecc_e       [   MaintLanes-1:0] rule_rsp_lane_ecc,

    // Commit, staging and free handshakes
    input logic                  staged,
    input logic                  commit_ready,
    input logic                  free_ready,
    input logic [BucketTables:0] slot_commit_done,
    input logic                  rule_commit_done,
    input logic                  range_swapped,

    // Step and words of the command
    output apl_acl_engine_control_t now,
    output apl_acl_engine_path_t    path
);

  apl_acl_engine_control_t                      next;
  apl_acl_engine_path_t                         path_next;
  logic                    [     AclGroups-1:0] groups_left;
  logic                    [               2:0] first_left;
  logic                    [BankIndexWidth-1:0] group_bank;
  apl_rule_location_t                           placed_location;
  apl_rule_location_t                           overflow_location;
  logic                                         audit_bucket;
  logic                                         audit_rule;
  logic                                         audit_overflow;
  logic                                         audit_range;
  logic                                         other_lane_lost;
  apl_ecc_e                                     lane_status;
  logic                    [BankIndexWidth-1:0] located_bank;
  logic                    [ SlotAddrWidth-1:0] located_addr;
  logic                    [     SlotWidth-1:0] located_slice;
  logic                    [BankIndexWidth-1:0] audit_bank;
  apl_table_t                                   commit_table;
  logic                                         commit_fire;
  logic                                         commit_done;
  logic                                         free_fire;

  // Requests into the port buffers
  typedef struct packed {
    logic [BankIndexWidth-1:0] bank;
    apl_maint_op_e             op;
    logic [SlotAddrWidth-1:0]  addr;
    logic [SlotWidth-1:0]      slice;
    apl_acl_slot_t             data;
    logic [MaintTagWidth-1:0]  tag;
  } slot_request_t;

  typedef struct packed {
    apl_maint_op_e            op;
    logic [RuleAddrWidth-1:0] addr;
    apl_rule_word_t           data;
  } rule_request_t;

  logic          slot_request_valid;
  slot_request_t slot_request;
  slot_request_t slot_buffered;
  logic          slot_push;
  logic          rule_request_valid;
  rule_request_t rule_request;
  rule_request_t rule_buffered;
  logic          rule_push;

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

  // Locations in a group and in the overflow array
  always_comb begin
    placed_location = '0;
    placed_location.group = now.group;
    placed_location.table_sel = place_table;
    placed_location.bucket = 9'(place_bucket);
    placed_location.slot = place_slot;
    overflow_location = '0;
    overflow_location.overflow = 1'b1;
    overflow_location[6:0] = 7'(overflow_lowest);
  end

  // Address the slot that the rule table names
  // The slot read and audit requests take these from registers, not from the next-state logic,
  // because the slice fans out to every bucket bank.
  assign located_bank = location_in_overflow ? OverflowBank :
      BankIndexWidth'({now.location.group, now.location.table_sel});
  assign located_addr = location_in_overflow ? SlotAddrWidth'(now.location[6:0]) :
      SlotAddrWidth'(now.location.bucket);
  assign located_slice = location_in_overflow ? '0 : now.location.slot;

  // Classify the audited table
  assign audit_rule = audit_table == TableRule;
  assign audit_overflow = audit_table == TableOverflow;
  assign audit_range = audit_table == TableSrcRange || audit_table == TableDstRange;
  assign audit_bucket = !audit_rule && !audit_overflow;
  assign audit_bank = audit_overflow ? OverflowBank :
      BankIndexWidth'(audit_table - TableAclBucket0);

  // Take the addressed lane's status, and find any other uncorrectable lane
  always_comb begin
    lane_status = EccClean;
    other_lane_lost = 1'b0;
    for (int lane = 0; lane < MaintLanes; lane++) begin
      if (5'(lane) == audit_lane) lane_status = path.lane_ecc[lane];
      else if (path.lane_ecc[lane] == EccUncorrectable) other_lane_lost = 1'b1;
    end
  end

  // Take the commit and free handshakes from the raw readies
  assign commit_table = now.status == StatusOk ? now.table_id : TableNone;
  assign commit_fire = now.state == StateCommit && staged && commit_ready;
  assign free_fire = now.state == StateFree && !pending_full && free_ready;

  // Select the commit flag of the committed table
  always_comb begin
    commit_done = 1'b0;
    if (now.table_id == TableRule) begin
      commit_done = rule_commit_done;
    end else if (now.table_id == TableSrcRange || now.table_id == TableDstRange) begin
      commit_done = range_swapped;
    end else if (now.table_id == TableOverflow) begin
      commit_done = slot_commit_done[BucketTables];
    end
    for (int bank = 0; bank < BucketTables; bank++) begin
      if (now.table_id == TableAclBucket0 + apl_table_t'(bank))
        commit_done = slot_commit_done[bank];
    end
  end

  // Sequence the command
  always_comb begin
    next = now;
    path_next = path;
    plan_start = 1'b0;

    case (now.state)
      StateIdle: begin
        if (command_valid && out_of_reset) next.state = StateDecode;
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
        next.slice = '0;
        next.zero_left = '0;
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
          if (!group_empty[field_group]) next.status = StatusGroupNotEmpty;
        end else if (is_range_swap) begin
          next.table_id = range_table;
        end else if (is_audit_read && audit_range) begin
          path_next.reply_data = 128'(audit_table == TableDstRange ? range_dst_entry :
              range_src_entry);
        end else if (is_audit_read || is_audit_write || is_audit_repair) begin
          next.state = StateAuditRead;
        end
      end

      // Wait until a deleted rule ID is back from deferred free
      StateRelease: begin
        if (!lookup_pending) next.state = StateRuleRead;
      end

      StateRuleRead: begin
        if (rule_push) next.state = StateRuleWait;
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
        if (slot_rsp_valid) path_next.slot = slot_rsp_data;
        if (slot_push) next.slice = now.slice + 1'b1;
        if (plan_done) begin
          next.location = placed_location;
          next.table_id = TableAclBucket0 + apl_table_t'({now.group, place_table});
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

      // Leave once the new rule's entry is queued behind the moves
      StateMove: begin
        if (!mover_busy) begin
          next.state = StateSettle;
          if (mover_error) next.status = StatusEccError;
          else if (!update_ready) next.state = StateMove;
        end
      end

      StateOverflow: begin
        next.state = StateCommit;
        if (!overflow_free) begin
          next.status = StatusTableFull;
        end else begin
          if (update_ready) begin
            next.overflow = 1'b1;
            next.location = overflow_location;
            next.table_id = TableOverflow;
            next.state = StateStage;
            next.slice = '0;
            path_next.slot = rule_slot;
            path_next.stage_bank = OverflowBank;
            path_next.stage_addr = SlotAddrWidth'(overflow_lowest);
          end else begin
            next.state = StateOverflow;
          end
        end
      end

      // Read the slot the rule table names, unless the location is out of range
      StateSlotRead: begin
        path_next.stage_bank = located_bank;
        path_next.stage_addr = located_addr;
        next.slice = located_slice;
        if (!location_in_overflow && !(location_in_group &&
                                       32'(now.location.bucket) < AclBuckets)) begin
          next.state = StateDeleteRule;
        end else if (slot_push) begin
          next.state = StateSlotWait;
        end
      end

      StateSlotWait: begin
        if (slot_rsp_valid) begin
          path_next.slot = '0;
          next.slot_match = slot_rsp_data.valid && slot_rsp_data.rule_id == rule_id;
          next.state = StateDeleteRule;
          if (slot_rsp_ecc == EccUncorrectable) begin
            next.status = StatusEccError;
            next.state  = StateCommit;
          end else if (slot_rsp_data.valid && slot_rsp_data.rule_id == rule_id) begin
            next.table_id = location_in_overflow ? TableOverflow :
                TableAclBucket0 + apl_table_t'({now.location.group, now.location.table_sel});
          end
        end
      end

      // Clear the entry's valid bit and keep its action for lookups still in flight
      StateDeleteRule: begin
        next.unlinks = 1'b1;
        if (update_ready) next.state = now.slot_match ? StateStage : StateSettle;
      end

      StateAuditRead: begin
        path_next.stage_bank = audit_bank;
        path_next.stage_addr = SlotAddrWidth'(audit_addr);
        next.slice = audit_slice;
        if (audit_rule ? rule_push : slot_push) next.state = StateAuditWait;
      end

      StateAuditWait: begin
        if (audit_rule ? rule_rsp_valid : slot_rsp_valid) begin
          path_next.slot = slot_rsp_data;
          path_next.rule_word = rule_rsp_data;
          path_next.lane_ecc = audit_rule ? rule_rsp_lane_ecc : slot_rsp_lane_ecc;
          next.ecc = audit_rule ? rule_rsp_ecc : slot_rsp_ecc;
          next.state = StateAuditDecide;
        end
      end

      // Answer a read, or commit the merged word once the ECC rules allow it
      StateAuditDecide: begin
        next.state = StateCommit;
        if (is_audit_read) begin
          next.ecc = lane_status;
          path_next.reply_data = audit_rule ? rule_lane : slot_lane;
        end else begin
          next.ecc = EccClean;
          if (is_audit_repair && now.ecc != EccUncorrectable) begin
            next.status = StatusNotRepaired;
          end else if (!zero_lanes && other_lane_lost) begin
            next.status = StatusEccError;
          end else begin
            next.table_id = audit_table;
            next.state = StateStage;
            next.zero_left = zero_lanes && audit_bucket ? SlotWidth'(AclSlots - 1) : '0;
            path_next.slot = slot_merged;
            path_next.rule_word = rule_merged;
          end
        end
      end

      StateStage: begin
        if (now.table_id == TableRule ? rule_push : slot_push) begin
          next.stage_open = 1'b1;
          next.state = StateSettle;
        end
      end

      // Wait for the staged word and every rule table write. An audit write with ZERO_LANES then
      // stages the bucket's other slots as zeros into the same staged word.
      StateSettle: begin
        if (now.stage_open && (slot_rsp_valid || (rule_rsp_valid && now.table_id == TableRule))) begin
          next.stage_open = 1'b0;
        end
        if (now.zero_left != '0 && !next.stage_open) begin
          next.zero_left = now.zero_left - 1'b1;
          next.slice = now.slice + 1'b1;
          path_next.slot = '0;
          next.state = StateStage;
        end else if (!update_busy && !next.stage_open) begin
          next.state = now.unlinks && now.status == StatusOk ? StateFree : StateCommit;
        end
      end

      StateFree: begin
        if (free_fire) next.state = StateCommit;
      end

      // Wait for the commit of a range swap too, until the front end has copied the shadow. An
      // audit read right behind the swap reads the active entry at decode and would get the old one.
      StateCommit: begin
        if (commit_fire) begin
          next.state = commit_table == TableNone ? StateIdle : StateCommitWait;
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

  // Build the bucket and overflow request of the current step
  // Planner reads send zero data, because the answers they collect rewrite the slot word while a
  // read waits in front of a busy bank.
  always_comb begin
    slot_request_valid = 1'b0;
    slot_request = '{
        bank: path.stage_bank,
        op: MaintRead,
        addr: path.stage_addr,
        slice: now.slice,
        data: path.slot,
        tag: '0
    };
    case (now.state)
      StatePlanWait: begin
        slot_request_valid = plan_read_valid;
        slot_request.bank  = group_bank | BankIndexWidth'(plan_read_table);
        slot_request.addr  = SlotAddrWidth'(plan_read_bucket);
        slot_request.data  = '0;
        slot_request.tag   = MaintTagWidth'({now.slice, plan_read_table});
      end
      StateMove: begin
        slot_request_valid = mover_req_valid;
        slot_request.bank = group_bank | BankIndexWidth'(mover_req_table);
        slot_request.op = mover_req_op;
        slot_request.addr = SlotAddrWidth'(mover_req_bucket);
        slot_request.slice = mover_req_slot;
        slot_request.data = mover_req_data;
      end
      StateSlotRead: begin
        slot_request_valid = location_in_overflow || (location_in_group &&
                                                      32'(now.location.bucket) < AclBuckets);
        slot_request.bank = located_bank;
        slot_request.addr = located_addr;
        slot_request.slice = located_slice;
      end
      StateAuditRead: begin
        slot_request_valid = !audit_rule;
        slot_request.bank  = audit_bank;
        slot_request.addr  = SlotAddrWidth'(audit_addr);
        slot_request.slice = audit_slice;
      end
      StateStage: begin
        slot_request_valid = now.table_id != TableRule;
        slot_request.op = MaintStage;
      end
      default: ;
    endcase
  end

  assign slot_push = slot_request_valid && slot_accept_ready;

  // Take the planner's read on the last slice it needs
  // The planner's valid is left out, because the planner qualifies its own handshake and the
  // valid would reach this output through logic.
  assign plan_read_ready = now.state == StatePlanWait && slot_accept_ready &&
      now.slice == SlotWidth'(AclSlots - 1);

  // Buffer the slot request, so the port leaves flops
  apl_skid #(
      .WIDTH($bits(slot_request_t))
  ) u_slot_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slot_request_valid),
      .in_ready (slot_accept_ready),
      .in_data  (slot_request),
      .out_valid(slot_req_valid),
      .out_ready(slot_req_ready),
      .out_data (slot_buffered)
  );

  assign slot_req_bank  = slot_buffered.bank;
  assign slot_req_op    = slot_buffered.op;
  assign slot_req_addr  = slot_buffered.addr;
  assign slot_req_slice = slot_buffered.slice;
  assign slot_req_data  = slot_buffered.data;
  assign slot_req_tag   = slot_buffered.tag;

  // Build the rule table request, shared with the update queue
  always_comb begin
    rule_request_valid = update_req_valid;
    rule_request = '{op: update_req_op, addr: update_req_addr, data: update_req_data};
    if (!update_busy) begin
      rule_request_valid = 1'b0;
      rule_request = '{op: MaintRead, addr: RuleAddrWidth'(rule_id), data: path.rule_word};
      case (now.state)
        StateRuleRead: rule_request_valid = 1'b1;
        StateAuditRead: begin
          rule_request_valid = audit_rule;
          rule_request.addr  = RuleAddrWidth'(audit_addr);
        end
        StateStage: begin
          rule_request_valid = now.table_id == TableRule;
          rule_request.op = MaintStage;
          rule_request.addr = RuleAddrWidth'(audit_addr);
        end
        default: ;
      endcase
    end
  end

  assign rule_push = rule_request_valid && rule_accept_ready;

  // Buffer the rule table request
  apl_skid #(
      .WIDTH($bits(rule_request_t))
  ) u_rule_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rule_request_valid),
      .in_ready (rule_accept_ready),
      .in_data  (rule_request),
      .out_valid(rule_req_valid),
      .out_ready(rule_req_ready),
      .out_data (rule_buffered)
  );

  assign rule_req_op   = rule_buffered.op;
  assign rule_req_addr = rule_buffered.addr;
  assign rule_req_data = rule_buffered.data;

endmodule
