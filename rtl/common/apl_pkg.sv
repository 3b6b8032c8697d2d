// Antipolo-LPM package

package apl_pkg;

  // Build presets
`ifdef APL_BUILD_SMALL
  localparam int unsigned PresetVrfCount = 2;
  localparam int unsigned PresetNodeDepth[1:14] = '{
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64,
      64
  };
  localparam int unsigned PresetResultDepth = 512;
  localparam int unsigned PresetHostBuckets = 16;
  localparam int unsigned PresetNextHopDepth = 256;
  localparam int unsigned PresetEcmpGroups = 16;
  localparam int unsigned PresetEcmpMaxBuckets = 64;
  localparam int unsigned PresetAclGroups = 2;
  localparam int unsigned PresetAclBuckets = 8;
  localparam int unsigned PresetAclRules = 64;
  localparam int unsigned PresetAclOverflow = 8;
  localparam int unsigned PresetExtDepth = 64;
  localparam int unsigned PresetAnchorBuckets = 16;
`elsif APL_BUILD_SCALE16
  localparam int unsigned PresetVrfCount = 16;
  localparam int unsigned PresetNodeDepth[1:14] = '{
      1024,
      1024,
      1024,
      1024,
      8192,
      2048,
      1024,
      1024,
      1024,
      1024,
      2048,
      1024,
      1024,
      1024
  };
  localparam int unsigned PresetResultDepth = 16384;
  localparam int unsigned PresetHostBuckets = 128;
  localparam int unsigned PresetNextHopDepth = 4096;
  localparam int unsigned PresetEcmpGroups = 256;
  localparam int unsigned PresetEcmpMaxBuckets = 256;
  localparam int unsigned PresetAclGroups = 8;
  localparam int unsigned PresetAclBuckets = 32;
  localparam int unsigned PresetAclRules = 512;
  localparam int unsigned PresetAclOverflow = 8;
  localparam int unsigned PresetExtDepth = 256;
  localparam int unsigned PresetAnchorBuckets = 128;
`else
  localparam int unsigned PresetVrfCount = 256;
  localparam int unsigned PresetNodeDepth[1:14] = '{
      16384,
      16384,
      16384,
      16384,
      131072,
      32768,
      16384,
      16384,
      16384,
      16384,
      32768,
      16384,
      16384,
      16384
  };
  localparam int unsigned PresetResultDepth = 262144;
  localparam int unsigned PresetHostBuckets = 2048;
  localparam int unsigned PresetNextHopDepth = 65536;
  localparam int unsigned PresetEcmpGroups = 4096;
  localparam int unsigned PresetEcmpMaxBuckets = 256;
  localparam int unsigned PresetAclGroups = 8;
  localparam int unsigned PresetAclBuckets = 512;
  localparam int unsigned PresetAclRules = 8192;
  localparam int unsigned PresetAclOverflow = 128;
  localparam int unsigned PresetExtDepth = 4096;
  localparam int unsigned PresetAnchorBuckets = 2048;
`endif

  // Integrator overrides
`ifdef APL_VRF_COUNT
  localparam int unsigned VrfCount = `APL_VRF_COUNT;
`else
  localparam int unsigned VrfCount = PresetVrfCount;
`endif

`ifdef APL_NODE_DEPTH
  localparam int unsigned CommonNodeDepth = `APL_NODE_DEPTH;
`else
  localparam int unsigned CommonNodeDepth = 0;
`endif

  function automatic int unsigned node_depth_of(input int unsigned stage);
    case (stage)
`ifdef APL_NODE_DEPTH_1
      1: return `APL_NODE_DEPTH_1;
`endif

`ifdef APL_NODE_DEPTH_2
      2: return `APL_NODE_DEPTH_2;
`endif

`ifdef APL_NODE_DEPTH_3
      3: return `APL_NODE_DEPTH_3;
`endif

`ifdef APL_NODE_DEPTH_4
      4: return `APL_NODE_DEPTH_4;
`endif

`ifdef APL_NODE_DEPTH_5
      5: return `APL_NODE_DEPTH_5;
`endif

`ifdef APL_NODE_DEPTH_6
      6: return `APL_NODE_DEPTH_6;
`endif

`ifdef APL_NODE_DEPTH_7
      7: return `APL_NODE_DEPTH_7;
`endif

`ifdef APL_NODE_DEPTH_8
      8: return `APL_NODE_DEPTH_8;
`endif

`ifdef APL_NODE_DEPTH_9
      9: return `APL_NODE_DEPTH_9;
`endif

`ifdef APL_NODE_DEPTH_10
      10: return `APL_NODE_DEPTH_10;
`endif

`ifdef APL_NODE_DEPTH_11
      11: return `APL_NODE_DEPTH_11;
`endif

`ifdef APL_NODE_DEPTH_12
      12: return `APL_NODE_DEPTH_12;
`endif

`ifdef APL_NODE_DEPTH_13
      13: return `APL_NODE_DEPTH_13;
`endif

`ifdef APL_NODE_DEPTH_14
      14: return `APL_NODE_DEPTH_14;
`endif
      default: return (CommonNodeDepth != 0) ? CommonNodeDepth : PresetNodeDepth[stage];
    endcase
  endfunction

  localparam int unsigned NodeDepth[1:14] = '{
      node_depth_of(1),
      node_depth_of(2),
      node_depth_of(3),
      node_depth_of(4),
      node_depth_of(5),
      node_depth_of(6),
      node_depth_of(7),
      node_depth_of(8),
      node_depth_of(9),
      node_depth_of(10),
      node_depth_of(11),
      node_depth_of(12),
      node_depth_of(13),
      node_depth_of(14)
  };

`ifdef APL_RESULT_DEPTH
  localparam int unsigned ResultDepth = `APL_RESULT_DEPTH;
`else
  localparam int unsigned ResultDepth = PresetResultDepth;
`endif

`ifdef APL_HOST_BUCKETS
  localparam int unsigned HostBuckets = `APL_HOST_BUCKETS;
`else
  localparam int unsigned HostBuckets = PresetHostBuckets;
`endif

`ifdef APL_NEXT_HOP_DEPTH
  localparam int unsigned NextHopDepth = `APL_NEXT_HOP_DEPTH;
`else
  localparam int unsigned NextHopDepth = PresetNextHopDepth;
`endif

`ifdef APL_ECMP_GROUPS
  localparam int unsigned EcmpGroups = `APL_ECMP_GROUPS;
`else
  localparam int unsigned EcmpGroups = PresetEcmpGroups;
`endif

`ifdef APL_ECMP_MAX_BUCKETS
  localparam int unsigned EcmpMaxBuckets = `APL_ECMP_MAX_BUCKETS;
`else
  localparam int unsigned EcmpMaxBuckets = PresetEcmpMaxBuckets;
`endif

`ifdef APL_ACL_GROUPS
  localparam int unsigned AclGroups = `APL_ACL_GROUPS;
`else
  localparam int unsigned AclGroups = PresetAclGroups;
`endif

`ifdef APL_ACL_BUCKETS
  localparam int unsigned AclBuckets = `APL_ACL_BUCKETS;
`else
  localparam int unsigned AclBuckets = PresetAclBuckets;
`endif

`ifdef APL_ACL_RULES
  localparam int unsigned AclRules = `APL_ACL_RULES;
`else
  localparam int unsigned AclRules = PresetAclRules;
`endif

`ifdef APL_ACL_OVERFLOW
  localparam int unsigned AclOverflow = `APL_ACL_OVERFLOW;
`else
  localparam int unsigned AclOverflow = PresetAclOverflow;
`endif

`ifdef APL_EXT_DEPTH
  localparam int unsigned ExtDepth = `APL_EXT_DEPTH;
`else
  localparam int unsigned ExtDepth = PresetExtDepth;
`endif

`ifdef APL_ANCHOR_BUCKETS
  localparam int unsigned AnchorBuckets = `APL_ANCHOR_BUCKETS;
`else
  localparam int unsigned AnchorBuckets = PresetAnchorBuckets;
`endif

  // An extension depth of 0 builds without the anchor table and the extension stages
  localparam bit ExtensionPresent = ExtDepth != 0;

  // Helpers
  function automatic int unsigned width_of(input int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  function automatic int unsigned max_node_depth();
    int unsigned result = 0;
    for (int stage = 1; stage <= 14; stage++) begin
      if (NodeDepth[stage] > result) result = NodeDepth[stage];
    end
    return result;
  endfunction

  // Extended Hamming code: r check bits with 2**r >= data + r + 1, plus overall parity
  function automatic int unsigned secded_check_bits(input int unsigned data_width);
    int unsigned hamming = 1;
    while ((1 << hamming) < data_width + hamming + 1) hamming++;
    return hamming + 1;
  endfunction

  // Trie geometry
  localparam int unsigned Stages = 14;
  localparam int unsigned Ipv4LastStage = 6;
  localparam int unsigned Ipv6LastStage = 14;
  localparam int unsigned Stride = 4;
  localparam int unsigned InternalBits = 15;
  localparam int unsigned ExternalBits = 16;
  localparam int unsigned ResultOffsetWidth = $clog2(InternalBits + ExternalBits + 1);
  localparam int unsigned RootSpan = 256;

  // Extension geometry: the anchor's node covers /64 to /67, stage k covers 64+4(k-1) to 64+4(k-1)+3
  localparam int unsigned ExtFirstStage = 2;
  localparam int unsigned ExtLastStage = 16;
  localparam int unsigned ExtStages = ExtLastStage - ExtFirstStage + 1;
  localparam int unsigned AnchorKeyWidth = 64;
  localparam int unsigned LongLowWidth = 63;
  localparam int unsigned LongLengthMin = 65;
  localparam int unsigned LongLengthMax = 127;

  // Field widths
  localparam int unsigned TagWidth = 16;
  localparam int unsigned VrfFieldWidth = 10;
  localparam int unsigned AddrWidth = 128;
  localparam int unsigned PortWidth = 16;
  localparam int unsigned FlowHashWidth = 16;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned Epochs = 4;
  localparam int unsigned VrfWidth = width_of(VrfCount);
  // Child bases of extension nodes share the node word, so the pointer covers both depths
  localparam int unsigned NodePtrWidth = width_of(
      max_node_depth() > ExtDepth ? max_node_depth() : ExtDepth
  );
  localparam int unsigned ResultPtrWidth = width_of(ResultDepth);
  localparam int unsigned NextHopWidth = 16;
  localparam int unsigned NextHopDataWidth = 32;
  localparam int unsigned GroupWidth = width_of(EcmpGroups);
  localparam int unsigned PoolWords = (EcmpGroups + 8) * 32;
  localparam int unsigned PoolPtrWidth = width_of(PoolWords);
  localparam int unsigned BucketsPerWord = 8;
  localparam int unsigned MemberCountWidth = 9;
  localparam int unsigned RuleIdWidth = 13;
  localparam int unsigned PolicerWidth = 12;
  localparam int unsigned CounterWidth = 14;
  localparam int unsigned RangeEntries = 64;
  localparam int unsigned RangeLabels = 16;
  localparam int unsigned AclKeyWidth = 320;
  localparam int unsigned TableIdWidth = 6;
  localparam int unsigned MaintTagWidth = 8;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned TableAddrWidth = 20;
  localparam int unsigned ScrubIntervalWidth = 16;
  localparam int unsigned InjectLatencyWidth = 4;

  // Table depths
  localparam int unsigned RootDepth = VrfCount * 2 * RootSpan;
  localparam int unsigned ShortADepth = VrfCount * 2;
  localparam int unsigned ShortBDepth = VrfCount * 2 * 16;
  localparam int unsigned RootAddrWidth = width_of(RootDepth);
  localparam int unsigned ShortAAddrWidth = width_of(ShortADepth);
  localparam int unsigned ShortBAddrWidth = width_of(ShortBDepth);

  // Pipeline schedule, in cycles after the intake register (cycle 0)
  localparam int unsigned StepCycles = 2;
  localparam int unsigned BankReadLatency = 2;
  localparam int unsigned RootReadCycle = 0;
  localparam int unsigned FirstNodeReadCycle = RootReadCycle + StepCycles;
  // The ACL and host table keys wait for the range labels
  localparam int unsigned KeyCycle = 2;
  localparam int unsigned WalkDoneCycle = FirstNodeReadCycle + Stages * StepCycles;
  // The anchor probe reads beside the root and takes one cycle more than a step
  localparam int unsigned AnchorReadCycle = RootReadCycle;
  localparam int unsigned AnchorProbeCycles = StepCycles + 1;
  localparam int unsigned ExtFirstReadCycle = AnchorReadCycle + AnchorProbeCycles;
  localparam int unsigned ExtDoneCycle = ExtFirstReadCycle + ExtStages * StepCycles;
  // Host, extension and walk meet at the result read
  localparam int unsigned ResultReadCycle = ExtensionPresent ? ExtDoneCycle : WalkDoneCycle;
  localparam int unsigned HostWayReadCycle = ResultReadCycle - BankReadLatency - 2;
  localparam int unsigned GroupReadCycle = ResultReadCycle + StepCycles;
  localparam int unsigned BucketReadCycle = GroupReadCycle + StepCycles;
  localparam int unsigned NextHopReadCycle = BucketReadCycle + StepCycles;
  localparam int unsigned LastReadCycle = NextHopReadCycle;
  localparam int unsigned MergeCycle = NextHopReadCycle + BankReadLatency;
  localparam int unsigned OutputCycle = MergeCycle + 1;
  // From the request handshake to the result's first cycle on m_axis_res
  localparam int unsigned LookupLatency = OutputCycle + 2;
  // One credit per FIFO entry, and more entries than lookups in flight, so that the FIFO holds a
  // result whenever the credits are exhausted
  localparam int unsigned OutputFifoDepth = 2 ** $clog2(LookupLatency + 8);

  // Maintenance requests one bank port can hold between handshake and response
  // A bank answers BankReadLatency cycles after the grant, and a bank with the request buffer
  // holds two more requests ahead of it.
  localparam int unsigned MaintInFlight = BankReadLatency + 2;

  function automatic int unsigned node_read_cycle(input int unsigned stage);
    return FirstNodeReadCycle + (stage - 1) * StepCycles;
  endfunction

  function automatic int unsigned ext_read_cycle(input int unsigned stage);
    return ExtFirstReadCycle + (stage - ExtFirstStage) * StepCycles;
  endfunction

  // Table identifiers, used by commit tokens, audit commands and the error log
  typedef logic [TableIdWidth-1:0] apl_table_t;

  localparam apl_table_t TableRoot = 6'd0;
  localparam apl_table_t TableShortA = 6'd1;
  localparam apl_table_t TableShortB = 6'd2;
  localparam apl_table_t TableNode1 = 6'd3;
  localparam apl_table_t TableNode14 = 6'd16;
  localparam apl_table_t TableResult = 6'd17;
  localparam apl_table_t TableHostWay0 = 6'd18;
  localparam apl_table_t TableHostWay1 = 6'd19;
  localparam apl_table_t TableGroup = 6'd20;
  localparam apl_table_t TableBucket = 6'd21;
  localparam apl_table_t TableNextHop = 6'd22;
  localparam apl_table_t TableRule = 6'd23;
  localparam apl_table_t TableAclBucket0 = 6'd24;
  localparam apl_table_t TableAclBucket15 = 6'd39;
  localparam apl_table_t TableSrcRange = 6'd40;
  localparam apl_table_t TableDstRange = 6'd41;
  localparam apl_table_t TableOverflow = 6'd42;
  localparam apl_table_t TableHostStash = 6'd43;
  localparam apl_table_t TableAnchorWay0 = 6'd44;
  localparam apl_table_t TableAnchorWay1 = 6'd45;
  localparam apl_table_t TableAnchorStash = 6'd46;
  localparam apl_table_t TableExt2 = 6'd47;
  localparam apl_table_t TableExt16 = 6'd61;
  localparam apl_table_t TableNone = 6'd63;

  function automatic apl_table_t node_table(input int unsigned stage);
    return TableNode1 + apl_table_t'(stage - 1);
  endfunction

  function automatic apl_table_t ext_table(input int unsigned stage);
    return TableExt2 + apl_table_t'(stage - ExtFirstStage);
  endfunction

  // Lookup request, one per AXI4-Stream beat
  localparam int unsigned RequestWidth = 384;

  typedef enum logic {
    FamilyIpv4 = 1'b0,
    FamilyIpv6 = 1'b1
  } apl_family_e;

  typedef struct packed {
    logic [23:0]              reserved_high;
    logic [FlowHashWidth-1:0] flow_hash;
    logic [2:0]               reserved_flags;
    logic                     ingress_port;
    logic [5:0]               tcp_flags;
    logic [5:0]               dscp;
    logic [7:0]               protocol;
    logic [PortWidth-1:0]     dst_port;
    logic [PortWidth-1:0]     src_port;
    logic [AddrWidth-1:0]     dst_addr;
    logic [AddrWidth-1:0]     src_addr;
    logic [4:0]               reserved_low;
    apl_family_e              family;
    logic [VrfFieldWidth-1:0] vrf;
    logic [TagWidth-1:0]      tag;
  } apl_request_t;

  // Lookup result, one per AXI4-Stream beat
  localparam int unsigned ResultWidth = 128;

  typedef enum logic [1:0] {
    ActionForward = 2'd0,
    ActionDrop    = 2'd1,
    ActionTrap    = 2'd2
  } apl_action_e;

  typedef enum logic [3:0] {
    ReasonNextHop        = 4'd0,
    ReasonEcc            = 4'd1,
    ReasonAclDeny        = 4'd2,
    ReasonAclTrap        = 4'd3,
    ReasonBadVrf         = 4'd4,
    ReasonRouteMiss      = 4'd5,
    ReasonGroupInvalid   = 4'd6,
    ReasonNextHopInvalid = 4'd7
  } apl_reason_e;

  typedef struct packed {
    logic [3:0]                  reserved_counter;
    logic                        counter_valid;
    logic [CounterWidth-1:0]     counter;
    logic                        policer_valid;
    logic [PolicerWidth-1:0]     policer;
    logic [NextHopDataWidth-1:0] next_hop_data;
    logic [2:0]                  reserved_rule;
    logic [RuleIdWidth-1:0]      rule_id;
    logic [NextHopWidth-1:0]     next_hop;
    logic [6:0]                  reserved_flags;
    logic                        ecmp;
    logic                        host_hit;
    logic                        acl_hit;
    apl_reason_e                 reason;
    apl_action_e                 action;
    logic [TagWidth-1:0]         tag;
  } apl_result_t;

  // Trie words
  typedef struct packed {
    logic                    valid;
    logic [NodePtrWidth-1:0] child;
  } apl_root_word_t;

  typedef struct packed {
    logic [ResultPtrWidth-1:0] result_base;
    logic [InternalBits-1:0]   internal;
  } apl_short_word_t;

  typedef struct packed {
    logic [ResultPtrWidth-1:0] result_base;
    logic [NodePtrWidth-1:0]   child_base;
    logic [ExternalBits-1:0]   external;
    logic [InternalBits-1:0]   internal;
  } apl_node_word_t;

  typedef enum logic {
    RouteNextHop = 1'b0,
    RouteGroup   = 1'b1
  } apl_route_kind_e;

  typedef struct packed {
    apl_route_kind_e         kind;
    logic [NextHopWidth-1:0] index;
  } apl_route_word_t;

  // ECMP and next-hop words
  typedef struct packed {
    logic [PoolPtrWidth-1:0]     bucket_base;
    logic [MemberCountWidth-1:0] members;
    logic                        wide;
    logic                        valid;
  } apl_group_word_t;

  typedef logic [BucketsPerWord-1:0][NextHopWidth-1:0] apl_bucket_word_t;

  typedef struct packed {
    logic [NextHopDataWidth-1:0] data;
    apl_action_e                 action;
    logic                        valid;
  } apl_next_hop_word_t;

  // ACL rule action
  typedef enum logic [1:0] {
    AclPermit   = 2'd0,
    AclDeny     = 2'd1,
    AclRedirect = 2'd2,
    AclTrap     = 2'd3
  } apl_acl_action_e;

  typedef struct packed {
    logic                    counter_valid;
    logic [CounterWidth-1:0] counter;
    logic                    policer_valid;
    logic [PolicerWidth-1:0] policer;
    logic [NextHopWidth-1:0] redirect;
    apl_acl_action_e         action;
  } apl_acl_action_t;

  // ACL slot, in the bucket tables and the overflow array
  localparam int unsigned AclSlots = 4;
  localparam int unsigned AclPrioWidth = 16;
  localparam int unsigned AclLocationWidth = 16;

  typedef struct packed {
    logic                    valid;
    logic [RuleIdWidth-1:0]  rule_id;
    logic [AclPrioWidth-1:0] prio;
    logic [AclKeyWidth-1:0]  mask;
    logic [AclKeyWidth-1:0]  value;
  } apl_acl_slot_t;

  typedef apl_acl_slot_t [AclSlots-1:0] apl_acl_bucket_word_t;

  // SECDED lanes of the widest table word, an ACL bucket with lanes aligned to its slots
  localparam int unsigned LaneBits = 128;
  localparam int unsigned AclSlotBits = $bits(apl_acl_slot_t);
  localparam int unsigned MaintLanes = AclSlots * ((AclSlotBits + LaneBits - 1) / LaneBits);

  // Rule location: a bucket slot, or with overflow set an overflow index in bucket and slot
  typedef struct packed {
    logic       overflow;
    logic [2:0] group;
    logic       table_sel;
    logic [8:0] bucket;
    logic [1:0] slot;
  } apl_rule_location_t;

  typedef struct packed {
    logic               valid;
    apl_rule_location_t location;
    apl_acl_action_t    action;
  } apl_rule_word_t;

  // IPv6 host entry, in the two ways and the stash
  localparam int unsigned HostSlots = 4;
  localparam int unsigned HostStashEntries = 8;

  typedef struct packed {
    logic                     valid;
    logic [VrfFieldWidth-1:0] vrf;
    logic [AddrWidth-1:0]     addr;
    apl_route_word_t          route;
  } apl_host_entry_t;

  typedef apl_host_entry_t [HostSlots-1:0] apl_host_bucket_word_t;

  // Anchor entry, in the two anchor ways and the anchor stash
  // An inline entry holds the one long prefix of its /64. A trie entry holds the extension's first
  // node, whose child base points into extension bank 2 and whose internal bit 0 (/64) is never
  // set. Extension banks hold apl_node_word_t with the child base below the extension depth.
  localparam int unsigned AnchorWays = 2;
  localparam int unsigned AnchorSlots = 4;
  localparam int unsigned AnchorStashEntries = 8;
  localparam int unsigned LongLengthWidth = 7;

  typedef struct packed {
    logic [LongLengthWidth-1:0] length;
    logic [LongLowWidth-1:0]    low;
    apl_route_word_t            route;
  } apl_anchor_inline_t;

  localparam int unsigned AnchorPayloadWidth = $bits(
      apl_anchor_inline_t
  ) > $bits(
      apl_node_word_t
  ) ? $bits(
      apl_anchor_inline_t
  ) : $bits(
      apl_node_word_t
  );

  typedef enum logic {
    AnchorInline = 1'b0,
    AnchorTrie   = 1'b1
  } apl_anchor_form_e;

  typedef struct packed {
    logic                          valid;
    apl_anchor_form_e              form;
    logic [VrfFieldWidth-1:0]      vrf;
    logic [AnchorKeyWidth-1:0]     upper;
    logic [AnchorPayloadWidth-1:0] payload;
  } apl_anchor_entry_t;

  typedef apl_anchor_entry_t [AnchorSlots-1:0] apl_anchor_bucket_word_t;

  function automatic apl_anchor_inline_t anchor_inline(
      input logic [AnchorPayloadWidth-1:0] payload);
    return apl_anchor_inline_t'(payload[$bits(apl_anchor_inline_t)-1:0]);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // A node word is narrower than an inline entry, and the payload bits above it are zero.
  function automatic apl_node_word_t anchor_node(input logic [AnchorPayloadWidth-1:0] payload);
    return apl_node_word_t'(payload[$bits(apl_node_word_t)-1:0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ACL key, most significant field first
  typedef struct packed {
    logic [RangeLabels-1:0]   dst_labels;
    logic [RangeLabels-1:0]   src_labels;
    logic                     ingress_port;
    logic [5:0]               tcp_flags;
    logic [5:0]               dscp;
    logic [7:0]               protocol;
    logic [AddrWidth-1:0]     dst_addr;
    logic [AddrWidth-1:0]     src_addr;
    logic [VrfFieldWidth-1:0] vrf;
    apl_family_e              family;
  } apl_acl_key_t;

  // Range table entry
  typedef struct packed {
    logic                   valid;
    logic [PortWidth-1:0]   boundary;
    logic [RangeLabels-1:0] labels;
  } apl_range_entry_t;

  // Maintenance port
  typedef enum logic [1:0] {
    MaintRead  = 2'd0,
    MaintWrite = 2'd1,
    MaintStage = 2'd2
  } apl_maint_op_e;

  typedef enum logic [1:0] {
    EccClean         = 2'd0,
    EccCorrected     = 2'd1,
    EccUncorrectable = 2'd2
  } apl_ecc_e;

  typedef enum logic [1:0] {
    SourceLookup = 2'd0,
    SourceMaint = 2'd1,
    SourceScrub = 2'd2,
    SourceAllocator = 2'd3
  } apl_error_source_e;

  typedef struct packed {
    logic                      valid;
    logic                      double_error;
    apl_error_source_e         source;
    logic [TableAddrWidth-1:0] addr;
  } apl_bank_error_t;

  // Commit token, injected in an entry slot with no lookup
  typedef struct packed {
    logic       valid;
    apl_table_t table_id;
    logic       epoch_advance;
  } apl_token_t;

  // Walk hand-off from the front end to the root stage
  typedef struct packed {
    logic                     valid;
    logic [EpochWidth-1:0]    epoch;
    logic [TagWidth-1:0]      tag;
    logic [VrfWidth-1:0]      vrf;
    logic                     bad_vrf;
    apl_family_e              family;
    logic [AddrWidth-1:0]     key;
    logic [FlowHashWidth-1:0] flow_hash;
  } apl_lookup_t;

  // Walk hand-off from stage 14 to the result stage
  typedef struct packed {
    logic                      valid;
    logic [EpochWidth-1:0]     epoch;
    logic [TagWidth-1:0]       tag;
    logic                      bad_vrf;
    logic [FlowHashWidth-1:0]  flow_hash;
    logic                      route_hit;
    logic [ResultPtrWidth-1:0] result_ptr;
    logic                      ecc_error;
  } apl_walk_result_t;

  // Extension hand-off to the result stage, beside the walk
  // An inline anchor hit carries its route, a trie match the base and offset of its result, which
  // the result stage adds.
  typedef struct packed {
    logic                         inline_hit;
    apl_route_word_t              route;
    logic                         trie_hit;
    logic [ResultPtrWidth-1:0]    result_base;
    logic [ResultOffsetWidth-1:0] result_offset;
    logic                         ecc_error;
  } apl_ext_result_t;

  // Side results that meet the walk at the result stage
  typedef struct packed {
    logic            hit;
    apl_route_word_t route;
    logic            ecc_error;
  } apl_host_result_t;

  typedef struct packed {
    logic                   hit;
    logic [RuleIdWidth-1:0] rule_id;
    apl_acl_action_t        action;
    logic                   ecc_error;
  } apl_acl_result_t;

  // Allocators: node banks 1 to 14 are allocators 0 to 13
  localparam int unsigned ResultAllocator = Stages;
  localparam int unsigned BucketAllocator = Stages + 1;
  localparam int unsigned RuleAllocator = Stages + 2;
  // Extension banks 2 to 16 are allocators 17 to 31, after the rule IDs
  localparam int unsigned ExtAllocatorBase = RuleAllocator + 1;
  localparam int unsigned Allocators = ExtensionPresent ? ExtAllocatorBase + ExtStages : Stages + 3;

  function automatic int unsigned ext_allocator(input int unsigned stage);
    return ExtAllocatorBase + stage - ExtFirstStage;
  endfunction
  localparam int unsigned SizeClassWidth = 3;
  localparam int unsigned AllocatorIdWidth = 5;
  localparam int unsigned BlockAddrWidth = 20;

  typedef struct packed {
    logic [AllocatorIdWidth-1:0] allocator;
    logic [BlockAddrWidth-1:0]   addr;
    logic [SizeClassWidth-1:0]   size_class;
  } apl_free_t;

  // Commands and completions
  typedef enum logic [7:0] {
    OpNop          = 8'h00,
    OpFence        = 8'h01,
    OpRouteInsert  = 8'h10,
    OpRouteReplace = 8'h11,
    OpRouteDelete  = 8'h12,
    OpNextHopWrite = 8'h20,
    OpGroupCreate  = 8'h21,
    OpGroupDelete  = 8'h22,
    OpMemberAdd    = 8'h23,
    OpMemberRemove = 8'h24,
    OpMemberSwap   = 8'h25,
    OpRuleInsert   = 8'h30,
    OpRuleDelete   = 8'h31,
    OpGroupPattern = 8'h32,
    OpRangeWrite   = 8'h33,
    OpRangeSwap    = 8'h34,
    OpAuditRead    = 8'h40,
    OpAuditWrite   = 8'h41,
    OpAuditRepair  = 8'h42
  } apl_opcode_e;

  typedef enum logic [3:0] {
    StatusOk                = 4'd0,
    StatusExists            = 4'd1,
    StatusNotFound          = 4'd2,
    StatusUnsupportedLength = 4'd3,
    StatusTableFull         = 4'd4,
    StatusGroupNotEmpty     = 4'd5,
    StatusEccError          = 4'd6,
    StatusBadCommand        = 4'd7,
    StatusNotRepaired       = 4'd8
  } apl_status_e;

  // Engines, in the order the commit sequencer numbers them
  localparam int unsigned EngineIdWidth = 2;
  localparam int unsigned Engines = 4;
  localparam logic [EngineIdWidth-1:0] EngineDispatcher = 2'd0;
  localparam logic [EngineIdWidth-1:0] EngineRoute = 2'd1;
  localparam logic [EngineIdWidth-1:0] EngineEcmp = 2'd2;
  localparam logic [EngineIdWidth-1:0] EngineAcl = 2'd3;

  // Queue depths
  localparam int unsigned CommandQueueDepth = 32;
  localparam int unsigned CompletionQueueDepth = 64;
  localparam int unsigned DeferredFreeDepth = 64;
  localparam int unsigned ErrorLogDepth = 16;

  localparam int unsigned DescriptorBytes = 128;
  localparam int unsigned DescriptorWidth = DescriptorBytes * 8;
  localparam int unsigned DescriptorSeqLsb = 16;
  localparam int unsigned CompletionBytes = 32;
  localparam int unsigned CompletionWidth = CompletionBytes * 8;

  typedef struct packed {
    logic [127:0]        data;
    logic [97:0]         reserved;
    apl_ecc_e            ecc;
    apl_status_e         status;
    apl_opcode_e         opcode;
    logic [SeqWidth-1:0] seq;
  } apl_completion_t;

  // Engine command fields
  // Each engine gets only the descriptor fields it reads, at their full width so that it checks
  // them itself. Where the layouts of its commands overlap, one field spans the bytes of all of them.
  localparam int unsigned CreateMembers = 48;

  typedef struct packed {
    logic [7:0]           opcode;
    logic                 zero_lanes;
    logic [15:0]          vrf;
    logic                 family;
    logic [7:0]           length;
    logic [31:0]          address;
    logic [AddrWidth-1:0] payload;
  } apl_route_fields_t;

  typedef struct packed {
    logic [7:0]                                 opcode;
    logic [15:0]                                target;
    logic                                       flag;
    logic [7:0]                                 count;
    logic [31:0]                                word;
    logic [CreateMembers-1:0][NextHopWidth-1:0] members;
  } apl_ecmp_fields_t;

  typedef struct packed {
    logic [7:0]             opcode;
    logic                   zero_lanes;
    logic [15:0]            target;
    logic [15:0]            prio;
    logic [31:0]            word;
    logic [15:0]            policer;
    logic [15:0]            counter;
    logic [AclKeyWidth-1:0] value;
    logic [AclKeyWidth-1:0] mask;
  } apl_acl_fields_t;

  // Fill the fields from the descriptor bytes
  // verilator lint_off UNUSEDSIGNAL
  // Every engine reads only the bytes of its own commands.
  function automatic apl_route_fields_t route_fields_of(
      input logic [DescriptorWidth-1:0] descriptor);
    apl_route_fields_t fields;
    fields.opcode = descriptor[7:0];
    fields.zero_lanes = descriptor[8];
    fields.vrf = descriptor[8*16+:16];
    fields.family = descriptor[8*18];
    fields.length = descriptor[8*19+:8];
    fields.address = descriptor[8*20+:32];
    fields.payload = descriptor[8*32+:AddrWidth];
    return fields;
  endfunction

  function automatic apl_ecmp_fields_t ecmp_fields_of(input logic [DescriptorWidth-1:0] descriptor);
    apl_ecmp_fields_t fields;
    fields.opcode = descriptor[7:0];
    fields.target = descriptor[8*16+:16];
    fields.flag = descriptor[8*18];
    fields.count = descriptor[8*19+:8];
    fields.word = descriptor[8*20+:32];
    fields.members = descriptor[8*32+:CreateMembers*NextHopWidth];
    return fields;
  endfunction

  function automatic apl_acl_fields_t acl_fields_of(input logic [DescriptorWidth-1:0] descriptor);
    apl_acl_fields_t fields;
    fields.opcode = descriptor[7:0];
    fields.zero_lanes = descriptor[8];
    fields.target = descriptor[8*16+:16];
    fields.prio = descriptor[8*18+:16];
    fields.word = descriptor[8*20+:32];
    fields.policer = descriptor[8*24+:16];
    fields.counter = descriptor[8*26+:16];
    fields.value = descriptor[8*32+:AclKeyWidth];
    fields.mask = descriptor[8*72+:AclKeyWidth];
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  typedef enum logic [1:0] {
    GrantOk      = 2'd0,
    GrantPending = 2'd1,
    GrantFull    = 2'd2
  } apl_grant_e;

endpackage
