// Extension trie of two prefixes

module apl_route_pair
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               start,
    // verilator lint_off UNUSEDSIGNAL
    // The new prefix needs only its extension fields, and the inline anchor its payload.
    input  apl_route_command_t command,
    input  apl_anchor_entry_t  inline_entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic               done,

    // Blocks granted for the command
    input logic [RouteAllocators-1:0][RouteAddrWidth-1:0] alloc_addr,

    output logic [RouteAllocators-1:0]                     alloc_need,
    output logic [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_class,
    output logic [RouteAllocators-1:0]                     single_need,
    output logic [RouteAllocators-1:0]                     single_second,
    output logic [RouteAllocators-1:0][     WordWidth-1:0] single_data,
    output logic [RouteAllocators-1:0][     WordWidth-1:0] single_upper_data,
    output logic [      WordWidth-1:0]                     commit_word
);

  localparam int unsigned Result = ResultAllocator;
  localparam int unsigned ExtBias = AnchorKeyWidth / Stride - 1;

  typedef logic [LevelWidth-1:0] level_t;

  apl_anchor_inline_t                                            held;
  logic               [     RouteKeyWidth-1:0]                   key_pick     [2];
  level_t                                                        stage_pick   [2];
  logic               [     PositionWidth-1:0]                   position_pick[2];
  logic               [        TrieLevels-1:0]                   stop;
  logic                                                          shared_found;
  logic               [$clog2(TrieLevels)-1:0]                   shared_index;

  // Prefix 0 is the one the anchor holds, prefix 1 the new one
  logic               [     RouteKeyWidth-1:0]                   key          [2];
  level_t                                                        stage        [2];
  logic               [     PositionWidth-1:0]                   position     [2];
  apl_route_word_t                                               route        [2];
  level_t                                                        shared;
  logic                                                          one_node;
  logic                                                          second_upper;
  logic                                                          result_upper [2];

  logic               [        TrieLevels+1:1][      Stride-1:0] nibble       [2];
  logic               [        TrieLevels+1:1]                   here         [2];
  logic               [        TrieLevels+1:1]                   both;
  logic               [        TrieLevels+1:1][NodePtrWidth-1:0] base;
  logic               [    ResultPtrWidth-1:0]                   result_base;
  apl_node_word_t     [          TrieLevels:1]                   shared_node;
  apl_node_word_t     [          TrieLevels:1]                   chain_node   [2];

  // Name both prefixes by key, level and internal position
  assign held = anchor_inline(inline_entry.payload);

  always_comb begin
    key_pick[0] = RouteKeyWidth'({held.low, 1'b0});
    stage_pick[0] = level_t'(LengthWidth'(held.length) >> 2) - level_t'(ExtBias);
    position_pick[0] = internal_position(
        held.length[1:0], route_nibble(key_pick[0], NibbleIndexWidth'(stage_pick[0]) + 1'b1));
    key_pick[1] = command.key;
    stage_pick[1] = command.stage;
    position_pick[1] = command.position;
  end

  // Find the deepest node the two share, where their paths part or the shorter one ends
  always_comb begin
    for (int level = 1; level <= TrieLevels; level++) begin
      stop[level-1] = level_t'(level) == stage_pick[0] || level_t'(level) == stage_pick[1] ||
          route_nibble(key_pick[0], NibbleIndexWidth'(level + 1)) !=
          route_nibble(key_pick[1], NibbleIndexWidth'(level + 1));
    end
  end

  apl_prio_enc #(
      .WIDTH       (TrieLevels),
      .LOWEST_FIRST(1'b1)
  ) u_shared (
      .request(stop),
      .found  (shared_found),
      .index  (shared_index)
  );

  always_ff @(posedge clk) begin
    if (start) begin
      key <= key_pick;
      stage <= stage_pick;
      position <= position_pick;
      route[0] <= held.route;
      route[1] <= command.route;
      shared <= shared_found ? level_t'(shared_index) + 1'b1 : level_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else done <= start;
  end

  // Lay out each level: one shared node down to the shared level, then one node per prefix
  // that reaches the level. Below the shared level the two nodes share one block of two, the one
  // with the lower nibble at the shared level first, so that at the level just below they form
  // the shared node's child array.
  assign one_node = stage[0] == shared && stage[1] == shared;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      for (int level = 1; level <= TrieLevels + 1; level++) begin
        nibble[index][level] = route_nibble(key[index], NibbleIndexWidth'(level + 1));
        here[index][level]   = level_t'(level) > shared && level_t'(level) <= stage[index];
      end
    end
    second_upper = 1'b0;
    for (int level = 1; level <= TrieLevels; level++) begin
      if (level_t'(level) == shared) second_upper = nibble[1][level] > nibble[0][level];
    end
    both = here[0] & here[1];
  end

  // Order two results in one node by position, and keep them apart otherwise
  assign result_upper[0] = one_node && position[0] > position[1];
  assign result_upper[1] = !result_upper[0];

  always_comb begin
    base = '0;
    for (int level = ExtFirstStage; level <= ExtLevelLast; level++) begin
      base[level] = alloc_addr[ExtAllocatorFirst+level-ExtFirstStage][NodePtrWidth-1:0];
    end
    result_base = alloc_addr[Result][ResultPtrWidth-1:0];
  end

  // Build the shared nodes and each prefix's chain
  always_comb begin
    for (int level = 1; level <= TrieLevels; level++) begin
      shared_node[level] = '0;
      if (level_t'(level) < shared) begin
        shared_node[level].external[nibble[0][level]] = 1'b1;
        shared_node[level].child_base = base[level+1];
      end else begin
        for (int index = 0; index < 2; index++) begin
          if (stage[index] == shared) begin
            shared_node[level].internal[position[index]] = 1'b1;
            shared_node[level].result_base = result_base +
                ResultPtrWidth'(!one_node && result_upper[index]);
          end else begin
            shared_node[level].external[nibble[index][level]] = 1'b1;
            shared_node[level].child_base = base[level+1];
          end
        end
        if (one_node) shared_node[level].result_base = result_base;
      end

      for (int index = 0; index < 2; index++) begin
        chain_node[index][level] = '0;
        if (level_t'(level) == stage[index]) begin
          chain_node[index][level].internal[position[index]] = 1'b1;
          chain_node[index][level].result_base = result_base + ResultPtrWidth'(result_upper[index]);
        end else begin
          chain_node[index][level].external[nibble[index][level]] = 1'b1;
          chain_node[index][level].child_base = base[level+1] +
              NodePtrWidth'(both[level+1] && (index == 1) == second_upper);
        end
      end
    end
  end

  // Ask for one block per bank, of two nodes where both chains pass
  always_comb begin
    alloc_need = '0;
    alloc_class = '0;
    single_need = '0;
    single_second = '0;
    single_data = '0;
    single_upper_data = '0;
    for (int level = ExtFirstStage; level <= ExtLevelLast; level++) begin
      if (level_t'(level) <= shared) begin
        alloc_need[ExtAllocatorFirst+level-ExtFirstStage]  = 1'b1;
        single_need[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        single_data[ExtAllocatorFirst+level-ExtFirstStage] = WordWidth'(shared_node[level]);
      end else if (both[level]) begin
        alloc_need[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        alloc_class[ExtAllocatorFirst+level-ExtFirstStage] = SizeClassWidth'(1);
        single_need[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        single_second[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        single_data[ExtAllocatorFirst+level-ExtFirstStage] = WordWidth'(chain_node[!second_upper][level]);
        single_upper_data[ExtAllocatorFirst+level-ExtFirstStage] = WordWidth'(chain_node[second_upper][level]);
      end else if (here[0][level] || here[1][level]) begin
        alloc_need[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        single_need[ExtAllocatorFirst+level-ExtFirstStage] = 1'b1;
        single_data[ExtAllocatorFirst+level-ExtFirstStage] = WordWidth'(chain_node[here[1][level]][level]);
      end
    end

    alloc_need[Result] = 1'b1;
    alloc_class[Result] = SizeClassWidth'(1);
    single_need[Result] = 1'b1;
    single_second[Result] = 1'b1;
    single_data[Result] = WordWidth'(route[result_upper[0]]);
    single_upper_data[Result] = WordWidth'(route[result_upper[1]]);
  end

  assign commit_word = WordWidth'(shared_node[1]);

endmodule
