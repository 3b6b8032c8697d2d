// Route engine types

package apl_route_pkg;

  import apl_pkg::*;
  import apl_walk_pkg::*;

  // Banks are numbered by table id from the root block to the result table, then come the
  // extension banks, and one number past them stands for the anchor entry
  localparam int unsigned WalkBanks = int'(TableResult) + 1;
  localparam int unsigned ExtBanks = ExtensionPresent ? ExtStages : 0;
  localparam int unsigned RouteBanks = WalkBanks + ExtBanks;
  localparam int unsigned BankIdWidth = $clog2(RouteBanks + 1);
  localparam int unsigned BankRoot = int'(TableRoot);
  localparam int unsigned BankShortA = int'(TableShortA);
  localparam int unsigned BankShortB = int'(TableShortB);
  localparam int unsigned BankNode1 = int'(TableNode1);
  localparam int unsigned BankResult = int'(TableResult);
  localparam int unsigned BankExt2 = WalkBanks;
  localparam int unsigned BankAnchor = RouteBanks;

  // Allocators 0 to 13 serve node banks 1 to 14, allocator 14 the result table and the ones
  // after it the extension banks, so that allocator a serves bank a + BankNode1
  localparam int unsigned RouteAllocators = ResultAllocator + 1 + ExtBanks;
  localparam int unsigned ExtAllocatorFirst = ResultAllocator + 1;
  // Last extension level with a bank of its own, so that loops over the banks are empty without
  // the extension
  localparam int unsigned ExtLevelLast = ExtFirstStage + ExtBanks - 1;

  // Levels of a trie: walk stages 1 to 14, or the anchor node and extension stages 2 to 16
  localparam int unsigned TrieLevels = ExtensionPresent ? ExtLastStage : Stages;
  localparam int unsigned LevelWidth = $clog2(TrieLevels + 1);

  localparam int unsigned ResultEntryWidth = $bits(apl_route_word_t);
  localparam int unsigned WordWidth = NodeWordWidth;
  localparam int unsigned HighWordWidth = WordWidth - ResultEntryWidth;

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int unsigned RouteAddrWidth = max_of(
      max_of(RootAddrWidth, ShortBAddrWidth), max_of(NodePtrWidth, ResultPtrWidth)
  );

  // A child array holds up to 16 nodes and a result array up to 31 entries
  localparam int unsigned NodeArrayMax = ExternalBits;
  localparam int unsigned CopyDepth = 32;
  localparam int unsigned CopyIndexWidth = $clog2(CopyDepth);
  localparam int unsigned CopyCountWidth = CopyIndexWidth + 1;

  // Trie key: the walk key (address bits 127:64) in the top nibbles, or the extension key
  // (address bits 63:0) below two zero nibbles, so that level s reads nibble s + 1 in both
  localparam int unsigned RouteNibbles = TrieLevels + 2;
  localparam int unsigned RouteKeyWidth = RouteNibbles * Stride;
  localparam int unsigned NibbleIndexWidth = $clog2(RouteNibbles);
  localparam int unsigned LengthWidth = 8;
  localparam int unsigned PositionWidth = $clog2(InternalBits);

  // Maintenance tag: kind in the top bits, copy index below
  localparam int unsigned TagIndexWidth = MaintTagWidth - 2;

  typedef enum logic [1:0] {
    TagPath  = 2'd0,
    TagCopy  = 2'd1,
    TagWrite = 2'd2,
    TagStage = 2'd3
  } apl_route_tag_e;

  typedef enum logic [2:0] {
    RouteInsert      = 3'd0,
    RouteReplace     = 3'd1,
    RouteDelete      = 3'd2,
    RouteAuditRead   = 3'd3,
    RouteAuditWrite  = 3'd4,
    RouteAuditRepair = 3'd5
  } apl_route_op_e;

  typedef enum logic {
    TrieWalk = 1'b0,
    TrieExt  = 1'b1
  } apl_trie_e;

  typedef enum logic [1:0] {
    TargetShortA = 2'd0,
    TargetShortB = 2'd1,
    TargetTrie   = 2'd2,
    TargetWord   = 2'd3
  } apl_target_e;

  // Decoded command, fixed for the whole command
  typedef struct packed {
    apl_route_op_e             op;
    apl_target_e               target;
    apl_trie_e                 trie;
    logic [VrfWidth-1:0]       vrf;
    apl_family_e               family;
    logic [RouteKeyWidth-1:0]  key;
    logic [AnchorKeyWidth-1:0] upper;
    logic [LengthWidth-1:0]    length;
    logic [LevelWidth-1:0]     stage;
    logic                      full;
    logic [PositionWidth-1:0]  position;
    logic [Stride-1:0]         value;
    apl_route_word_t           route;
    logic [BankIdWidth-1:0]    audit_bank;
    logic [RouteAddrWidth-1:0] audit_addr;
    logic [WordWidth-1:0]      audit_data;
  } apl_route_command_t;

  // Host table command, for /128 routes and audits of tables 18, 19 and 43
  localparam int unsigned HostIndexWidth = max_of(
      width_of(HostBuckets), width_of(HostStashEntries)
  );
  localparam int unsigned LaneIndexWidth = 3;

  typedef struct packed {
    apl_route_op_e             op;
    logic [VrfWidth-1:0]       vrf;
    logic [AddrWidth-1:0]      addr;
    apl_route_word_t           route;
    apl_table_t                table_id;
    logic [LaneIndexWidth-1:0] lane;
    logic [HostIndexWidth-1:0] index;
    logic [LaneBits-1:0]       data;
    logic                      zero_lanes;
  } apl_host_command_t;

  // Steps a client asks of the anchor table update
  typedef enum logic [1:0] {
    HostPlace   = 2'd0,
    HostRewrite = 2'd1,
    HostRelease = 2'd2
  } apl_host_action_e;

  // Next step of a long-prefix command once its anchor is found
  typedef enum logic [2:0] {
    StepReport  = 3'd0,
    StepPlace   = 3'd1,
    StepRewrite = 3'd2,
    StepPair    = 3'd3,
    StepTrie    = 3'd4
  } apl_anchor_step_e;

  // Position of a prefix in the internal bitmap of its node
  // verilator lint_off UNUSEDSIGNAL
  // The last bit of the nibble is below every internal position.
  function automatic logic [PositionWidth-1:0] internal_position(input logic [1:0] relative,
                                                                 input logic [Stride-1:0] value);
    case (relative)
      2'd0: return PositionWidth'(0);
      2'd1: return PositionWidth'(1) + PositionWidth'(value[3]);
      2'd2: return PositionWidth'(3) + PositionWidth'(value[3:2]);
      default: return PositionWidth'(7) + PositionWidth'(value[3:1]);
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Size class of an array of count words
  function automatic logic [SizeClassWidth-1:0] class_of(input logic [CopyCountWidth-1:0] count);
    if (count <= 1) return 3'd0;
    if (count <= 2) return 3'd1;
    if (count <= 4) return 3'd2;
    if (count <= 8) return 3'd3;
    if (count <= 16) return 3'd4;
    return 3'd5;
  endfunction

  // Widen a node or result pointer to the engine's address bus
  function automatic logic [RouteAddrWidth-1:0] from_node(input logic [NodePtrWidth-1:0] pointer);
    logic [RouteAddrWidth-1:0] wide = '0;
    wide[NodePtrWidth-1:0] = pointer;
    return wide;
  endfunction

  function automatic logic [RouteAddrWidth-1:0] from_result(
      input logic [ResultPtrWidth-1:0] pointer);
    logic [RouteAddrWidth-1:0] wide = '0;
    wide[ResultPtrWidth-1:0] = pointer;
    return wide;
  endfunction

  // Bank and allocator of the node at a trie level
  function automatic logic [BankIdWidth-1:0] node_bank(input apl_trie_e trie,
                                                       input logic [LevelWidth-1:0] level);
    if (trie == TrieExt) return BankIdWidth'(BankExt2) + BankIdWidth'(level) - BankIdWidth'(2);
    return BankIdWidth'(BankNode1) + BankIdWidth'(level) - 1'b1;
  endfunction

  // Table id of a bank, and the allocator id the deferred-free queue knows
  function automatic apl_table_t bank_table(input logic [BankIdWidth-1:0] bank);
    if (32'(bank) >= BankExt2) return TableExt2 + apl_table_t'(32'(bank) - BankExt2);
    return apl_table_t'(bank);
  endfunction

  function automatic logic [BankIdWidth-1:0] table_bank(input apl_table_t table_id);
    if (table_id >= TableExt2) return BankIdWidth'(BankExt2) + BankIdWidth'(table_id - TableExt2);
    return BankIdWidth'(table_id);
  endfunction

  function automatic logic [AllocatorIdWidth-1:0] allocator_id(input int unsigned index);
    if (index >= ExtAllocatorFirst)
      return AllocatorIdWidth'(ExtAllocatorBase + index - ExtAllocatorFirst);
    return AllocatorIdWidth'(index);
  endfunction

  function automatic logic [Stride-1:0] route_nibble(input logic [RouteKeyWidth-1:0] key,
                                                     input logic [NibbleIndexWidth-1:0] index);
    logic [Stride-1:0] nibble = '0;
    for (int position = 0; position < RouteNibbles; position++) begin
      if (index == NibbleIndexWidth'(position)) begin
        nibble = key[RouteKeyWidth-1-Stride*position-:Stride];
      end
    end
    return nibble;
  endfunction

  function automatic logic [MaintTagWidth-1:0] route_tag(input apl_route_tag_e kind,
                                                         input logic [TagIndexWidth-1:0] index);
    return {kind, index};
  endfunction

endpackage
