// Route result read

module apl_route_read
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           apl_route_if.sink   route,
    input  apl_host_result_t   host,
           apl_lookup_if.stage slot,
    output apl_route_state_t   state
);

  typedef struct packed {
    logic                       valid;
    apl_token_t                 token;
    logic [EpochWidth-1:0]      epoch;
    logic [TagWidth-1:0]        tag;
    logic [BucketHashWidth-1:0] bucket_hash;
    apl_outcome_t               outcome;
    logic                       route_read;
    logic                       held;
    apl_route_word_t            held_route;
  } pending_t;

  function automatic pending_t control_bits();
    pending_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  localparam pending_t Control = control_bits();

  apl_walk_result_t walk;
  apl_ext_result_t  ext;
  logic             ecc_error;
  logic             routable;
  logic             route_held;
  pending_t         launch;
  pending_t         arrived;

  assign walk = route.walk;
  assign ext = route.ext;

  // Classify the lookup
  // A host hit beats the extension, whose inline route or trie pointer beats the walk.
  assign ecc_error = walk.valid && (walk.ecc_error || ext.ecc_error || host.ecc_error);
  assign routable = walk.valid && !walk.bad_vrf && !ecc_error;
  assign route_held = host.hit || ext.inline_hit;

  always_comb begin
    launch = '0;
    launch.valid = walk.valid;
    launch.token = route.token;
    launch.epoch = walk.epoch;
    launch.tag = walk.tag;
    launch.bucket_hash = walk.flow_hash[BucketHashWidth-1:0];
    launch.outcome.ecc_error = ecc_error;
    launch.outcome.bad_vrf = walk.valid && walk.bad_vrf;
    launch.outcome.host_hit = routable && host.hit;
    launch.outcome.route_miss = routable && !route_held && !ext.trie_hit && !walk.route_hit;
    launch.route_read = routable && !route_held && (ext.trie_hit || walk.route_hit);
    launch.held = routable && route_held;
    launch.held_route = host.hit ? host.route : ext.route;
  end

  // Drive the result table slot
  assign slot.read = launch.route_read;
  assign slot.commit = commits(route.token, TableResult);
  assign slot.addr   = ext.trie_hit ? ext.result_base + ResultPtrWidth'(ext.result_offset) :
      walk.result_ptr;

  // Hold the lookup while the bank reads
  apl_step_delay #(
      .state_t(pending_t),
      .CYCLES (BankReadLatency),
      .CONTROL(Control)
  ) u_read_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (launch),
      .out_state(arrived)
  );

  // Take the held route or the result word
  always_comb begin
    state.valid = arrived.valid;
    state.token = arrived.token;
    state.epoch = arrived.epoch;
    state.tag = arrived.tag;
    state.bucket_hash = arrived.bucket_hash;
    state.outcome = arrived.outcome;
    state.outcome.ecc_error = arrived.outcome.ecc_error || (arrived.route_read && slot.double_error);
    state.route_valid = arrived.held || (arrived.route_read && !slot.double_error);
    state.route = arrived.route_read ? apl_route_word_t'(slot.data) : arrived.held_route;
  end

endmodule
