// Route change planner

module apl_route_plan
  import apl_pkg::*;
  import apl_walk_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start,
    // verilator lint_off UNUSEDSIGNAL
    // The anchor key and the length are read by the anchor step.
    input apl_route_command_t command,
    // verilator lint_on UNUSEDSIGNAL

    // Path read from the root
    input logic            [  LevelWidth-1:0] depth,
    input apl_root_word_t                     root_word,
    input apl_short_word_t                    short_word,
    input apl_node_word_t                     node_word [1:TrieLevels],
    input logic            [NodePtrWidth-1:0] node_addr [1:TrieLevels],

    // Blocks granted for the command
    input logic [RouteAllocators-1:0][RouteAddrWidth-1:0] alloc_addr,

    output logic done,
    output logic exists,
    output logic not_found,
    output logic stage_only,

    output logic [RouteAllocators-1:0]                     alloc_need,
    output logic [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_class,

    output logic [RouteAllocators-1:0]                     unlink_need,
    output logic [RouteAllocators-1:0][RouteAddrWidth-1:0] unlink_addr,
    output logic [RouteAllocators-1:0][SizeClassWidth-1:0] unlink_class,

    output logic                      copy_need,
    output logic [   BankIdWidth-1:0] copy_bank,
    output logic [RouteAddrWidth-1:0] copy_base,
    output logic [CopyCountWidth-1:0] copy_count,
    output logic [CopyIndexWidth-1:0] copy_position,
    output logic                      copy_insert,
    output logic [RouteAddrWidth-1:0] copy_new_base,
    output logic [     WordWidth-1:0] copy_value,

    output logic [RouteAllocators-1:0]                single_need,
    output logic [RouteAllocators-1:0][WordWidth-1:0] single_data,

    output logic [   BankIdWidth-1:0] commit_bank,
    output logic [RouteAddrWidth-1:0] commit_addr,
    output logic [     WordWidth-1:0] commit_word,
    // An extension delete of its last prefix clears the anchor entry
    output logic                      commit_clear
);

  localparam int unsigned Result = ResultAllocator;

  // Step A: the target word
  logic                                    short_target;
  apl_node_word_t                          target_pick;
  logic                                    last_pick;
  logic           [      InternalBits-1:0] internal_below;
  logic           [      ExternalBits-1:0] external_below;
  logic           [      ExternalBits-1:0] internal_padded;
  logic                                    found_pick;
  logic                                    bit_pick;
  apl_node_word_t                          target_stage_word;
  logic           [      NodePtrWidth-1:0] target_stage_addr;
  apl_node_word_t                          level_stage_word;
  logic           [      NodePtrWidth-1:0] level_stage_addr;
  apl_node_word_t                          level_fresh;
  logic           [    RouteAddrWidth-1:0] level_alloc;
  logic           [InternalCountWidth-1:0] internal_total;
  logic           [InternalCountWidth-1:0] internal_offset;
  logic           [ExternalCountWidth-1:0] external_total;
  logic           [ExternalCountWidth-1:0] external_offset;
  logic                                    keep_pick         [1:TrieLevels];

  apl_node_word_t                          target;
  logic                                    target_exists;
  logic                                    present;
  logic           [    CopyCountWidth-1:0] result_count;
  logic           [    CopyIndexWidth-1:0] result_offset;
  logic                                    target_children;
  logic                                    keep_above        [1:TrieLevels];
  logic                                    step_a;

  // Step B: the commit level
  typedef enum logic [1:0] {
    ModeTarget,
    ModeChild,
    ModeStage,
    ModeNone
  } mode_e;

  logic                                     keep_target;
  logic            [        TrieLevels-1:0] keep_vector;
  logic                                     keep_found;
  logic            [$clog2(TrieLevels)-1:0] keep_index;
  mode_e                                    mode;
  logic            [        LevelWidth-1:0] level;
  logic                                     step_b;

  // Step C: counts at the commit level
  apl_node_word_t                           level_pick;
  logic            [            Stride-1:0] level_nibble;
  logic            [      ExternalBits-1:0] level_below;
  logic            [ExternalCountWidth-1:0] level_total;
  logic            [ExternalCountWidth-1:0] level_offset;
  logic            [    CopyCountWidth-1:0] children_pick;
  logic            [    CopyCountWidth-1:0] children_after;
  logic            [    CopyCountWidth-1:0] results_after;

  apl_node_word_t                           level_word;
  logic            [    CopyCountWidth-1:0] new_children;
  logic            [    CopyCountWidth-1:0] new_results;
  logic                                     insert;

  apl_node_word_t                           fresh          [1:TrieLevels];
  logic                                     ext;
  logic                                     child_array;
  logic            [   RouteAllocators-1:0] child_select;
  apl_node_word_t                           commit_node;
  apl_short_word_t                          commit_short;
  apl_root_word_t                           commit_root;

  // Select the path words of the target and commit levels
  always_comb begin
    target_stage_word = '0;
    target_stage_addr = '0;
    level_stage_word  = '0;
    level_stage_addr  = '0;
    level_fresh       = '0;
    for (int stage = 1; stage <= TrieLevels; stage++) begin
      if (command.stage == LevelWidth'(stage)) begin
        target_stage_word = node_word[stage];
        target_stage_addr = node_addr[stage];
      end
      if (level == LevelWidth'(stage)) begin
        level_stage_word = node_word[stage];
        level_stage_addr = node_addr[stage];
      end
      if (level == LevelWidth'(stage - 1)) level_fresh = fresh[stage];
    end
    level_alloc = '0;
    for (int index = 0; index < RouteAllocators; index++) begin
      if (child_select[index]) level_alloc = alloc_addr[index];
    end
  end

  // Name the allocator of the child array at the commit level
  // The first extension node sits in the anchor entry, which no allocator serves.
  assign ext = command.trie == TrieExt;
  assign child_array = !(ext && level == '0);

  always_comb begin
    child_select = '0;
    for (int stage = 1; stage <= Stages; stage++) begin
      child_select[stage-1] = !ext && level == LevelWidth'(stage - 1);
    end
    for (int stage = ExtFirstStage; stage <= ExtLevelLast; stage++) begin
      child_select[ExtAllocatorFirst+stage-ExtFirstStage] = ext && level == LevelWidth'(stage - 1);
    end
  end

  // Name the target word
  assign short_target = command.target != TargetTrie;
  assign last_pick = !short_target && command.trie == TrieWalk && int'(command.stage) == last_stage(
      command.family
  );

  always_comb begin
    if (short_target) begin
      target_pick = '{
          result_base: short_word.result_base,
          child_base: '0,
          external: '0,
          internal: short_word.internal
      };
    end else begin
      target_pick = target_stage_word;
    end
  end

  assign internal_padded = {1'b0, target_pick.internal};
  assign found_pick = short_target || depth == command.stage;
  assign bit_pick = command.full ? target_pick.external[command.value] :
      internal_padded[command.position];

  // Count results below the prefix
  always_comb begin
    for (int index = 0; index < InternalBits; index++) begin
      internal_below[index] = target_pick.internal[index] && index < int'(command.position);
    end
    for (int index = 0; index < ExternalBits; index++) begin
      external_below[index] = target_pick.external[index] && index < int'(command.value);
    end
  end

  apl_popcount #(
      .WIDTH(InternalBits)
  ) u_internal_total (
      .bits (target_pick.internal),
      .count(internal_total)
  );

  apl_popcount #(
      .WIDTH(InternalBits)
  ) u_internal_offset (
      .bits (internal_below),
      .count(internal_offset)
  );

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_external_total (
      .bits (target_pick.external),
      .count(external_total)
  );

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_external_offset (
      .bits (external_below),
      .count(external_offset)
  );

  // Mark the path nodes that stay after their child on the path is removed
  always_comb begin
    for (int stage = 1; stage <= TrieLevels; stage++) begin
      keep_pick[stage] = stage < int'(command.stage) && (node_word[stage].internal != '0 ||
          (node_word[stage].external & (node_word[stage].external - 1'b1)) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      target <= target_pick;
      target_exists <= found_pick;
      present <= found_pick && bit_pick;
      if (command.full) begin
        result_offset <= CopyIndexWidth'(internal_total) + external_offset;
      end else begin
        result_offset <= CopyIndexWidth'(internal_offset);
      end
      result_count <= CopyCountWidth'(internal_total) +
          (last_pick ? CopyCountWidth'(external_total) : '0);
      target_children <= !last_pick && target_pick.external != '0;
      keep_above <= keep_pick;
    end
  end

  // Choose the word to commit
  // A delete removes every path node left with no result and no child and commits at the
  // deepest node that stays, or at the root word.
  assign keep_target = result_count > CopyCountWidth'(1) || target_children;

  always_comb begin
    for (int stage = 1; stage <= TrieLevels; stage++) keep_vector[stage-1] = keep_above[stage];
  end

  apl_prio_enc #(
      .WIDTH       (TrieLevels),
      .LOWEST_FIRST(1'b0)
  ) u_keep (
      .request(keep_vector),
      .found  (keep_found),
      .index  (keep_index)
  );

  always_ff @(posedge clk) begin
    if (step_a) begin
      exists <= 1'b0;
      not_found <= 1'b0;
      mode <= ModeTarget;
      level <= command.stage;
      case (command.op)
        RouteInsert: begin
          if (present) begin
            exists <= 1'b1;
            mode   <= ModeNone;
          end else if (!target_exists) begin
            mode  <= ModeChild;
            level <= depth;
          end
        end
        RouteReplace: begin
          not_found <= !present;
          mode <= present ? ModeStage : ModeNone;
        end
        RouteAuditRead: mode <= ModeNone;
        RouteAuditWrite, RouteAuditRepair: mode <= ModeStage;
        default: begin
          not_found <= !present;
          if (!present) begin
            mode <= ModeNone;
          end else if (!short_target && !keep_target) begin
            mode  <= ModeChild;
            level <= keep_found ? keep_index + 1'b1 : '0;
          end
        end
      endcase
    end
  end

  // Count the children at the commit level
  // The root word acts as a node with at most one child, the stage-1 node.
  assign level_pick = (level == '0) ?
      '{result_base: '0, child_base: root_word.child, external: '0, internal: '0}
      : level_stage_word;
  assign level_nibble = route_nibble(command.key, level + 1'b1);

  always_comb begin
    for (int index = 0; index < ExternalBits; index++) begin
      level_below[index] = level_pick.external[index] && index < int'(level_nibble);
    end
  end

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_level_total (
      .bits (level_pick.external),
      .count(level_total)
  );

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_level_offset (
      .bits (level_below),
      .count(level_offset)
  );

  always_comb begin
    if (level == '0) begin
      children_pick = CopyCountWidth'(root_word.valid);
    end else begin
      children_pick = CopyCountWidth'(level_total);
    end
    if (command.op == RouteInsert) begin
      children_after = children_pick + 1'b1;
      results_after  = result_count + 1'b1;
    end else begin
      children_after = children_pick - 1'b1;
      results_after  = result_count - 1'b1;
    end
  end

  // Plan the allocations, copy and frees
  always_ff @(posedge clk) begin
    if (step_b) begin
      level_word <= level_pick;
      new_children <= children_after;
      new_results <= results_after;
      insert <= command.op == RouteInsert;
      stage_only <= mode == ModeStage;

      alloc_need <= '0;
      alloc_class <= '0;
      unlink_need <= '0;
      unlink_addr <= '0;
      unlink_class <= '0;
      single_need <= '0;
      copy_need <= 1'b0;
      copy_count <= '0;
      copy_position <= '0;
      copy_insert <= command.op == RouteInsert;

      case (mode)
        ModeTarget: begin
          alloc_need[Result] <= results_after != '0;
          alloc_class[Result] <= class_of(results_after);
          unlink_need[Result] <= result_count != '0;
          unlink_addr[Result] <= from_result(target.result_base);
          unlink_class[Result] <= class_of(result_count);
          copy_need <= results_after != '0;
          copy_bank <= BankIdWidth'(BankResult);
          copy_base <= from_result(target.result_base);
          copy_count <= result_count;
          copy_position <= result_offset;
        end
        ModeChild: begin
          for (int index = 0; index < RouteAllocators; index++) begin
            if (child_select[index] && child_array) begin
              alloc_need[index]   <= children_after != '0;
              alloc_class[index]  <= class_of(children_after);
              unlink_need[index]  <= children_pick != '0;
              unlink_addr[index]  <= from_node(level_pick.child_base);
              unlink_class[index] <= class_of(children_pick);
            end
          end
          copy_need <= child_array && children_after != '0;
          copy_bank <= node_bank(command.trie, level + 1'b1);
          copy_base <= from_node(level_pick.child_base);
          copy_count <= children_pick;
          copy_position <= level_offset;

          // An insert builds a chain of single nodes down to the target, a delete unlinks one
          for (int stage = 2; stage <= Stages; stage++) begin
            if (!ext && stage > int'(level) + 1 && stage <= int'(command.stage)) begin
              if (command.op == RouteInsert) begin
                alloc_need[stage-1]  <= 1'b1;
                single_need[stage-1] <= 1'b1;
              end else begin
                unlink_need[stage-1] <= 1'b1;
                unlink_addr[stage-1] <= from_node(node_addr[stage]);
              end
            end
          end
          for (int stage = ExtFirstStage; stage <= ExtLevelLast; stage++) begin
            if (ext && stage > int'(level) + 1 && stage <= int'(command.stage)) begin
              if (command.op == RouteInsert) begin
                alloc_need[ExtAllocatorFirst+stage-ExtFirstStage]  <= 1'b1;
                single_need[ExtAllocatorFirst+stage-ExtFirstStage] <= 1'b1;
              end else begin
                unlink_need[ExtAllocatorFirst+stage-ExtFirstStage] <= 1'b1;
                unlink_addr[ExtAllocatorFirst+stage-ExtFirstStage] <= from_node(node_addr[stage]);
              end
            end
          end
          if (command.op == RouteInsert) begin
            alloc_need[Result]  <= 1'b1;
            single_need[Result] <= 1'b1;
          end else begin
            unlink_need[Result] <= 1'b1;
            unlink_addr[Result] <= from_result(target.result_base);
          end
        end
        default: ;
      endcase

      case (mode)
        ModeStage: begin
          if (command.target == TargetWord) begin
            commit_bank <= command.audit_bank;
            commit_addr <= command.audit_addr;
          end else begin
            commit_bank <= BankIdWidth'(BankResult);
            commit_addr <= from_result(target.result_base + ResultPtrWidth'(result_offset));
          end
        end
        ModeChild: begin
          if (ext && level <= LevelWidth'(1)) begin
            commit_bank <= BankIdWidth'(BankAnchor);
            commit_addr <= '0;
          end else if (level == '0) begin
            commit_bank <= BankIdWidth'(BankRoot);
            commit_addr <= '0;
            commit_addr[RootAddrWidth-1:0] <= RootAddrWidth'({
              command.vrf,
              command.family,
              route_nibble(command.key, 0),
              route_nibble(command.key, 1)
            });
          end else begin
            commit_bank <= node_bank(command.trie, level);
            commit_addr <= from_node(level_stage_addr);
          end
        end
        default: begin
          case (command.target)
            TargetShortA: begin
              commit_bank <= BankIdWidth'(BankShortA);
              commit_addr <= '0;
              commit_addr[ShortAAddrWidth-1:0] <= ShortAAddrWidth'({command.vrf, command.family});
            end
            TargetShortB: begin
              commit_bank <= BankIdWidth'(BankShortB);
              commit_addr <= '0;
              commit_addr[ShortBAddrWidth-1:0] <= ShortBAddrWidth'({
                command.vrf, command.family, route_nibble(command.key, 0)
              });
            end
            default: begin
              if (ext && command.stage == LevelWidth'(1)) begin
                commit_bank <= BankIdWidth'(BankAnchor);
                commit_addr <= '0;
              end else begin
                commit_bank <= node_bank(command.trie, command.stage);
                commit_addr <= from_node(target_stage_addr);
              end
            end
          endcase
        end
      endcase
    end
  end

  // Sequence the three steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_a <= 1'b0;
      step_b <= 1'b0;
      done   <= 1'b0;
    end else begin
      step_a <= start;
      step_b <= step_a;
      done   <= step_b;
    end
  end

  // Build the new nodes from the granted blocks
  for (genvar stage = 1; stage <= TrieLevels; stage++) begin : gen_fresh
    logic [NodePtrWidth-1:0] walk_child;
    logic [NodePtrWidth-1:0] ext_child;

    if (stage < Stages) begin : gen_walk_child
      assign walk_child = alloc_addr[stage][NodePtrWidth-1:0];
    end else begin : gen_walk_last
      assign walk_child = '0;
    end

    if (stage < ExtLevelLast) begin : gen_ext_child
      assign ext_child = alloc_addr[ExtAllocatorFirst+stage+1-ExtFirstStage][NodePtrWidth-1:0];
    end else begin : gen_ext_last
      assign ext_child = '0;
    end

    always_comb begin
      fresh[stage] = '0;
      if (stage == int'(command.stage)) begin
        fresh[stage].result_base = alloc_addr[Result][ResultPtrWidth-1:0];
        if (command.full) begin
          fresh[stage].external[command.value] = 1'b1;
        end else begin
          fresh[stage].internal[command.position] = 1'b1;
        end
      end else begin
        fresh[stage].external[route_nibble(command.key, NibbleIndexWidth'(stage+1))] = 1'b1;
        fresh[stage].child_base = ext ? ext_child : walk_child;
      end
    end
  end

  always_comb begin
    single_data = '0;
    for (int stage = 1; stage <= Stages; stage++) begin
      single_data[stage-1] = WordWidth'(fresh[stage]);
    end
    for (int stage = ExtFirstStage; stage <= ExtLevelLast; stage++) begin
      single_data[ExtAllocatorFirst+stage-ExtFirstStage] = WordWidth'(fresh[stage]);
    end
    single_data[Result] = WordWidth'(command.route);
  end

  // Form the new array base, the inserted copy word and the commit word
  assign copy_new_base = (mode == ModeChild) ? level_alloc : alloc_addr[Result];
  assign copy_value = (mode == ModeChild) ? WordWidth'(level_fresh) : WordWidth'(command.route);

  always_comb begin
    commit_node = (mode == ModeChild) ? level_word : target;
    if (mode == ModeChild) begin
      commit_node.external[level_nibble] = insert;
      commit_node.child_base = (new_children != '0) ? level_alloc[NodePtrWidth-1:0] : '0;
    end else begin
      if (command.full) begin
        commit_node.external[command.value] = insert;
      end else begin
        commit_node.internal[command.position] = insert;
      end
      commit_node.result_base = (new_results != '0) ? alloc_addr[Result][ResultPtrWidth-1:0] : '0;
    end
    commit_short = '{result_base: commit_node.result_base, internal: commit_node.internal};
    commit_root  = '{valid: insert, child: insert ? alloc_addr[0][NodePtrWidth-1:0] : '0};

    commit_clear = ext && mode == ModeChild && level == '0;

    if (stage_only && command.target == TargetWord) begin
      commit_word = command.audit_data;
    end else if (stage_only) begin
      commit_word = WordWidth'(command.route);
    end else if (mode == ModeChild && level == '0) begin
      commit_word = WordWidth'(commit_root);
    end else if (mode != ModeChild && short_target) begin
      commit_word = WordWidth'(commit_short);
    end else begin
      commit_word = WordWidth'(commit_node);
    end
  end

endmodule
