// Host and anchor table update

module apl_host_update
  import apl_pkg::*;
  import apl_route_pkg::*;
#(
    // Entry layout: valid bit on top, then the key (VRF and ADDR_W address bits) from KEY_LSB up
    parameter int unsigned ENTRY_W = $bits(apl_host_entry_t),
    parameter int unsigned KEY_LSB = $bits(apl_route_word_t),
    parameter int unsigned ADDR_W = AddrWidth,
    parameter int unsigned BUCKETS = HostBuckets,
    parameter apl_table_t TABLE_WAY0 = TableHostWay0,
    parameter apl_table_t TABLE_WAY1 = TableHostWay1,
    parameter apl_table_t TABLE_STASH = TableHostStash,
    // Leave each route step to the client: report the lookup, then place, rewrite or release on
    // its request, and stage without asking for the commit, which the client requests.
    parameter bit HOLD = 1'b0,
    // Commit an audit write or repair of a way word with every entry invalid
    parameter bit CLEAR_VALID = 1'b0,
    localparam int unsigned Ways = 2,
    localparam int unsigned Slots = HostSlots,
    localparam int unsigned StashEntries = HostStashEntries,
    localparam int unsigned MaxMoves = 8,
    localparam int unsigned IndexWidth = width_of(BUCKETS),
    localparam int unsigned StashIndexWidth = width_of(StashEntries),
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned MoveWidth = $clog2(MaxMoves + 1),
    localparam int unsigned BucketWordWidth = Slots * ENTRY_W
) (
    input logic clk,
    input logic rst_n,

    // Command from the route control
    input  logic              start,
    input  apl_host_command_t command,
    output logic              done,

    // Commit request, or the completion of a command that commits nothing
    output logic                       finish_valid,
    input  logic                       finish_ready,
    output apl_table_t                 finish_table,
    output apl_status_e                finish_status,
    output apl_ecc_e                   finish_ecc,
    output logic        [LaneBits-1:0] finish_data,

    // Client steps, with HOLD
    output logic                           held,
    output apl_status_e                    held_status,
    output logic                           found,
    output logic             [ENTRY_W-1:0] found_entry,
    input  logic                           action_valid,
    input  apl_host_action_e               action,
    input  logic             [ENTRY_W-1:0] action_entry,
    output logic                           staged_valid,
    output apl_table_t                     staged_table,

    apl_maint_if.engine way_maint  [Ways],
    apl_maint_if.engine stash_maint
);

  localparam int unsigned KeyWidth = VrfFieldWidth + ADDR_W;
  localparam int unsigned StashCountWidth = StashIndexWidth + 1;
  localparam int unsigned StashLaneWidth = (ENTRY_W + 1) / 2;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef entry_t [Slots-1:0] bucket_t;

  // Requests are tagged by step, and stash lookups also by entry
  localparam int unsigned TagKindWidth = 3;
  localparam int unsigned EntryTagWidth = MaintTagWidth - TagKindWidth;

  typedef enum logic [TagKindWidth-1:0] {
    KindLookup,
    KindPlan,
    KindMove,
    KindStage,
    KindAudit
  } tag_e;

  typedef enum logic [3:0] {
    StateIdle,
    StateLookup,
    StateDecide,
    StateHold,
    StatePlan,
    StateMove,
    StateStage,
    StateSettle,
    StateCommit,
    StateFinish,
    StateReport,
    StateAuditRead,
    StateAuditWait,
    StateAuditDecide
  } state_e;

  state_e                                                     state;
  state_e                                                     state_next;
  apl_host_command_t                                          held_command;
  logic                                                       client;
  entry_t                                                     item;
  entry_t                                                     client_entry;
  logic              [       KeyWidth-1:0]                    item_key;
  logic                                                       command_stash;
  logic                                                       command_way;
  logic                                                       audit_stash;
  logic                                                       audit_way;
  logic              [           Ways-1:0][   IndexWidth-1:0] item_home;
  logic              [           Ways-1:0][   IndexWidth-1:0] home;

  // Lookup of both homes and the stash
  logic              [           Ways-1:0]                    way_sent;
  logic              [           Ways-1:0]                    way_answered;
  logic              [StashCountWidth-1:0]                    stash_sent;
  logic              [StashCountWidth-1:0]                    stash_answered;
  bucket_t           [           Ways-1:0]                    home_word;
  logic              [           Ways-1:0]                    home_lost;
  logic              [           Ways-1:0][        Slots-1:0] home_match;
  logic              [   StashEntries-1:0]                    stash_used;
  logic              [   StashEntries-1:0]                    stash_match;
  entry_t                                                     stash_entry;
  entry_t                                                     stash_found_entry;
  logic                                                       stash_rsp_valid;
  logic              [       KeyWidth-1:0]                    stash_rsp_key;
  logic              [  EntryTagWidth-1:0]                    stash_rsp_index;
  logic                                                       lookup_done;
  logic                                                       found_stash;
  logic                                                       found_way;
  logic              [      SlotWidth-1:0]                    found_slot;
  logic              [StashIndexWidth-1:0]                    found_index;
  logic                                                       stash_free;
  logic              [StashIndexWidth-1:0]                    free_entry;
  entry_t                                                     new_entry;
  bucket_t                                                    found_word;

  // Planner and mover
  logic                                                       plan_start;
  logic                                                       plan_read_valid;
  logic                                                       plan_read_ready;
  logic                                                       plan_read_table;
  logic              [     IndexWidth-1:0]                    plan_read_bucket;
  logic                                                       probe_valid;
  logic                                                       probe_way;
  apl_ecc_e                                                   probe_ecc;
  bucket_t                                                    probe_word;
  logic              [          Slots-1:0]                    probe_used;
  logic              [          Slots-1:0][   IndexWidth-1:0] probe_home;
  logic              [          Slots-1:0][   IndexWidth-1:0] slot_home0;
  logic              [          Slots-1:0][   IndexWidth-1:0] slot_home1;
  logic                                                       plan_done;
  logic                                                       plan_found;
  logic                                                       plan_error;
  logic              [      MoveWidth-1:0]                    plan_moves;
  logic              [         MaxMoves:0]                    plan_table;
  logic              [         MaxMoves:0][   IndexWidth-1:0] plan_bucket;
  logic              [         MaxMoves:0][    SlotWidth-1:0] plan_slot;
  bucket_t                                                    placed_word;
  logic                                                       mover_start;
  logic                                                       mover_busy;
  logic                                                       mover_error;
  logic                                                       mover_valid;
  logic                                                       mover_way;
  apl_maint_op_e                                              mover_op;
  logic              [     IndexWidth-1:0]                    mover_bucket;
  bucket_t                                                    mover_data;

  // Way responses merged, for the one-at-a-time reads of the planner and mover
  logic              [           Ways-1:0]                    way_ready;
  logic              [           Ways-1:0]                    way_staged;
  logic              [           Ways-1:0]                    way_commit_done;
  logic              [           Ways-1:0]                    way_rsp_valid;
  bucket_t           [           Ways-1:0]                    way_rsp_data;
  apl_ecc_e          [           Ways-1:0]                    way_rsp_ecc;
  apl_ecc_e          [           Ways-1:0][   MaintLanes-1:0] way_rsp_lane_ecc;
  logic              [           Ways-1:0][MaintTagWidth-1:0] way_rsp_tag;
  logic              [           Ways-1:0]                    way_rsp_stage;
  tag_e                                                       stash_rsp_kind;
  logic                                                       any_rsp_valid;
  logic              [  MaintTagWidth-1:0]                    any_rsp_tag;
  bucket_t                                                    any_rsp_data;
  apl_ecc_e                                                   any_rsp_ecc;

  // Staged commit word and audit word
  logic                                                       target_stash;
  logic                                                       target_way;
  logic              [     IndexWidth-1:0]                    target_bucket;
  logic              [StashIndexWidth-1:0]                    target_entry;
  bucket_t                                                    stage_word;
  apl_ecc_e                                                   word_ecc;
  apl_ecc_e          [     MaintLanes-1:0]                    lane_ecc;
  apl_ecc_e                                                   lane_status;
  logic                                                       other_lane_lost;
  logic              [       LaneBits-1:0]                    bucket_lane;
  logic              [       LaneBits-1:0]                    stash_lane;
  bucket_t                                                    merged_word;
  bucket_t                                                    audit_word;
  logic                                                       stage_valid;
  logic                                                       stage_ready;
  logic                                                       target_staged;
  logic                                                       target_read;
  logic                                                       target_commit_done;
  apl_table_t                                                 target_table;
  apl_status_e                                                status;
  apl_ecc_e                                                   reply_ecc;
  logic              [       LaneBits-1:0]                    reply_data;

  // Name a bank by its table
  function automatic apl_table_t table_of(logic stash, logic way);
    return stash ? TABLE_STASH : (way ? TABLE_WAY1 : TABLE_WAY0);
  endfunction

  // Name the command
  assign command_stash = command.table_id == TABLE_STASH;
  assign command_way   = command.table_id == TABLE_WAY1;
  assign audit_stash   = held_command.table_id == TABLE_STASH;
  assign audit_way     = held_command.table_id == TABLE_WAY1;
  assign item_key      = {VrfFieldWidth'(held_command.vrf), held_command.addr[AddrWidth-1-:ADDR_W]};

  // Build the host entry from the command, or take the client's entry
  always_comb begin
    item = '0;
    if (HOLD) begin
      item = client_entry;
    end else begin
      item[ENTRY_W-1] = 1'b1;
      item[KEY_LSB+:KeyWidth] = item_key;
      item[KEY_LSB-1:0] = KEY_LSB'(held_command.route);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      held_command <= command;
      home <= item_home;
    end
    if (state == StateHold && action_valid) client_entry <= action_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client <= 1'b0;
    end else if (start) begin
      client <= HOLD && (command.op == RouteInsert || command.op == RouteReplace ||
          command.op == RouteDelete);
    end
  end

  // Hash the new key into both ways
  apl_host_hash #(
      .KEY_W  (ADDR_W),
      .BUCKETS(BUCKETS)
  ) u_item_home (
      .vrf  (VrfFieldWidth'(command.vrf)),
      .addr (command.addr[AddrWidth-1-:ADDR_W]),
      .home0(item_home[0]),
      .home1(item_home[1])
  );

  // Flatten the way ports
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    logic lookup_valid;
    logic plan_valid;
    logic move_valid;
    logic stage_here;

    assign lookup_valid = state == StateLookup && !way_sent[way];
    assign plan_valid   = state == StatePlan && plan_read_valid && plan_read_table == 1'(way);
    assign move_valid   = mover_valid && mover_way == 1'(way);
    assign stage_here   = stage_valid && !target_stash && target_way == 1'(way);

    always_comb begin
      way_maint[way].req_valid = 1'b0;
      way_maint[way].req_op = MaintRead;
      way_maint[way].req_addr = home[way];
      way_maint[way].req_data = stage_word;
      way_maint[way].req_tag = MaintTagWidth'(KindLookup);
      if (lookup_valid) begin
        way_maint[way].req_valid = 1'b1;
      end else if (plan_valid) begin
        way_maint[way].req_valid = 1'b1;
        way_maint[way].req_addr  = plan_read_bucket;
        way_maint[way].req_tag   = MaintTagWidth'(KindPlan);
      end else if (move_valid) begin
        way_maint[way].req_valid = 1'b1;
        way_maint[way].req_tag   = MaintTagWidth'(KindMove);
        way_maint[way].req_op    = mover_op;
        way_maint[way].req_addr  = mover_bucket;
        way_maint[way].req_data  = mover_data;
      end else if (stage_here) begin
        way_maint[way].req_valid = 1'b1;
        way_maint[way].req_op    = MaintStage;
        way_maint[way].req_addr  = target_bucket;
        way_maint[way].req_tag   = MaintTagWidth'(KindStage);
      end else if (state == StateAuditRead && !audit_stash && audit_way == 1'(way)) begin
        way_maint[way].req_valid = 1'b1;
        way_maint[way].req_addr  = IndexWidth'(held_command.index);
        way_maint[way].req_tag   = MaintTagWidth'(KindAudit);
      end
    end

    assign way_ready[way] = way_maint[way].req_ready;
    assign way_staged[way] = way_maint[way].staged;
    assign way_commit_done[way] = way_maint[way].commit_done;
    assign way_rsp_valid[way] = way_maint[way].rsp_valid;
    assign way_rsp_tag[way] = way_maint[way].rsp_tag;
    assign way_rsp_stage[way] = way_maint[way].rsp_valid && way_maint[way].rsp_op == MaintStage;
    assign way_rsp_data[way] = way_maint[way].rsp_data;
    assign way_rsp_ecc[way] = way_maint[way].rsp_ecc;
    assign way_rsp_lane_ecc[way] = way_maint[way].rsp_lane_ecc;
  end

  assign any_rsp_valid = |way_rsp_valid;
  assign any_rsp_tag   = way_rsp_valid[1] ? way_rsp_tag[1] : way_rsp_tag[0];
  assign any_rsp_data  = way_rsp_valid[1] ? way_rsp_data[1] : way_rsp_data[0];
  assign any_rsp_ecc   = way_rsp_valid[1] ? way_rsp_ecc[1] : way_rsp_ecc[0];

  // Drive the stash port
  always_comb begin
    stash_maint.req_valid = 1'b0;
    stash_maint.req_op = MaintRead;
    stash_maint.req_addr = StashIndexWidth'(stash_sent);
    stash_maint.req_data = stage_word[0];
    stash_maint.req_tag = {EntryTagWidth'(stash_sent), KindLookup};
    if (state == StateLookup && stash_sent != StashCountWidth'(StashEntries)) begin
      stash_maint.req_valid = 1'b1;
    end else if (stage_valid && target_stash) begin
      stash_maint.req_valid = 1'b1;
      stash_maint.req_op    = MaintStage;
      stash_maint.req_addr  = target_entry;
      stash_maint.req_tag   = MaintTagWidth'(KindStage);
    end else if (state == StateAuditRead && audit_stash) begin
      stash_maint.req_valid = 1'b1;
      stash_maint.req_addr  = StashIndexWidth'(held_command.index);
      stash_maint.req_tag   = MaintTagWidth'(KindAudit);
    end
  end

  // Read both homes and every stash entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_sent <= '0;
      way_answered <= '0;
      stash_sent <= '0;
      stash_answered <= '0;
    end else if (state != StateLookup) begin
      way_sent <= '0;
      way_answered <= '0;
      stash_sent <= '0;
      stash_answered <= '0;
    end else begin
      for (int way = 0; way < Ways; way++) begin
        if (way_ready[way]) way_sent[way] <= 1'b1;
        if (way_rsp_valid[way] && way_rsp_tag[way] == MaintTagWidth'(KindLookup))
          way_answered[way] <= 1'b1;
      end
      if (stash_maint.req_valid && stash_maint.req_ready) stash_sent <= stash_sent + 1'b1;
      if (stash_maint.rsp_valid && stash_rsp_kind == KindLookup) begin
        stash_answered <= stash_answered + 1'b1;
      end
    end
  end

  assign lookup_done = &way_answered && stash_answered == StashCountWidth'(StashEntries);

  // Note where the key already sits
  assign stash_entry = entry_t'(stash_maint.rsp_data);
  assign stash_rsp_valid = stash_entry[ENTRY_W-1];
  assign stash_rsp_key = stash_entry[KEY_LSB+:KeyWidth];
  assign stash_rsp_kind = tag_e'(stash_maint.rsp_tag[TagKindWidth-1:0]);
  assign stash_rsp_index = stash_maint.rsp_tag[MaintTagWidth-1:TagKindWidth];

  always_ff @(posedge clk) begin
    for (int way = 0; way < Ways; way++) begin
      if (way_rsp_valid[way] && way_rsp_tag[way] == MaintTagWidth'(KindLookup)) begin
        home_word[way] <= way_rsp_data[way];
        home_lost[way] <= way_rsp_ecc[way] == EccUncorrectable;
        for (int slot = 0; slot < Slots; slot++) begin
          home_match[way][slot] <= way_rsp_data[way][slot][ENTRY_W-1] &&
              way_rsp_data[way][slot][KEY_LSB+:KeyWidth] == item_key;
        end
      end
    end

    // Keep the committed word of a way, so that a second rewrite merges into it
    if (state == StateFinish && target_commit_done && !target_stash) begin
      home_word[target_way] <= stage_word;
    end

    if (stash_maint.rsp_valid && stash_rsp_kind == KindLookup) begin
      for (int entry = 0; entry < StashEntries; entry++) begin
        if (stash_rsp_index == EntryTagWidth'(entry)) begin
          stash_used[entry]  <= stash_rsp_valid;
          stash_match[entry] <= stash_rsp_valid && stash_rsp_key == item_key;
        end
      end
      if (stash_rsp_valid && stash_rsp_key == item_key) stash_found_entry <= stash_entry;
    end
  end

  // Take the lowest match, way 0 first, then way 1, then the stash
  always_comb begin
    found = 1'b0;
    found_stash = 1'b0;
    found_way = 1'b0;
    found_slot = '0;
    found_index = '0;
    for (int entry = StashEntries - 1; entry >= 0; entry--) begin
      if (stash_match[entry]) begin
        found = 1'b1;
        found_stash = 1'b1;
        found_index = StashIndexWidth'(entry);
      end
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      for (int slot = Slots - 1; slot >= 0; slot--) begin
        if (home_match[way][slot]) begin
          found = 1'b1;
          found_stash = 1'b0;
          found_way = 1'(way);
          found_slot = SlotWidth'(slot);
        end
      end
    end
  end

  assign found_entry = found_stash ? stash_found_entry : home_word[found_way][found_slot];

  // Find the lowest free stash entry
  always_comb begin
    stash_free = 1'b0;
    free_entry = '0;
    for (int entry = StashEntries - 1; entry >= 0; entry--) begin
      if (!stash_used[entry]) begin
        stash_free = 1'b1;
        free_entry = StashIndexWidth'(entry);
      end
    end
  end

  // Replace keeps the slot with the new route, delete clears it, and a client names the entry
  always_comb begin
    if (HOLD) new_entry = action_entry;
    else if (held_command.op == RouteDelete) new_entry = '0;
    else new_entry = item;
  end

  always_comb begin
    found_word = home_word[found_way];
    found_word[found_slot] = new_entry;
  end

  always_comb begin
    placed_word = home_word[plan_table[0]];
    placed_word[plan_slot[0]] = item;
  end

  // Search for a place with the shared planner
  assign plan_start = HOLD ? state == StateHold && action_valid && action == HostPlace :
      state == StateDecide && held_command.op == RouteInsert && !(|home_lost) && !found;
  assign plan_read_ready = way_ready[plan_read_table];

  apl_cuckoo_plan #(
      .BUCKET_W (IndexWidth),
      .SLOTS    (Slots),
      .MAX_MOVES(MaxMoves)
  ) u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (plan_start),
      // verilator lint_off PINCONNECTEMPTY
      // The planner is idle whenever a command reaches its decision.
      .start_ready   (),
      // verilator lint_on PINCONNECTEMPTY
      .start_chain   (1'b1),
      .start_home0   (home[0]),
      .start_home1   (home[1]),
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

  // Register each probed bucket, then hash its entries into the other way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= any_rsp_valid && any_rsp_tag == MaintTagWidth'(KindPlan);
    end
  end

  always_ff @(posedge clk) begin
    if (any_rsp_valid) begin
      probe_way  <= way_rsp_valid[1];
      probe_ecc  <= any_rsp_ecc;
      probe_word <= any_rsp_data;
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_probe
    apl_host_hash #(
        .KEY_W  (ADDR_W),
        .BUCKETS(BUCKETS)
    ) u_home (
        .vrf  (probe_word[slot][KEY_LSB+ADDR_W+:VrfFieldWidth]),
        .addr (probe_word[slot][KEY_LSB+:ADDR_W]),
        .home0(slot_home0[slot]),
        .home1(slot_home1[slot])
    );

    assign probe_used[slot] = probe_word[slot][ENTRY_W-1];
    assign probe_home[slot] = probe_way ? slot_home0[slot] : slot_home1[slot];
  end

  // Run the moves of a chain and stage the item
  assign mover_start = state == StatePlan && plan_done && plan_found && !plan_error &&
      plan_moves != '0;

  apl_mover #(
      .ENTRY_T  (entry_t),
      .SLOTS    (Slots),
      .BUCKET_W (IndexWidth),
      .MAX_MOVES(MaxMoves)
  ) u_mover (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (mover_start),
      .moves           (plan_moves),
      .plan_table      (plan_table),
      .plan_bucket     (plan_bucket),
      .plan_slot       (plan_slot),
      .item            (item),
      .busy            (mover_busy),
      .error           (mover_error),
      .relocations_done(1'b1),
      .relocation_error(1'b0),
      .req_valid       (mover_valid),
      .req_ready       (way_ready[mover_way]),
      .req_table       (mover_way),
      .req_op          (mover_op),
      .req_bucket      (mover_bucket),
      // verilator lint_off PINCONNECTEMPTY
      // The ways are written a whole bucket at a time.
      .req_slot        (),
      // verilator lint_on PINCONNECTEMPTY
      .req_data        (mover_data),
      .rsp_valid       (any_rsp_valid && any_rsp_tag == MaintTagWidth'(KindMove)),
      .rsp_data        (any_rsp_data),
      .rsp_ecc         (any_rsp_ecc),
      // verilator lint_off PINCONNECTEMPTY
      // The table keeps no location per entry, so moved entries need no second update.
      .moved_valid     (),
      .moved_entry     (),
      .moved_table     (),
      .moved_bucket    (),
      .moved_slot      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Pick the lane of an audit
  apl_acl_engine_lane #(
      .WIDTH(BucketWordWidth)
  ) u_lane (
      .word       (stage_word),
      .lane       (5'(held_command.lane)),
      .new_data   (held_command.data),
      .zero_others(held_command.zero_lanes),
      .lane_data  (bucket_lane),
      .merged     (merged_word)
  );

  // Clear every valid bit of a rewritten anchor word, whose entries hold pointers that only a
  // route command can rebuild.
  always_comb begin
    audit_word = merged_word;
    if (CLEAR_VALID) begin
      for (int slot = 0; slot < Slots; slot++) audit_word[slot][ENTRY_W-1] = 1'b0;
    end
  end

  assign stash_lane = held_command.lane[0] ?
      LaneBits'(stage_word[0][ENTRY_W-1:StashLaneWidth]) :
      LaneBits'(stage_word[0][StashLaneWidth-1:0]);

  always_comb begin
    lane_status = EccClean;
    other_lane_lost = 1'b0;
    for (int lane = 0; lane < MaintLanes; lane++) begin
      if (32'(held_command.lane) == lane) begin
        lane_status = lane_ecc[lane];
      end else if (lane_ecc[lane] == EccUncorrectable) begin
        other_lane_lost = 1'b1;
      end
    end
  end

  // Stage the commit word on its bank, whose one staging register must be empty
  assign stage_ready = target_stash ? stash_maint.req_ready : way_ready[target_way];
  assign stage_valid = state == StateStage &&
      !(target_stash ? stash_maint.staged : way_staged[target_way]);
  assign target_staged = target_stash ? stash_maint.rsp_valid && stash_maint.rsp_op == MaintStage :
      way_rsp_stage[target_way];
  assign target_read = target_stash ? stash_maint.rsp_valid && stash_rsp_kind == KindAudit :
      way_rsp_valid[target_way] && way_rsp_tag[target_way] == MaintTagWidth'(KindAudit);
  assign target_commit_done = target_stash ? stash_maint.commit_done : way_commit_done[target_way];

  // Sequence the command
  always_comb begin
    state_next = state;
    case (state)
      StateIdle: begin
        if (start) begin
          if (command.op == RouteAuditRead || command.op == RouteAuditWrite ||
              command.op == RouteAuditRepair) begin
            state_next = StateAuditRead;
          end else begin
            state_next = StateLookup;
          end
        end
      end

      StateLookup: if (lookup_done) state_next = StateDecide;

      StateDecide: begin
        if (client) state_next = StateHold;
        else if (|home_lost) state_next = StateReport;
        else if (held_command.op == RouteInsert) state_next = found ? StateReport : StatePlan;
        else state_next = found ? StateStage : StateReport;
      end

      StateHold: begin
        if (action_valid) begin
          case (action)
            HostPlace: state_next = StatePlan;
            HostRewrite: state_next = StateStage;
            default: state_next = StateIdle;
          endcase
        end
      end

      StatePlan: begin
        if (plan_done) begin
          if (plan_error) state_next = client ? StateHold : StateReport;
          else if (plan_found && plan_moves != '0) state_next = StateMove;
          else if (plan_found || stash_free) state_next = StateStage;
          else state_next = client ? StateHold : StateReport;
        end
      end

      StateMove: begin
        if (!mover_busy) begin
          if (mover_error) state_next = client ? StateHold : StateReport;
          else state_next = client ? StateFinish : StateCommit;
        end
      end

      StateStage:  if (stage_valid && stage_ready) state_next = StateSettle;
      StateSettle: if (target_staged) state_next = client ? StateFinish : StateCommit;
      StateCommit: if (finish_ready) state_next = StateFinish;
      StateFinish: if (target_commit_done) state_next = client ? StateHold : StateIdle;
      StateReport: if (finish_ready) state_next = StateIdle;

      StateAuditRead: begin
        if (audit_stash ? stash_maint.req_ready : way_ready[audit_way]) begin
          state_next = StateAuditWait;
        end
      end

      StateAuditWait: if (target_read) state_next = StateAuditDecide;

      StateAuditDecide: begin
        if (held_command.op == RouteAuditRead || audit_stash) state_next = StateReport;
        else if (held_command.op == RouteAuditRepair && word_ecc != EccUncorrectable)
          state_next = StateReport;
        else if (!held_command.zero_lanes && other_lane_lost) state_next = StateReport;
        else state_next = StateStage;
      end

      default: state_next = StateIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StateIdle;
    end else begin
      state <= state_next;
    end
  end

  // Choose the word to stage and its bank
  always_ff @(posedge clk) begin
    case (state)
      StateIdle: begin
        if (start) begin
          target_stash  <= command_stash;
          target_way    <= command_way;
          target_table  <= table_of(command_stash, command_way);
          target_bucket <= IndexWidth'(command.index);
          target_entry  <= StashIndexWidth'(command.index);
        end
      end

      StateDecide, StateHold: begin
        if (state == StateDecide || (action_valid && action == HostRewrite)) begin
          target_stash  <= found_stash;
          target_way    <= found_way;
          target_table  <= table_of(found_stash, found_way);
          target_bucket <= home[found_way];
          target_entry  <= found_index;
          if (found_stash) stage_word[0] <= new_entry;
          else stage_word <= found_word;
        end
      end

      StatePlan: begin
        if (plan_done) begin
          target_stash  <= !plan_found;
          target_way    <= plan_table[0];
          target_table  <= table_of(!plan_found, plan_table[0]);
          target_bucket <= plan_bucket[0];
          target_entry  <= free_entry;
          if (plan_found) stage_word <= placed_word;
          else stage_word[0] <= item;
        end
      end

      StateAuditWait: begin
        if (target_read) begin
          stage_word <= target_stash ? BucketWordWidth'(stash_maint.rsp_data) :
              way_rsp_data[target_way];
          word_ecc <= target_stash ? stash_maint.rsp_ecc : way_rsp_ecc[target_way];
          lane_ecc <= target_stash ? stash_maint.rsp_lane_ecc : way_rsp_lane_ecc[target_way];
        end
      end

      StateAuditDecide: stage_word <= audit_word;

      default: ;
    endcase
  end

  // Record the outcome of a command that commits nothing
  always_ff @(posedge clk) begin
    case (state)
      StateIdle: begin
        status     <= StatusOk;
        reply_ecc  <= EccClean;
        reply_data <= '0;
      end

      StateDecide: begin
        if (|home_lost) status <= StatusEccError;
        else if (client) status <= StatusOk;
        else if (held_command.op == RouteInsert) status <= StatusExists;
        else status <= StatusNotFound;
      end

      StateHold:   if (action_valid) status <= StatusOk;
      StatePlan:   status <= plan_error ? StatusEccError : StatusTableFull;
      StateMove:   status <= StatusEccError;
      StateFinish: status <= StatusOk;

      StateAuditDecide: begin
        if (held_command.op == RouteAuditRead) begin
          reply_ecc  <= audit_stash ? EccClean : lane_status;
          reply_data <= audit_stash ? stash_lane : bucket_lane;
        end else if (audit_stash) begin
          status <= StatusBadCommand;
        end else if (held_command.op == RouteAuditRepair && word_ecc != EccUncorrectable) begin
          status <= StatusNotRepaired;
        end else if (!held_command.zero_lanes && other_lane_lost) begin
          status <= StatusEccError;
        end
      end

      default: ;
    endcase

    // Report success for the whole commit request, over the error that a move step leaves
    if (state_next == StateCommit) status <= StatusOk;
  end

  // Hand the request and the client steps over from flops
  // Each flop is loaded from the next state, so it changes in the same cycle as the state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_valid <= 1'b0;
      finish_table <= TableNone;
      held <= 1'b0;
      staged_valid <= 1'b0;
    end else begin
      finish_valid <= state_next == StateCommit || state_next == StateReport;
      finish_table <= state_next == StateReport ? TableNone : target_table;
      held <= state_next == StateHold;
      staged_valid <= state_next == StateFinish && client;
    end
  end

  assign finish_status = status;
  assign finish_ecc = reply_ecc;
  assign finish_data = reply_data;
  assign held_status = status;
  assign staged_table = target_table;

  // Report the end of the command a cycle after the state returns to idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= (state == StateReport && finish_ready) ||
          (state == StateFinish && target_commit_done && !client);
    end
  end

endmodule
