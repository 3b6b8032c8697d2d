// Result stage types

package apl_result_pkg;

  import apl_pkg::*;

  // Flow hash bits that pick a bucket in a group of 64 or 256, and the lane within a pool word
  localparam int unsigned NarrowHashWidth = 6;
  localparam int unsigned BucketHashWidth = 8;
  localparam int unsigned LaneWidth = $clog2(BucketsPerWord);
  localparam int unsigned WordOffsetWidth = BucketHashWidth - LaneWidth;
  localparam int unsigned NextHopAddrWidth = width_of(NextHopDepth);

  // Bank words
  localparam int unsigned RouteWordWidth = $bits(apl_route_word_t);
  localparam int unsigned GroupWordWidth = $bits(apl_group_word_t);
  localparam int unsigned BucketWordWidth = $bits(apl_bucket_word_t);
  localparam int unsigned NextHopWordWidth = $bits(apl_next_hop_word_t);

  // Findings gathered on the way to the merge
  typedef struct packed {
    logic ecc_error;
    logic bad_vrf;
    logic route_miss;
    logic group_invalid;
    logic next_hop_invalid;
    logic host_hit;
    logic ecmp;
  } apl_outcome_t;

  // Lookup with its route word, in the group read cycle
  typedef struct packed {
    logic                       valid;
    apl_token_t                 token;
    logic [EpochWidth-1:0]      epoch;
    logic [TagWidth-1:0]        tag;
    logic [BucketHashWidth-1:0] bucket_hash;
    apl_outcome_t               outcome;
    logic                       route_valid;
    apl_route_word_t            route;
  } apl_route_state_t;

  // Lookup with its next-hop index, in the next-hop read cycle
  typedef struct packed {
    logic                    valid;
    apl_token_t              token;
    logic [EpochWidth-1:0]   epoch;
    logic [TagWidth-1:0]     tag;
    apl_outcome_t            outcome;
    logic                    next_hop_valid;
    logic [NextHopWidth-1:0] next_hop;
  } apl_hop_state_t;

  // Lookup with everything the merge needs, in the merge cycle
  typedef struct packed {
    logic                    valid;
    logic [TagWidth-1:0]     tag;
    apl_outcome_t            outcome;
    apl_acl_result_t         acl;
    logic [NextHopWidth-1:0] next_hop;
    apl_next_hop_word_t      entry;
  } apl_merge_state_t;

  // verilator lint_off UNUSEDSIGNAL
  // The epoch_advance bit is for the front end only.
  function automatic logic commits(input apl_token_t token, input apl_table_t table_id);
    return token.valid && token.table_id == table_id;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
