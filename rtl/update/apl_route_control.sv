// Route command control

module apl_route_control
  import apl_pkg::*;
  import apl_walk_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    apl_command_if.engine command,
    apl_commit_if.engine  commit,

    output apl_route_command_t decoded,

    // Path reader
    output logic                     path_start,
    input  logic                     path_done,
    input  logic                     path_ecc,
    input  logic     [WordWidth-1:0] path_word,
    input  apl_ecc_e                 path_word_ecc,

    // Planner
    output logic                                           plan_start,
    input  logic                                           plan_done,
    input  logic                                           exists,
    input  logic                                           not_found,
    input  logic                                           stage_only,
    input  logic                                           copy_need,
    input  logic [RouteAllocators-1:0]                     single_need,
    input  logic [RouteAllocators-1:0]                     unlink_need,
    input  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] unlink_addr,
    input  logic [RouteAllocators-1:0][SizeClassWidth-1:0] unlink_class,

    // Reduction of an extension trie to its one remaining prefix
    output logic                                           collapse_start,
    input  logic                                           collapse_done,
    input  logic                                           collapse,
    input  logic                                           collapse_ecc,
    output logic                                           collapsing,
    input  logic [RouteAllocators-1:0]                     other_need,
    input  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] other_addr,
    input  logic [RouteAllocators-1:0][SizeClassWidth-1:0] other_class,
    input  logic [    BankIdWidth-1:0]                     commit_bank,
    input  logic [RouteAllocators-1:0]                     single_second,

    // Array copier
    output logic read_start,
    input  logic read_done,
    input  logic copy_ecc,
    output logic write_start,
    input  logic write_done,

    // Allocation
    output logic alloc_start,
    input  logic alloc_done,
    input  logic alloc_failed,

    // Reserve restore
    input  logic                       reserve_used,
    output logic                       restore,
    input  logic                       trimming,
    input  logic [RouteAllocators-1:0] frees_pending,

    // Single-word writes and the commit word
    output logic [RouteAllocators-1:0] single_valid,
    input  logic [RouteAllocators-1:0] single_taken,
    output logic [RouteAllocators-1:0] single_upper,
    output logic                       stage_valid,
    input  logic                       stage_taken,
    input  logic [     RouteBanks-1:0] staged,
    input  logic [     RouteBanks-1:0] commit_done,
    input  logic                       quiet,

    // Host table commands
    output logic                             host_start,
    output apl_host_command_t                host_command,
    input  logic                             host_done,
    input  logic                             host_finish_valid,
    output logic                             host_finish_ready,
    input  apl_table_t                       host_finish_table,
    input  apl_status_e                      host_finish_status,
    input  apl_ecc_e                         host_finish_ecc,
    input  logic              [LaneBits-1:0] host_finish_data,

    // Anchor table commands and steps
    output logic                             anchor_start,
    input  logic                             anchor_done,
    input  logic                             anchor_finish_valid,
    output logic                             anchor_finish_ready,
    input  apl_table_t                       anchor_finish_table,
    input  apl_status_e                      anchor_finish_status,
    input  apl_ecc_e                         anchor_finish_ecc,
    input  logic              [LaneBits-1:0] anchor_finish_data,
    input  logic                             anchor_held,
    input  apl_status_e                      anchor_status,
    output logic                             anchor_sample,
    input  apl_anchor_step_e                 anchor_step,
    input  apl_status_e                      anchor_step_status,
    input  apl_anchor_entry_t                anchor_step_entry,
    input  apl_anchor_entry_t                anchor_commit_entry,
    output logic                             anchor_action_valid,
    output apl_host_action_e                 anchor_action,
    output apl_anchor_entry_t                anchor_action_entry,
    input  logic                             anchor_staged,
    input  apl_table_t                       anchor_staged_table,
    input  logic                             anchor_committed,

    // Trie built from an inline anchor and the new prefix
    output logic pair_start,
    input  logic pair_done,
    output logic pairing
);

  localparam int unsigned Ipv4Length = 32;
  localparam int unsigned Ipv6TrieLength = 64;
  localparam int unsigned HostLength = 128;
  localparam int unsigned ExtBias = Ipv6TrieLength / Stride - 1;
  localparam int unsigned VrfFieldBits = 16;
  localparam int unsigned IndexFieldBits = 16;
  localparam int unsigned AddressFieldBits = 32;
  localparam int unsigned PayloadBits = 128;

  // Lookups ahead of a commit token reach their last read within this many cycles of the commit
  // write, because the pipeline never stalls. That is the release condition of the epoch the
  // token closed.
  localparam int unsigned DrainCycles = LastReadCycle;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef enum logic [4:0] {
    CtlIdle,
    CtlDecode,
    CtlTarget,
    CtlPath,
    CtlPlan,
    CtlRead,
    CtlAlloc,
    CtlWrite,
    CtlCommit,
    CtlFinish,
    CtlDrain,
    CtlRebuild,
    CtlReclaim,
    CtlReport,
    CtlHost,
    CtlAnchor,
    CtlChoose,
    CtlStep,
    CtlPair,
    CtlCollapse
  } control_state_e;

  control_state_e                               state;

  // Command fields
  logic           [                        7:0] opcode;
  logic                                         zero_lanes;
  logic           [               SeqWidth-1:0] seq;
  logic           [           VrfFieldBits-1:0] vrf_field;
  logic                                         family_field;
  logic           [            LengthWidth-1:0] length;
  logic           [       AddressFieldBits-1:0] address_field;
  logic                                         kind_field;
  logic           [            PayloadBits-1:0] payload;
  logic           [         IndexFieldBits-1:0] index_field;
  logic           [         Ipv6TrieLength-1:0] prefix_high;
  logic           [         Ipv6TrieLength-1:0] prefix_low64;
  logic           [             Ipv4Length-1:0] prefix_low;
  logic           [                        7:0] audit_table;
  logic           [                        7:0] audit_lane;

  logic                                         route_opcode;
  logic                                         audit;
  logic                                         host_table;
  logic                                         host;
  logic                                         anchor_table;
  logic                                         ext_bank_table;
  logic                                         anchor_side;
  logic                                         long_prefix;
  apl_route_op_e                                route_op;
  logic                                         index_bad;
  logic                                         bad_command;
  logic                                         unsupported;
  logic           [          RouteKeyWidth-1:0] key_mask;
  logic           [         Ipv6TrieLength-1:0] low_mask;
  logic           [          RouteKeyWidth-1:0] key;
  logic                                         full;
  logic           [             LevelWidth-1:0] last;
  logic           [       NibbleIndexWidth-1:0] target_nibble;
  logic           [                 Stride-1:0] value;
  logic           [                        1:0] relative;
  logic           [          PositionWidth-1:0] position;

  logic                                         path_ends;
  logic                                         anchor_step_active;
  logic                                         anchor_commit;
  logic                                         anchor_stage_fire;
  logic                                         commit_landed;
  logic           [        RouteAllocators-1:0] upper_pending;
  logic           [        RouteAllocators-1:0] other_pending;
  logic                                         other_found;
  logic           [$clog2(RouteAllocators)-1:0] other_index;
  logic                                         free_found;
  logic           [$clog2(RouteAllocators)-1:0] free_index;
  logic                                         ext_delete;
  logic                                         collapse_ready;
  logic                                         collapse_known;
  logic                                         collapse_taken;
  logic                                         collapse_active;
  logic                                         side_done;
  logic                                         side_finish_valid;
  apl_table_t                                   side_finish_table;
  apl_status_e                                  side_finish_status;
  apl_ecc_e                                     side_finish_ecc;
  logic           [               LaneBits-1:0] side_finish_data;
  logic                                         audit_read;
  apl_status_e                                  status;
  logic                                         copy_written;
  logic           [        RouteAllocators-1:0] single_pending;
  logic                                         stage_pending;
  logic           [        RouteAllocators-1:0] unlink_pending;
  logic                                         unlink_found;
  logic           [$clog2(RouteAllocators)-1:0] unlink_index;
  logic                                         free_load;
  logic           [         RouteAddrWidth-1:0] unlink_pick_addr;
  logic           [         SizeClassWidth-1:0] unlink_pick_class;
  logic           [             RouteBanks-1:0] commit_select;
  logic                                         free_valid;
  apl_free_t                                    free_word;
  logic                                         write_finished;
  logic                                         restoring;
  logic                                         rebuilt;
  logic           [             DrainWidth-1:0] drain;

  // Take a command only between commands, once the anchor table update is released
  assign command.ready = rst_n && state == CtlIdle && !anchor_held;

  always_ff @(posedge clk) begin
    if (command.valid && command.ready) begin
      opcode        <= command.fields.opcode;
      zero_lanes    <= command.fields.zero_lanes;
      seq           <= command.seq;
      vrf_field     <= command.fields.vrf;
      family_field  <= command.fields.family;
      length        <= command.fields.length;
      address_field <= command.fields.address;
      payload       <= command.fields.payload;
    end
  end

  // Name the fields of either command layout
  assign index_field  = address_field[IndexFieldBits-1:0];
  assign kind_field   = address_field[IndexFieldBits];
  assign prefix_high  = payload[PayloadBits-1-:Ipv6TrieLength];
  assign prefix_low64 = payload[Ipv6TrieLength-1:0];
  assign prefix_low   = payload[Ipv4Length-1:0];
  assign audit_table  = vrf_field[7:0];
  assign audit_lane   = vrf_field[15:8];

  // Check the fields
  // The dispatcher has already checked an audit's address and lane against the table.
  always_comb begin
    route_opcode = 1'b1;
    audit = 1'b0;
    route_op = RouteInsert;
    case (opcode)
      8'(OpRouteInsert): route_op = RouteInsert;
      8'(OpRouteReplace): route_op = RouteReplace;
      8'(OpRouteDelete): route_op = RouteDelete;
      8'(OpAuditRead): {audit, route_op} = {1'b1, RouteAuditRead};
      8'(OpAuditWrite): {audit, route_op} = {1'b1, RouteAuditWrite};
      8'(OpAuditRepair): {audit, route_op} = {1'b1, RouteAuditRepair};
      default: route_opcode = 1'b0;
    endcase

    if (kind_field) index_bad = 32'(index_field) >= EcmpGroups;
    else index_bad = 32'(index_field) >= NextHopDepth;

    host_table = audit_table == 8'(TableHostWay0) || audit_table == 8'(TableHostWay1) ||
        audit_table == 8'(TableHostStash);
    host = audit ? host_table : family_field && length == LengthWidth'(HostLength);
    anchor_table = ExtensionPresent && (audit_table == 8'(TableAnchorWay0) ||
        audit_table == 8'(TableAnchorWay1) || audit_table == 8'(TableAnchorStash));
    ext_bank_table = ExtensionPresent && audit_table >= 8'(TableExt2) && audit_table <= 8'(TableExt16);
    long_prefix = family_field && length > LengthWidth'(Ipv6TrieLength) &&
        length < LengthWidth'(HostLength);

    if (audit && host_table) begin
      bad_command = audit_table == 8'(TableHostStash) && route_op != RouteAuditRead;
    end else if (audit && anchor_table) begin
      bad_command = audit_table == 8'(TableAnchorStash) && route_op != RouteAuditRead;
    end else if (audit) begin
      bad_command = (audit_table > 8'(TableResult) && !ext_bank_table) || audit_lane != '0 ||
          address_field[AddressFieldBits-1:RouteAddrWidth] != '0;
    end else begin
      bad_command = !route_opcode || 32'(vrf_field) >= VrfCount ||
          (route_op != RouteDelete && index_bad);
      if (family_field) begin
        bad_command |= length > LengthWidth'(HostLength);
      end else begin
        bad_command |= length > LengthWidth'(Ipv4Length);
      end
    end
    unsupported = !audit && long_prefix && !ExtensionPresent;
  end

  // Place the prefix in the walk key, or below the /64 in the extension key
  assign key_mask = ~({RouteKeyWidth{1'b1}} >> length);
  assign low_mask = ~({Ipv6TrieLength{1'b1}} >> (length - LengthWidth'(Ipv6TrieLength)));

  always_comb begin
    if (long_prefix) begin
      key = RouteKeyWidth'(prefix_low64 & low_mask);
    end else if (family_field) begin
      key = key_mask & {prefix_high, {(RouteKeyWidth - Ipv6TrieLength) {1'b0}}};
    end else begin
      key = key_mask & {prefix_low, {(RouteKeyWidth - Ipv4Length) {1'b0}}};
    end
  end
  assign last = family_field ? LevelWidth'(Ipv6LastStage) : LevelWidth'(Ipv4LastStage);
  assign full = length == (family_field ? LengthWidth'(Ipv6TrieLength) : LengthWidth'(Ipv4Length));

  always_ff @(posedge clk) begin
    if (state == CtlDecode) begin
      decoded.op <= route_op;
      decoded.trie <= long_prefix ? TrieExt : TrieWalk;
      decoded.upper <= prefix_high;
      decoded.length <= length;
      decoded.vrf <= vrf_field[VrfWidth-1:0];
      decoded.family <= apl_family_e'(family_field);
      decoded.key <= key;
      decoded.full <= full;
      decoded.route <= '{kind: apl_route_kind_e'(kind_field), index: index_field};
      decoded.audit_bank <= table_bank(apl_table_t'(audit_table));
      decoded.audit_addr <= address_field[RouteAddrWidth-1:0];
      decoded.audit_data <= payload[WordWidth-1:0];
      if (audit) begin
        decoded.target <= TargetWord;
        decoded.stage  <= '0;
      end else if (length < LengthWidth'(Stride)) begin
        decoded.target <= TargetShortA;
        decoded.stage  <= '0;
      end else if (length < LengthWidth'(2 * Stride)) begin
        decoded.target <= TargetShortB;
        decoded.stage  <= '0;
      end else if (long_prefix) begin
        decoded.target <= TargetTrie;
        decoded.stage  <= LevelWidth'(length[LengthWidth-1:2] - LengthWidth'(ExtBias));
      end else begin
        decoded.target <= TargetTrie;
        decoded.stage  <= full ? last : LevelWidth'(length[LengthWidth-1:2]) - 1'b1;
      end
    end

    if (state == CtlDecode) begin
      host_command.op <= route_op;
      host_command.vrf <= vrf_field[VrfWidth-1:0];
      host_command.addr <= payload;
      host_command.route <= '{kind: apl_route_kind_e'(kind_field), index: index_field};
      host_command.table_id <= audit_table[TableIdWidth-1:0];
      host_command.lane <= audit_lane[LaneIndexWidth-1:0];
      host_command.index <= address_field[HostIndexWidth-1:0];
      host_command.data <= payload;
      host_command.zero_lanes <= zero_lanes;
    end

    if (state == CtlTarget) begin
      decoded.value <= value;
      decoded.position <= position;
    end
  end

  // Find the prefix bit within its nibble
  always_comb begin
    case (decoded.target)
      TargetShortA: target_nibble = '0;
      TargetShortB: target_nibble = NibbleIndexWidth'(1);
      default: target_nibble = decoded.stage + 1'b1;
    endcase
    value = route_nibble(decoded.key, target_nibble);
    relative = length[1:0];
    position = internal_position(relative, value);
  end

  // End after the path read for an audit read, a repair of a sound word or an ECC error
  // An audit reads its word whatever its state, and a repair commits only over an uncorrectable
  // word.
  always_comb begin
    case (decoded.op)
      RouteAuditRead: path_ends = 1'b1;
      RouteAuditWrite: path_ends = 1'b0;
      RouteAuditRepair: path_ends = path_word_ecc != EccUncorrectable;
      default: path_ends = path_ecc;
    endcase
  end

  // Return audit data only with an OK status
  assign audit_read = decoded.op == RouteAuditRead && status == StatusOk;

  // Run the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CtlIdle;
    end else begin
      case (state)
        CtlIdle: if (command.valid && command.ready) state <= CtlDecode;
        CtlDecode: begin
          if (bad_command || unsupported) state <= CtlReport;
          else if (host || (audit && anchor_table)) state <= CtlHost;
          else state <= CtlTarget;
        end
        CtlTarget: state <= (decoded.trie == TrieExt) ? CtlAnchor : CtlPath;
        CtlAnchor: if (anchor_held) state <= CtlChoose;
        CtlChoose: begin
          case (anchor_step)
            StepPlace, StepRewrite: state <= CtlStep;
            StepPair: state <= CtlPair;
            StepTrie: state <= CtlPath;
            default: state <= CtlReport;
          endcase
        end
        CtlStep: begin
          if (anchor_staged) state <= CtlCommit;
          else if (anchor_held) state <= CtlReport;
        end
        CtlPair: if (pair_done) state <= CtlAlloc;
        CtlPath: if (path_done) state <= path_ends ? CtlReport : CtlPlan;
        CtlPlan: begin
          if (plan_done) begin
            if (exists || not_found) state <= CtlReport;
            else if (ext_delete) state <= CtlCollapse;
            else if (stage_only) state <= CtlWrite;
            else state <= CtlRead;
          end
        end
        CtlCollapse: begin
          if (collapse_known) begin
            if (collapse_ecc) state <= CtlReport;
            else if (collapse) state <= CtlWrite;
            else state <= CtlRead;
          end
        end
        CtlRead: begin
          if (!copy_need || read_done) state <= (copy_need && copy_ecc) ? CtlReport : CtlAlloc;
        end
        CtlAlloc: begin
          if (alloc_failed) state <= CtlReport;
          else if (alloc_done) state <= CtlWrite;
        end
        CtlWrite: if (write_finished) state <= CtlCommit;
        CtlCommit: if (commit.req_ready) state <= CtlFinish;
        CtlFinish: begin
          if (commit_landed) begin
            if (!restoring) state <= CtlIdle;
            else state <= rebuilt ? CtlReclaim : CtlDrain;
          end
        end
        CtlDrain: if (drain == '0) state <= CtlRebuild;
        CtlRebuild: state <= CtlWrite;
        CtlReclaim: if (frees_pending == '0) state <= CtlIdle;
        CtlReport: if (commit.req_ready) state <= CtlIdle;
        CtlHost: if (side_done) state <= CtlIdle;
        default: state <= CtlIdle;
      endcase
    end
  end

  // Record the status of a command that commits nothing
  always_ff @(posedge clk) begin
    case (state)
      CtlDecode: status <= bad_command ? StatusBadCommand : StatusUnsupportedLength;
      CtlPath: begin
        if (decoded.op == RouteAuditRead) status <= StatusOk;
        else if (decoded.op == RouteAuditRepair) status <= StatusNotRepaired;
        else status <= StatusEccError;
      end
      CtlPlan: status <= exists ? StatusExists : StatusNotFound;
      CtlChoose: status <= anchor_step_status;
      CtlCollapse: status <= StatusEccError;
      CtlStep: status <= anchor_status;
      CtlRead: status <= StatusEccError;
      CtlAlloc: status <= StatusTableFull;
      default: ;
    endcase
  end

  // Hand a host or anchor command over once its fields are registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_start   <= 1'b0;
      anchor_start <= 1'b0;
      anchor_side  <= 1'b0;
    end else begin
      host_start <= state == CtlDecode && host && !bad_command && !unsupported;
      anchor_start <= (state == CtlDecode && audit && anchor_table && !bad_command) ||
          (state == CtlTarget && decoded.trie == TrieExt);
      if (state == CtlDecode) anchor_side <= audit && anchor_table;
    end
  end

  assign host_finish_ready = state == CtlHost && !anchor_side && commit.req_ready;
  assign anchor_finish_ready = state == CtlHost && anchor_side && commit.req_ready;

  assign side_done = anchor_side ? anchor_done : host_done;
  assign side_finish_valid = anchor_side ? anchor_finish_valid : host_finish_valid;
  assign side_finish_table = anchor_side ? anchor_finish_table : host_finish_table;
  assign side_finish_status = anchor_side ? anchor_finish_status : host_finish_status;
  assign side_finish_ecc = anchor_side ? anchor_finish_ecc : host_finish_ecc;
  assign side_finish_data = anchor_side ? anchor_finish_data : host_finish_data;

  // Step the anchor entry: place or rewrite it alone, stage the commit entry of a trie change,
  // and release the anchor table update between commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      anchor_step_active <= 1'b0;
    end else if (state == CtlDecode) begin
      anchor_step_active <= 1'b0;
    end else if (state == CtlChoose) begin
      anchor_step_active <= anchor_step == StepPlace || anchor_step == StepRewrite;
    end
  end

  assign anchor_commit = anchor_step_active || commit_bank == BankIdWidth'(BankAnchor);
  assign anchor_stage_fire = state == CtlWrite && stage_pending && anchor_commit && anchor_held;

  always_comb begin
    anchor_action_valid = 1'b0;
    anchor_action = HostRelease;
    anchor_action_entry = anchor_commit_entry;
    if (state == CtlChoose && (anchor_step == StepPlace || anchor_step == StepRewrite)) begin
      anchor_action_valid = 1'b1;
      anchor_action = (anchor_step == StepPlace) ? HostPlace : HostRewrite;
      anchor_action_entry = anchor_step_entry;
    end else if (anchor_stage_fire) begin
      anchor_action_valid = 1'b1;
      anchor_action = HostRewrite;
    end else if (state == CtlIdle && anchor_held) begin
      anchor_action_valid = 1'b1;
    end
  end

  // Let the anchor step choose from the lookup's registered outcome
  assign anchor_sample = state == CtlAnchor && anchor_held;

  assign pair_start = state == CtlChoose && anchor_step == StepPair;

  // Check an extension delete for a trie left with one prefix, once the plan has found it
  assign ext_delete = decoded.trie == TrieExt && decoded.op == RouteDelete;

  // Start it only for a prefix that is present, so that it never reads past its command
  assign collapse_start = state == CtlPlan && plan_done && !exists && !not_found && ext_delete;
  assign collapse_known = collapse_ready || collapse_done;

  // Select the reduction's plan from the cycle that loads its frees to the end of the command
  assign collapse_taken = state == CtlCollapse && collapse_known && !collapse_ecc && collapse;
  assign collapsing = collapse_active || collapse_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || state == CtlDecode) begin
      collapse_ready  <= 1'b0;
      collapse_active <= 1'b0;
    end else begin
      if (collapse_done) collapse_ready <= 1'b1;
      if (collapse_taken) collapse_active <= 1'b1;
    end
  end

  // Keep the pair build's plan selected to the end of the command, because the anchor step
  // reads the trie form once the first commit lands.
  always_ff @(posedge clk) begin
    if (!rst_n || state == CtlDecode) pairing <= 1'b0;
    else if (pair_start) pairing <= 1'b1;
  end

  assign path_start = (state == CtlTarget && decoded.trie == TrieWalk) ||
      (state == CtlChoose && anchor_step == StepTrie);
  assign plan_start = state == CtlPath && path_done && !path_ends;
  assign read_start = copy_need && ((state == CtlPlan && plan_done && !exists && !not_found &&
      !stage_only && !ext_delete) || (state == CtlCollapse && collapse_known && !collapse_ecc &&
      !collapse));
  assign alloc_start = (state == CtlRead && (!copy_need || (read_done && !copy_ecc))) ||
      (state == CtlPair && pair_done);
  assign write_start = copy_need &&
      ((state == CtlAlloc && alloc_done && !alloc_failed) || state == CtlRebuild);

  // Restore the reserve a delete has taken
  // The first commit keeps the old blocks. Once no lookup can read them, the same arrays are
  // written again at the start of the old blocks and committed a second time, and the new blocks
  // go to deferred free with that commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restoring <= 1'b0;
      rebuilt   <= 1'b0;
    end else if (state == CtlAlloc && alloc_done && !alloc_failed) begin
      restoring <= reserve_used && decoded.op == RouteDelete;
      rebuilt   <= 1'b0;
    end else if (state == CtlDecode) begin
      restoring <= 1'b0;
      rebuilt   <= 1'b0;
    end else if (state == CtlRebuild) begin
      rebuilt <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CtlFinish) begin
      drain <= DrainWidth'(DrainCycles);
    end else if (state == CtlDrain && drain != '0) begin
      drain <= drain - 1'b1;
    end
  end

  assign restore = state == CtlDrain && drain == '0;

  // Name the bank of the commit word
  assign commit_select = RouteBanks'(1) << commit_bank;
  assign commit_landed = anchor_commit ? anchor_committed : |(commit_done & commit_select);

  // Issue the writes, the commit word and the frees together
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_written   <= 1'b0;
      single_pending <= '0;
      upper_pending  <= '0;
      stage_pending  <= 1'b0;
      unlink_pending <= '0;
      other_pending  <= '0;
    end else begin
      if (state == CtlAlloc && alloc_done && !alloc_failed) begin
        copy_written   <= !copy_need;
        single_pending <= single_need;
        upper_pending  <= single_second;
        stage_pending  <= 1'b1;
        unlink_pending <= (reserve_used && decoded.op == RouteDelete) ? '0 : unlink_need;
      end else if (state == CtlRebuild) begin
        copy_written   <= !copy_need;
        single_pending <= '0;
        upper_pending  <= '0;
        stage_pending  <= 1'b1;
        unlink_pending <= unlink_need;
      end else if (state == CtlPlan && plan_done && stage_only) begin
        copy_written   <= 1'b1;
        single_pending <= '0;
        upper_pending  <= '0;
        stage_pending  <= 1'b1;
        unlink_pending <= '0;
      end else if (state == CtlCollapse && collapse_known && !collapse_ecc && collapse) begin
        copy_written   <= 1'b1;
        single_pending <= '0;
        upper_pending  <= '0;
        stage_pending  <= 1'b1;
        unlink_pending <= unlink_need;
        other_pending  <= other_need;
      end else begin
        if (write_done) copy_written <= 1'b1;
        single_pending <= single_pending & ~single_taken;
        upper_pending  <= upper_pending & ~(single_taken & ~single_pending);
        if (stage_taken || anchor_stage_fire) stage_pending <= 1'b0;
        if (free_load && unlink_found) unlink_pending[unlink_index] <= 1'b0;
        if (free_load && !unlink_found && other_found) other_pending[other_index] <= 1'b0;
      end
    end
  end

  assign single_valid = (state == CtlWrite) ? single_pending | upper_pending : '0;
  assign single_upper = ~single_pending;
  // Wait until the bank's last staged word has been written, because it holds only one.
  assign stage_valid  = state == CtlWrite && stage_pending && !anchor_commit &&
      !(|(staged & commit_select));

  // File the unlinked blocks ahead of the request
  apl_prio_enc #(
      .WIDTH       (RouteAllocators),
      .LOWEST_FIRST(1'b1)
  ) u_unlink (
      .request(unlink_pending),
      .found  (unlink_found),
      .index  (unlink_index)
  );

  // File the other side's arrays of a reduced trie after the path's
  apl_prio_enc #(
      .WIDTH       (RouteAllocators),
      .LOWEST_FIRST(1'b1)
  ) u_other (
      .request(other_pending),
      .found  (other_found),
      .index  (other_index)
  );

  assign free_found = unlink_found || other_found;
  assign free_index = unlink_found ? unlink_index : other_index;

  always_comb begin
    unlink_pick_addr  = '0;
    unlink_pick_class = '0;
    for (int index = 0; index < RouteAllocators; index++) begin
      if (free_index == $clog2(RouteAllocators)'(index)) begin
        unlink_pick_addr  = unlink_found ? unlink_addr[index] : other_addr[index];
        unlink_pick_class = unlink_found ? unlink_class[index] : other_class[index];
      end
    end
  end

  assign free_load = state == CtlWrite && (!free_valid || commit.free_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else if (free_load) begin
      free_valid <= free_found;
    end
  end

  always_ff @(posedge clk) begin
    if (free_load && free_found) begin
      free_word <= '{
          allocator: allocator_id(int'(free_index)),
          addr: BlockAddrWidth'(unlink_pick_addr),
          size_class: unlink_pick_class
      };
    end
  end

  assign commit.free_valid = free_valid;
  assign commit.free = free_word;

  // Request the commit once every write is acknowledged
  assign write_finished = copy_written && single_pending == '0 && upper_pending == '0 &&
      !stage_pending && unlink_pending == '0 && other_pending == '0 && !free_valid && quiet &&
      !trimming &&
      (!anchor_commit || anchor_staged);

  assign commit.req_valid = state == CtlCommit || state == CtlReport ||
      (state == CtlHost && side_finish_valid);

  always_comb begin
    case (state)
      CtlCommit: commit.req_table = anchor_commit ? anchor_staged_table : bank_table(commit_bank);
      CtlHost:   commit.req_table = side_finish_table;
      default:   commit.req_table = TableNone;
    endcase
  end

  assign commit.req_unlinks = state == CtlCommit && !anchor_step_active && unlink_need != '0;

  // A restore ends with its second commit, and its first commit advances the epoch with no frees
  assign commit.req_last = !restoring || rebuilt;
  always_comb begin
    commit.req_completion = '{
        data: audit_read ? PayloadBits'(path_word) : '0,
        reserved: '0,
        ecc: audit_read ? path_word_ecc : EccClean,
        status: (state == CtlCommit) ? StatusOk : status,
        opcode: apl_opcode_e'(opcode),
        seq: seq
    };
    if (state == CtlHost) begin
      commit.req_completion.data = side_finish_data;
      commit.req_completion.ecc = side_finish_ecc;
      commit.req_completion.status = side_finish_status;
    end
  end

endmodule
