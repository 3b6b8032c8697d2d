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
    apl_route_word_t            host_route;
  } pending_t;

  function automatic pending_t control_bits();
    pending_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  localparam pending_t Control = control_bits();

  apl_walk_result_t walk;
  logic             ecc_error;
  logic             routable;
  pending_t         launch;
  pending_t         arrived;

  assign walk = route.walk;

  // Classify the lookup
  assign ecc_error = walk.valid && (walk.ecc_error || host.ecc_error);
  assign routable = walk.valid && !walk.bad_vrf && !ecc_error;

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
    launch.outcome.route_miss = routable && !host.hit && !walk.route_hit;
    launch.route_read = routable && !host.hit && walk.route_hit;
    launch.host_route = host.route;
  end

  // Drive the result table slot
  assign slot.read   = launch.route_read;
  assign slot.commit = commits(route.token, TableResult);
  assign slot.addr   = walk.result_ptr;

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

  // Take the host route or the result word
  always_comb begin
    state.valid = arrived.valid;
    state.token = arrived.token;
    state.epoch = arrived.epoch;
    state.tag = arrived.tag;
    state.bucket_hash = arrived.bucket_hash;
    state.outcome = arrived.outcome;
    state.outcome.ecc_error = arrived.outcome.ecc_error || (arrived.route_read && slot.double_error);
    state.route_valid = arrived.outcome.host_hit || (arrived.route_read && !slot.double_error);
    state.route = arrived.route_read ? apl_route_word_t'(slot.data) : arrived.host_route;
  end

endmodule
