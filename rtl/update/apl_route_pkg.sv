// Route engine types

package apl_route_pkg;

  import apl_pkg::*;
  import apl_walk_pkg::*;

  // Banks are numbered by table id, from the root block to the result table
  localparam int unsigned RouteBanks = int'(TableResult) + 1;
  localparam int unsigned BankIdWidth = $clog2(RouteBanks);
  localparam int unsigned BankRoot = int'(TableRoot);
  localparam int unsigned BankShortA = int'(TableShortA);
  localparam int unsigned BankShortB = int'(TableShortB);
  localparam int unsigned BankNode1 = int'(TableNode1);
  localparam int unsigned BankResult = int'(TableResult);

  // Allocators 0 to 13 serve node banks 1 to 14, allocator 14 the result table
  localparam int unsigned RouteAllocators = ResultAllocator + 1;
  localparam int unsigned LevelWidth = $clog2(Stages + 1);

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

  // Walk key: the top 64 bits of the lookup key
  localparam int unsigned RouteKeyWidth = WalkKeyWidth;
  localparam int unsigned NibbleIndexWidth = $clog2(WalkNibbles);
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
    logic [VrfWidth-1:0]       vrf;
    apl_family_e               family;
    logic [RouteKeyWidth-1:0]  key;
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

  function automatic logic [BankIdWidth-1:0] node_bank(input logic [LevelWidth-1:0] stage);
    return BankIdWidth'(BankNode1) + BankIdWidth'(stage) - 1'b1;
  endfunction

  function automatic logic [Stride-1:0] route_nibble(input logic [RouteKeyWidth-1:0] key,
                                                     input logic [NibbleIndexWidth-1:0] index);
    logic [Stride-1:0] nibble = '0;
    for (int position = 0; position < WalkNibbles; position++) begin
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
