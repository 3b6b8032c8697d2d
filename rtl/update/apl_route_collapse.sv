// Extension trie reduced to one prefix

module apl_route_collapse
  import apl_pkg::*;
  import apl_walk_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Path of the deleted prefix, read from the anchor's first node
    input logic               start,
    // verilator lint_off UNUSEDSIGNAL
    // The delete needs only the extension fields of the command.
    input apl_route_command_t command,
    // verilator lint_on UNUSEDSIGNAL
    input apl_node_word_t     node_word[1:TrieLevels],

    // Reads of the other prefix's chain and of its result, one at a time
    output logic                      read_valid,
    input  logic                      read_taken,
    output logic [   BankIdWidth-1:0] read_bank,
    output logic [RouteAddrWidth-1:0] read_addr,

    input logic                         response_valid,
    input logic     [MaintTagWidth-1:0] response_tag,
    // verilator lint_off UNUSEDSIGNAL
    // A result entry fills only the low bits of the word.
    input logic     [    WordWidth-1:0] response_data,
    // verilator lint_on UNUSEDSIGNAL
    input apl_ecc_e                     response_ecc,

    output logic done,
    output logic collapse,
    output logic ecc_error,

    // The remaining prefix in inline form
    output apl_anchor_inline_t remaining,

    // Every array of the trie, by allocator: the deleted prefix's path, then the other side
    output logic [RouteAllocators-1:0]                     path_need,
    output logic [RouteAllocators-1:0][RouteAddrWidth-1:0] path_addr,
    output logic [RouteAllocators-1:0][SizeClassWidth-1:0] path_class,
    output logic [RouteAllocators-1:0]                     other_need,
    output logic [RouteAllocators-1:0][RouteAddrWidth-1:0] other_addr,
    output logic [RouteAllocators-1:0][SizeClassWidth-1:0] other_class
);

  localparam int unsigned Result = ResultAllocator;
  localparam int unsigned NodeBits = InternalBits + ExternalBits;
  localparam int unsigned NodeBitWidth = $clog2(NodeBits);
  localparam int unsigned LevelIndexWidth = $clog2(TrieLevels);
  localparam int unsigned ExtBias = AnchorKeyWidth / Stride - 1;

  typedef logic [LevelWidth-1:0] level_t;

  typedef enum logic [3:0] {
    CollapseIdle,
    CollapseCount,
    CollapseLevel,
    CollapseFind,
    CollapseNode,
    CollapseNodeWait,
    CollapseStep,
    CollapseResult,
    CollapseResultWait
  } collapse_state_e;

  collapse_state_e                                            state;

  // Bits of each path level other than the deleted prefix and its path
  logic            [        TrieLevels-1:0][InternalBits-1:0] kept_internal;
  logic            [        TrieLevels-1:0][ExternalBits-1:0] kept_external;
  logic            [        TrieLevels-1:0][    NodeBits-1:0] others;
  logic            [        TrieLevels-1:0]                   level_used;
  logic            [        TrieLevels-1:0]                   level_single;
  logic            [        TrieLevels-1:0]                   single_level;
  logic                                                       several;
  logic                                                       level_found;
  logic            [   LevelIndexWidth-1:0]                   level_index;
  apl_node_word_t                                             level_node;
  logic            [          NodeBits-1:0]                   level_bits;

  // The other prefix, followed down its chain
  level_t                                                     level;
  apl_node_word_t                                             word;
  logic            [          NodeBits-1:0]                   path_bits;
  logic            [          NodeBits-1:0]                   word_bits;
  logic                                                       word_single;
  logic                                                       bit_found;
  logic            [      NodeBitWidth-1:0]                   bit_index;
  logic            [            Stride-1:0]                   nibble;
  logic            [      ExternalBits-1:0]                   external_below;
  logic            [ExternalCountWidth-1:0]                   child_offset;
  logic            [      InternalBits-1:0]                   internal_below;
  logic            [InternalCountWidth-1:0]                   result_offset;
  logic            [     RouteKeyWidth-1:0]                   key;
  logic            [     PositionWidth-1:0]                   position;
  logic            [                   1:0]                   relative;
  logic            [            Stride-1:0]                   partial;
  logic                                                       response;
  logic                                                       bad;
  // verilator lint_off UNUSEDSIGNAL
  // The inline entry leaves out the zero nibbles above the key and the last address bit.
  logic            [     RouteKeyWidth-1:0]                   full_key;
  // verilator lint_on UNUSEDSIGNAL

  // Mark the bits at each level that belong to neither the prefix nor its path
  always_comb begin
    for (int index = 0; index < TrieLevels; index++) begin
      kept_internal[index] = node_word[index+1].internal;
      kept_external[index] = node_word[index+1].external;
      if (level_t'(index + 1) == command.stage) begin
        kept_internal[index][command.position] = 1'b0;
      end else begin
        kept_external[index][route_nibble(command.key, NibbleIndexWidth'(index+2))] = 1'b0;
      end
      others[index] = (level_t'(index + 1) <= command.stage) ?
          {kept_external[index], kept_internal[index]} : '0;
      level_used[index] = others[index] != '0;
      level_single[index] = (others[index] & (others[index] - 1'b1)) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CollapseIdle && start) begin
      single_level <= level_used & level_single;
      several <= (level_used & ~level_single) != '0;
    end
  end

  // Find the one level left with a bit, and the bit
  apl_prio_enc #(
      .WIDTH       (TrieLevels),
      .LOWEST_FIRST(1'b1)
  ) u_level (
      .request(single_level),
      .found  (level_found),
      .index  (level_index)
  );

  always_comb begin
    level_node = '0;
    level_bits = '0;
    for (int index = 0; index < TrieLevels; index++) begin
      if (level_index == LevelIndexWidth'(index)) begin
        level_node = node_word[index+1];
        level_bits = others[index];
      end
    end
  end

  // Take the bit from the path level first, registered, then from each node of the chain
  always_ff @(posedge clk) begin
    if (state == CollapseLevel) path_bits <= level_bits;
  end
  assign word_bits   = {word.external, word.internal};
  assign word_single = word_bits != '0 && (word_bits & (word_bits - 1'b1)) == '0;

  apl_prio_enc #(
      .WIDTH       (NodeBits),
      .LOWEST_FIRST(1'b1)
  ) u_bit (
      .request(state == CollapseFind ? path_bits : word_bits),
      .found  (bit_found),
      .index  (bit_index)
  );

  // Locate the child or result entry of the bit found
  // On the path the node also holds the deleted prefix or its path, so its bits below count.
  assign nibble = Stride'(bit_index - NodeBitWidth'(InternalBits));

  always_comb begin
    for (int index = 0; index < ExternalBits; index++) begin
      external_below[index] = word.external[index] && index < int'(nibble);
    end
    for (int index = 0; index < InternalBits; index++) begin
      internal_below[index] = word.internal[index] && index < int'(bit_index);
    end
  end

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_child_offset (
      .bits (external_below),
      .count(child_offset)
  );

  apl_popcount #(
      .WIDTH(InternalBits)
  ) u_result_offset (
      .bits (internal_below),
      .count(result_offset)
  );

  assign response = response_valid && response_tag == route_tag(TagPath, '0);
  assign bad = response_ecc == EccUncorrectable;

  // Follow the other prefix
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CollapseIdle;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        CollapseIdle:   if (start) state <= CollapseCount;
        CollapseCount: begin
          if (several || !level_found || $countones(single_level) != 1) begin
            state <= CollapseIdle;
            done  <= 1'b1;
          end else begin
            state <= CollapseLevel;
          end
        end
        CollapseLevel:  state <= CollapseFind;
        CollapseFind: begin
          state <= (bit_index < NodeBitWidth'(InternalBits)) ? CollapseResult : CollapseNode;
        end
        CollapseNode:   if (read_taken) state <= CollapseNodeWait;
        CollapseNodeWait: begin
          if (response) begin
            state <= bad ? CollapseIdle : CollapseStep;
            done  <= bad;
          end
        end
        CollapseStep: begin
          if (!word_single || !bit_found || (bit_index >= NodeBitWidth'(InternalBits) &&
                               level == level_t'(TrieLevels))) begin
            state <= CollapseIdle;
            done  <= 1'b1;
          end else begin
            state <= (bit_index < NodeBitWidth'(InternalBits)) ? CollapseResult : CollapseNode;
          end
        end
        CollapseResult: if (read_taken) state <= CollapseResultWait;
        CollapseResultWait: begin
          if (response) begin
            state <= CollapseIdle;
            done  <= 1'b1;
          end
        end
        default:        state <= CollapseIdle;
      endcase
    end
  end

  // Keep the outcome, the key and the arrays found
  always_ff @(posedge clk) begin
    case (state)
      CollapseIdle: begin
        if (start) begin
          collapse <= 1'b0;
          ecc_error <= 1'b0;
          other_need <= '0;
          other_addr <= '0;
          other_class <= '0;
          key <= command.key;
        end
      end

      CollapseLevel: begin
        level <= level_t'(level_index) + 1'b1;
        word  <= level_node;
      end

      CollapseNodeWait: begin
        if (response) begin
          word <= apl_node_word_t'(response_data);
          ecc_error <= bad;
        end
      end

      CollapseResultWait: begin
        if (response) begin
          ecc_error <= bad;
          collapse <= !bad;
          remaining.route <= apl_route_word_t'(response_data[$bits(apl_route_word_t)-1:0]);
        end
      end

      default: ;
    endcase

    // Step down from the bit found, or stop at the other prefix
    if (state == CollapseFind || (state == CollapseStep && word_single)) begin
      if (bit_index < NodeBitWidth'(InternalBits)) begin
        position  <= PositionWidth'(bit_index);
        read_bank <= BankIdWidth'(BankResult);
        read_addr <= from_result(word.result_base + ResultPtrWidth'(result_offset));
        // A result array on the deleted prefix's own node is already on its path
        if (level != command.stage || state == CollapseStep) begin
          other_need[Result]  <= 1'b1;
          other_addr[Result]  <= from_result(word.result_base);
          other_class[Result] <= '0;
        end
      end else begin
        read_addr <= from_node(word.child_base + NodePtrWidth'(child_offset));
        read_bank <= node_bank(TrieExt, level + 1'b1);
        key[RouteKeyWidth-1-Stride*(int'(level)+1)-:Stride] <= nibble;
        level <= level + 1'b1;
        // The child array holds only this node unless the deleted prefix's path passes it too
        for (int stage = ExtFirstStage; stage <= ExtLevelLast; stage++) begin
          if (level_t'(stage) == level + 1'b1 && (state == CollapseStep || level >= command.stage))
          begin
            other_need[ExtAllocatorFirst+stage-ExtFirstStage]  <= 1'b1;
            other_addr[ExtAllocatorFirst+stage-ExtFirstStage]  <= from_node(word.child_base);
            other_class[ExtAllocatorFirst+stage-ExtFirstStage] <= '0;
          end
        end
      end
    end
  end

  // Name the bits of the remaining prefix
  always_comb begin
    relative = '0;
    if (position >= PositionWidth'(7)) relative = 2'd3;
    else if (position >= PositionWidth'(3)) relative = 2'd2;
    else if (position >= PositionWidth'(1)) relative = 2'd1;
  end

  always_comb begin
    case (relative)
      2'd0: partial = '0;
      2'd1: partial = Stride'(position - PositionWidth'(1)) << 3;
      2'd2: partial = Stride'(position - PositionWidth'(3)) << 2;
      default: partial = Stride'(position - PositionWidth'(7)) << 1;
    endcase
  end

  // Keep the whole nibbles above the prefix's level, then its partial nibble
  always_comb begin
    full_key = key & ~({RouteKeyWidth{1'b1}} >> ((int'(level) + 1) * Stride));
    full_key[RouteKeyWidth-1-Stride*(int'(level)+1)-:Stride] = partial;
    remaining.length = LongLengthWidth'(LengthWidth'(level + level_t'(ExtBias)) << 2) +
        LongLengthWidth'(relative);
    remaining.low = full_key[LongLowWidth:1];
  end

  // Read the chain node, then the result entry
  assign read_valid = state == CollapseNode || state == CollapseResult;

  // List the deleted prefix's path arrays and its result array
  always_comb begin
    path_need  = '0;
    path_addr  = '0;
    path_class = '0;
    for (int stage = ExtFirstStage; stage <= ExtLevelLast; stage++) begin
      if (level_t'(stage) <= command.stage) begin
        path_need[ExtAllocatorFirst+stage-ExtFirstStage] = 1'b1;
        path_addr[ExtAllocatorFirst+stage-ExtFirstStage] = from_node(node_word[stage-1].child_base);
        path_class[ExtAllocatorFirst+stage-ExtFirstStage] =
            class_of(CopyCountWidth'($countones(node_word[stage-1].external)));
      end
    end
    for (int stage = 1; stage <= TrieLevels; stage++) begin
      if (level_t'(stage) == command.stage) begin
        path_need[Result]  = 1'b1;
        path_addr[Result]  = from_result(node_word[stage].result_base);
        path_class[Result] = class_of(CopyCountWidth'($countones(node_word[stage].internal)));
      end
    end
  end

endmodule
