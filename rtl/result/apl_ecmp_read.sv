// ECMP group and bucket reads

module apl_ecmp_read
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  apl_route_state_t   route,
           apl_lookup_if.stage group_slot,
           apl_lookup_if.stage bucket_slot,
    output apl_hop_state_t     hop
);

  typedef struct packed {
    logic                       valid;
    apl_token_t                 token;
    logic [EpochWidth-1:0]      epoch;
    logic [TagWidth-1:0]        tag;
    logic [BucketHashWidth-1:0] bucket_hash;
    apl_outcome_t               outcome;
    logic                       group_read;
    logic                       next_hop_valid;
    logic [NextHopWidth-1:0]    next_hop;
  } group_pending_t;

  typedef struct packed {
    logic                    valid;
    apl_token_t              token;
    logic [EpochWidth-1:0]   epoch;
    logic [TagWidth-1:0]     tag;
    logic [LaneWidth-1:0]    lane;
    apl_outcome_t            outcome;
    logic                    bucket_read;
    logic                    next_hop_valid;
    logic [NextHopWidth-1:0] next_hop;
  } bucket_pending_t;

  function automatic group_pending_t group_control();
    group_pending_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  function automatic bucket_pending_t bucket_control();
    bucket_pending_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  localparam group_pending_t GroupControl = group_control();
  localparam bucket_pending_t BucketControl = bucket_control();

  logic                                   is_group;
  logic                                   group_in_range;
  group_pending_t                         group_launch;
  group_pending_t                         group_arrived;
  apl_group_word_t                        descriptor;
  logic                                   descriptor_error;
  logic                                   group_usable;
  logic             [WordOffsetWidth-1:0] word_offset;
  bucket_pending_t                        bucket_launch;
  bucket_pending_t                        bucket_arrived;
  apl_bucket_word_t                       bucket_word;

  // Check the group index
  assign is_group = route.route_valid && route.route.kind == RouteGroup;
  assign group_in_range = 32'(route.route.index) < EcmpGroups;

  always_comb begin
    group_launch = '0;
    group_launch.valid = route.valid;
    group_launch.token = route.token;
    group_launch.epoch = route.epoch;
    group_launch.tag = route.tag;
    group_launch.bucket_hash = route.bucket_hash;
    group_launch.outcome = route.outcome;
    group_launch.outcome.ecmp = is_group;
    group_launch.outcome.group_invalid = is_group && !group_in_range;
    group_launch.group_read = is_group && group_in_range;
    group_launch.next_hop_valid = route.route_valid && route.route.kind == RouteNextHop;
    group_launch.next_hop = route.route.index;
  end

  // Drive the group descriptor slot
  assign group_slot.read   = group_launch.group_read;
  assign group_slot.commit = commits(route.token, TableGroup);
  assign group_slot.addr   = route.route.index[GroupWidth-1:0];

  // Hold the lookup while the descriptor is read
  apl_step_delay #(
      .state_t(group_pending_t),
      .CYCLES (BankReadLatency),
      .CONTROL(GroupControl)
  ) u_group_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (group_launch),
      .out_state(group_arrived)
  );

  // Check the descriptor
  assign descriptor = apl_group_word_t'(group_slot.data);
  assign descriptor_error = group_arrived.group_read && group_slot.double_error;
  assign group_usable = group_arrived.group_read && !group_slot.double_error &&
      descriptor.valid && descriptor.members != '0;

  // Pick the pool word from six hash bits in a narrow group and eight in a wide one
  assign word_offset = descriptor.wide ? group_arrived.bucket_hash[BucketHashWidth-1:LaneWidth] :
      WordOffsetWidth'(group_arrived.bucket_hash[NarrowHashWidth-1:LaneWidth]);

  always_comb begin
    bucket_launch = '0;
    bucket_launch.valid = group_arrived.valid;
    bucket_launch.token = group_arrived.token;
    bucket_launch.epoch = group_arrived.epoch;
    bucket_launch.tag = group_arrived.tag;
    bucket_launch.lane = group_arrived.bucket_hash[LaneWidth-1:0];
    bucket_launch.outcome = group_arrived.outcome;
    bucket_launch.outcome.ecc_error = group_arrived.outcome.ecc_error || descriptor_error;
    bucket_launch.outcome.group_invalid = group_arrived.outcome.group_invalid ||
        (group_arrived.group_read && !descriptor_error && !group_usable);
    bucket_launch.bucket_read = group_usable;
    bucket_launch.next_hop_valid = group_arrived.next_hop_valid;
    bucket_launch.next_hop = group_arrived.next_hop;
  end

  // Drive the bucket pool slot
  assign bucket_slot.read   = bucket_launch.bucket_read;
  assign bucket_slot.commit = commits(group_arrived.token, TableBucket);
  assign bucket_slot.addr   = descriptor.bucket_base + PoolPtrWidth'(word_offset);

  // Hold the lookup while the bucket word is read
  apl_step_delay #(
      .state_t(bucket_pending_t),
      .CYCLES (BankReadLatency),
      .CONTROL(BucketControl)
  ) u_bucket_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (bucket_launch),
      .out_state(bucket_arrived)
  );

  // Select the bucket lane
  assign bucket_word = apl_bucket_word_t'(bucket_slot.data);

  always_comb begin
    hop.valid = bucket_arrived.valid;
    hop.token = bucket_arrived.token;
    hop.epoch = bucket_arrived.epoch;
    hop.tag = bucket_arrived.tag;
    hop.outcome = bucket_arrived.outcome;
    hop.outcome.ecc_error = bucket_arrived.outcome.ecc_error ||
        (bucket_arrived.bucket_read && bucket_slot.double_error);
    hop.next_hop_valid = bucket_arrived.next_hop_valid ||
        (bucket_arrived.bucket_read && !bucket_slot.double_error);
    hop.next_hop = bucket_arrived.bucket_read ? bucket_word[bucket_arrived.lane] :
        bucket_arrived.next_hop;
  end

endmodule
