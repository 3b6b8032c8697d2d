// ECMP manager types

package apl_ecmp_pkg;

  import apl_pkg::*;

  // Group geometry
  localparam int unsigned NarrowBuckets = 64;
  localparam int unsigned WideBuckets = 256;
  localparam bit WideGroups = EcmpMaxBuckets == WideBuckets;
  localparam int unsigned BucketIndexWidth = $clog2(EcmpMaxBuckets);
  localparam int unsigned BucketLaneWidth = $clog2(BucketsPerWord);
  localparam int unsigned MapWords = EcmpMaxBuckets / BucketsPerWord;
  localparam int unsigned NarrowWords = NarrowBuckets / BucketsPerWord;
  localparam int unsigned MapWordWidth = $clog2(MapWords);
  localparam int unsigned MapCountWidth = $clog2(MapWords + 1);
  localparam logic [SizeClassWidth-1:0] NarrowClass = 3'd3;
  localparam logic [SizeClassWidth-1:0] WideClass = 3'd5;

  // Create descriptor
  localparam int unsigned CreateIndexWidth = $clog2(CreateMembers);
  localparam int unsigned CreateSlots = 2 ** CreateIndexWidth;
  localparam int unsigned CountFieldWidth = 8;

  // Bank words
  localparam int unsigned GroupWordWidth = $bits(apl_group_word_t);
  localparam int unsigned BucketWordWidth = $bits(apl_bucket_word_t);
  localparam int unsigned NextHopWordWidth = $bits(apl_next_hop_word_t);
  localparam int unsigned NextHopAddrWidth = width_of(NextHopDepth);
  localparam int unsigned StageDataWidth = BucketWordWidth;

  // Widest address of the three tables
  function automatic int unsigned widest(input int unsigned first, input int unsigned second,
                                         input int unsigned third);
    int unsigned result = first;
    if (second > result) result = second;
    if (third > result) result = third;
    return result;
  endfunction

  localparam int unsigned MaintAddrWidth = widest(GroupWidth, PoolPtrWidth, NextHopAddrWidth);

  // Maintenance ports of the manager
  typedef enum logic [1:0] {
    PortGroup,
    PortBucket,
    PortNextHop
  } apl_ecmp_port_e;

  // Passes over the bucket map
  typedef enum logic [2:0] {
    PassMembers = 3'd0,
    PassCount   = 3'd1,
    PassCreate  = 3'd2,
    PassSwap    = 3'd3,
    PassAdd     = 3'd4,
    PassRemove  = 3'd5
  } apl_pass_e;

  // Buckets a new member takes from a group of m members, floor(buckets / (m + 1)), by m
  typedef logic [EcmpMaxBuckets-1:0][MemberCountWidth-1:0] apl_share_table_t;

  function automatic apl_share_table_t share_table(input int unsigned buckets);
    apl_share_table_t shares = '0;
    for (int unsigned members = 0; members < EcmpMaxBuckets; members++) begin
      shares[members] = MemberCountWidth'(buckets / (members + 1));
    end
    return shares;
  endfunction

  localparam apl_share_table_t NarrowShares = share_table(NarrowBuckets);
  localparam apl_share_table_t WideShares = share_table(WideBuckets);

endpackage
