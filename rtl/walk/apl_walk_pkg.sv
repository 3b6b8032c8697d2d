// Walk unit types

package apl_walk_pkg;

  import apl_pkg::*;

  // Nibbles the walk reads: two at the root stage, one per node stage
  localparam int unsigned WalkNibbles = Stages + 2;
  localparam int unsigned WalkKeyWidth = WalkNibbles * Stride;
  localparam int unsigned Levels = Stride;
  localparam int unsigned InternalCountWidth = $clog2(InternalBits + 1);
  localparam int unsigned ExternalCountWidth = $clog2(ExternalBits + 1);
  localparam int unsigned OffsetWidth = ResultOffsetWidth;

  // Banks of the walk, indexed by table id
  localparam int unsigned WalkTables = Stages + 3;
  localparam int unsigned RootWordWidth = $bits(apl_root_word_t);
  localparam int unsigned ShortWordWidth = $bits(apl_short_word_t);
  localparam int unsigned NodeWordWidth = $bits(apl_node_word_t);

  // Lookup state carried from stage to stage
  // The best match is carried as its node's result base and the offset into that node's results.
  // The add is left to the walk's end, to keep it off the path from a bank to the next stage.
  typedef struct packed {
    logic                      valid;
    logic [EpochWidth-1:0]     epoch;
    logic [TagWidth-1:0]       tag;
    apl_family_e               family;
    logic [WalkKeyWidth-1:0]   key;
    logic [FlowHashWidth-1:0]  flow_hash;
    logic                      bad_vrf;
    logic                      best_valid;
    logic [ResultPtrWidth-1:0] best_base;
    logic [OffsetWidth-1:0]    best_offset;
    logic                      ecc_error;
    apl_token_t                token;
  } apl_walk_context_t;

  function automatic logic [Stride-1:0] key_nibble(input logic [WalkKeyWidth-1:0] key,
                                                   input int unsigned index);
    return key[WalkKeyWidth-1-Stride*index-:Stride];
  endfunction

  function automatic int unsigned last_stage(input apl_family_e family);
    return (family == FamilyIpv4) ? Ipv4LastStage : Ipv6LastStage;
  endfunction

  function automatic int unsigned bank_address_width(input int unsigned stage);
    return width_of(NodeDepth[stage]);
  endfunction

endpackage
