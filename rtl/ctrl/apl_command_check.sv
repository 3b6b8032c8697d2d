// Command decode and field checks

module apl_command_check
  import apl_pkg::*;
(
    input  logic [DescriptorWidth-1:0] descriptor,
    output logic [  EngineIdWidth-1:0] engine,
    output logic                       fence,
    output logic                       bad
);

  localparam int unsigned FieldLimit = 32;
  localparam int unsigned GroupMembers = 48;
  localparam int unsigned PolicerLimit = 4096;
  localparam int unsigned CounterLimit = 16384;
  localparam int unsigned RangeFields = 2;
  localparam int unsigned HostStashDepth = 8;
  localparam int unsigned Ipv4Length = 32;
  localparam int unsigned Ipv6Length = 128;
  localparam int unsigned AclBucketLanes = MaintLanes;
  localparam int unsigned HostLanes = 5;
  localparam int unsigned OverflowLanes = MaintLanes / AclSlots;
  localparam int unsigned StashLanes = 2;
  localparam int unsigned AnchorLanes = ($bits(apl_anchor_bucket_word_t) + LaneBits - 1) / LaneBits;
  localparam int unsigned AclActions = 4;
  localparam int unsigned NextHopActions = 3;
  localparam logic [7:0] AclRedirectValue = 8'd2;
  localparam int unsigned AclBucketTables = 2 * AclGroups;

  typedef logic [FieldLimit-1:0] field_t;

  // Table properties by id, for audits
  function automatic logic table_present(input logic [7:0] table_id);
    if (table_id <= 8'(TableRule)) return 1'b1;
    if (table_id >= 8'(TableAclBucket0) && table_id < 8'(TableAclBucket0) + 8'(AclBucketTables)) begin
      return 1'b1;
    end
    if (ExtensionPresent && table_id >= 8'(TableAnchorWay0) && table_id <= 8'(TableExt16)) begin
      return 1'b1;
    end
    return table_id >= 8'(TableSrcRange) && table_id <= 8'(TableHostStash);
  endfunction

  function automatic field_t table_depth(input logic [7:0] table_id);
    for (int unsigned stage = 1; stage <= Stages; stage++) begin
      if (table_id == 8'(node_table(stage))) return field_t'(NodeDepth[stage]);
    end
    if (table_id >= 8'(TableAclBucket0) && table_id <= 8'(TableAclBucket15)) begin
      return field_t'(AclBuckets);
    end
    if (table_id >= 8'(TableExt2) && table_id <= 8'(TableExt16)) return field_t'(ExtDepth);
    case (table_id)
      8'(TableRoot): return field_t'(RootDepth);
      8'(TableShortA): return field_t'(ShortADepth);
      8'(TableShortB): return field_t'(ShortBDepth);
      8'(TableResult): return field_t'(ResultDepth);
      8'(TableHostWay0), 8'(TableHostWay1): return field_t'(HostBuckets);
      8'(TableGroup): return field_t'(EcmpGroups);
      8'(TableBucket): return field_t'(PoolWords);
      8'(TableNextHop): return field_t'(NextHopDepth);
      8'(TableRule): return field_t'(AclRules);
      8'(TableSrcRange), 8'(TableDstRange): return field_t'(RangeEntries);
      8'(TableOverflow): return field_t'(AclOverflow);
      8'(TableHostStash): return field_t'(HostStashDepth);
      8'(TableAnchorWay0), 8'(TableAnchorWay1): return field_t'(AnchorBuckets);
      8'(TableAnchorStash): return field_t'(AnchorStashEntries);
      default: return '0;
    endcase
  endfunction

  function automatic logic [7:0] table_lanes(input logic [7:0] table_id);
    if (table_id >= 8'(TableAclBucket0) && table_id <= 8'(TableAclBucket15)) begin
      return 8'(AclBucketLanes);
    end
    case (table_id)
      8'(TableHostWay0), 8'(TableHostWay1): return 8'(HostLanes);
      8'(TableOverflow): return 8'(OverflowLanes);
      8'(TableHostStash), 8'(TableAnchorStash): return 8'(StashLanes);
      8'(TableAnchorWay0), 8'(TableAnchorWay1): return 8'(AnchorLanes);
      default: return 8'd1;
    endcase
  endfunction

  function automatic logic [EngineIdWidth-1:0] table_owner(input logic [7:0] table_id);
    if (table_id >= 8'(TableGroup) && table_id <= 8'(TableNextHop)) return EngineEcmp;
    if (table_id >= 8'(TableRule) && table_id <= 8'(TableOverflow)) return EngineAcl;
    return EngineRoute;
  endfunction

  function automatic logic flop_table(input logic [7:0] table_id);
    return (table_id >= 8'(TableSrcRange) && table_id <= 8'(TableHostStash)) ||
        table_id == 8'(TableAnchorStash);
  endfunction

  // Read descriptor fields by byte offset
  function automatic field_t byte_at(input int unsigned offset);
    return field_t'(descriptor[8*offset+:8]);
  endfunction

  function automatic field_t half_at(input int unsigned offset);
    return field_t'(descriptor[8*offset+:16]);
  endfunction

  function automatic field_t word_at(input int unsigned offset);
    return field_t'(descriptor[8*offset+:32]);
  endfunction

  logic [7:0] opcode;
  logic [7:0] audit_table;
  logic route_bad;
  logic route_index_bad;
  logic next_hop_bad;
  logic group_bad;
  logic create_bad;
  logic member_bad;
  logic swap_bad;
  logic rule_bad;
  logic insert_bad;
  logic pattern_bad;
  logic range_field_bad;
  logic range_entry_bad;
  logic audit_bad;
  logic [GroupMembers-1:0] create_member_bad;

  assign opcode = descriptor[7:0];
  assign audit_table = descriptor[8*16+:8];

  // Check route fields
  always_comb begin
    route_bad = half_at(16) >= field_t'(VrfCount);
    if (descriptor[8*18]) route_bad |= byte_at(19) > field_t'(Ipv6Length);
    else route_bad |= byte_at(19) > field_t'(Ipv4Length);
    if (descriptor[8*22]) route_index_bad = half_at(20) >= field_t'(EcmpGroups);
    else route_index_bad = half_at(20) >= field_t'(NextHopDepth);
  end

  // Check next-hop and ECMP fields
  assign next_hop_bad = half_at(
      16
  ) >= field_t'(NextHopDepth) || byte_at(
      19
  ) >= field_t'(NextHopActions);
  assign group_bad = half_at(16) >= field_t'(EcmpGroups);
  assign member_bad = group_bad || half_at(20) >= field_t'(NextHopDepth);
  assign swap_bad = member_bad || half_at(22) >= field_t'(NextHopDepth);

  // Duplicate members are left to the ECMP manager, which reads them one at a time.
  always_comb begin
    for (int member = 0; member < GroupMembers; member++) begin
      create_member_bad[member] = byte_at(19) > field_t'(member) &&
          half_at(32 + 2 * member) >= field_t'(NextHopDepth);
    end
  end

  assign create_bad = group_bad || (descriptor[8*18] && EcmpMaxBuckets <= 64) || byte_at(
      19
  ) == '0 || byte_at(
      19
  ) > field_t'(GroupMembers) || |create_member_bad;

  // Check ACL fields
  assign rule_bad = half_at(16) >= field_t'(AclRules);
  assign insert_bad = rule_bad || byte_at(
      20
  ) >= field_t'(AclActions) || (byte_at(
      20
  ) == field_t'(AclRedirectValue) && half_at(
      22
  ) >= field_t'(NextHopDepth)) || half_at(
      24
  ) >= field_t'(PolicerLimit) || half_at(
      26
  ) >= field_t'(CounterLimit);
  assign pattern_bad = byte_at(16) >= field_t'(AclGroups);
  assign range_field_bad = byte_at(16) >= field_t'(RangeFields);
  assign range_entry_bad = byte_at(17) >= field_t'(RangeEntries);

  // Check audit fields
  assign audit_bad = !table_present(
      audit_table
  ) || word_at(
      20
  ) >= table_depth(
      audit_table
  ) || descriptor[8*17+:8] >= table_lanes(
      audit_table
  );

  // Route the opcode to its engine
  always_comb begin
    engine = EngineDispatcher;
    fence  = 1'b0;
    bad    = 1'b0;
    case (opcode)
      8'(OpNop): ;
      8'(OpFence): fence = 1'b1;
      8'(OpRouteInsert), 8'(OpRouteReplace): begin
        engine = EngineRoute;
        bad = route_bad || route_index_bad;
      end
      8'(OpRouteDelete): begin
        engine = EngineRoute;
        bad = route_bad;
      end
      8'(OpNextHopWrite): begin
        engine = EngineEcmp;
        bad = next_hop_bad;
      end
      8'(OpGroupCreate): begin
        engine = EngineEcmp;
        bad = create_bad;
      end
      8'(OpGroupDelete): begin
        engine = EngineEcmp;
        bad = group_bad;
      end
      8'(OpMemberAdd), 8'(OpMemberRemove): begin
        engine = EngineEcmp;
        bad = member_bad;
      end
      8'(OpMemberSwap): begin
        engine = EngineEcmp;
        bad = swap_bad;
      end
      8'(OpRuleInsert): begin
        engine = EngineAcl;
        bad = insert_bad;
      end
      8'(OpRuleDelete): begin
        engine = EngineAcl;
        bad = rule_bad;
      end
      8'(OpGroupPattern): begin
        engine = EngineAcl;
        bad = pattern_bad;
      end
      8'(OpRangeWrite): begin
        engine = EngineAcl;
        bad = range_field_bad || range_entry_bad;
      end
      8'(OpRangeSwap): begin
        engine = EngineAcl;
        bad = range_field_bad;
      end
      8'(OpAuditRead): begin
        engine = table_owner(audit_table);
        bad = audit_bad;
      end
      8'(OpAuditWrite), 8'(OpAuditRepair): begin
        engine = table_owner(audit_table);
        bad = audit_bad || flop_table(audit_table);
      end
      default: bad = 1'b1;
    endcase

    // Keep failed commands with the dispatcher
    if (bad) engine = EngineDispatcher;
  end

endmodule
