// Next-hop read and ACL redirect

module apl_next_hop_read
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  apl_hop_state_t            hop,
    input  apl_acl_result_t           acl,
           apl_lookup_if.stage        slot,
           apl_epoch_if.retire_source epoch,
    output apl_merge_state_t          state
);

  typedef struct packed {
    logic                    valid;
    logic [TagWidth-1:0]     tag;
    apl_outcome_t            outcome;
    apl_acl_result_t         acl;
    logic                    next_hop_read;
    logic [NextHopWidth-1:0] next_hop;
  } pending_t;

  function automatic pending_t control_bits();
    pending_t bits = '0;
    bits.valid = 1'b1;
    return bits;
  endfunction

  localparam pending_t Control = control_bits();

  logic                                  acl_clean;
  logic                                  acl_hit;
  logic                                  acl_redirect;
  logic                                  acl_final;
  logic                                  ecc_error;
  logic               [NextHopWidth-1:0] next_hop;
  logic                                  routed;
  logic                                  next_hop_in_range;
  pending_t                              launch;
  pending_t                              arrived;
  apl_next_hop_word_t                    entry;

  // Apply the ACL action, which is the default action when no rule matched
  assign acl_clean = hop.valid && !acl.ecc_error;
  assign acl_hit = acl_clean && acl.hit;
  assign acl_redirect = acl_clean && acl.action.action == AclRedirect;
  assign acl_final = acl_clean && (acl.action.action == AclDeny || acl.action.action == AclTrap);
  assign ecc_error = hop.outcome.ecc_error || (hop.valid && acl.ecc_error);

  // Resolve the next-hop index
  assign next_hop = acl_redirect ? acl.action.redirect : hop.next_hop;
  assign routed = !hop.outcome.bad_vrf && (acl_redirect || hop.next_hop_valid);
  assign next_hop_in_range = 32'(next_hop) < NextHopDepth;

  always_comb begin
    launch = '0;
    launch.valid = hop.valid;
    launch.tag = hop.tag;
    launch.outcome = hop.outcome;
    launch.outcome.ecc_error = ecc_error;
    launch.outcome.route_miss = hop.outcome.route_miss && !acl_redirect;
    launch.outcome.group_invalid = hop.outcome.group_invalid && !acl_redirect;
    launch.outcome.next_hop_invalid = routed && !next_hop_in_range;
    launch.acl.hit = acl_hit;
    launch.acl.rule_id = acl_hit ? acl.rule_id : '0;
    launch.acl.action = acl_clean ? acl.action : '0;
    launch.next_hop_read = hop.valid && routed && next_hop_in_range && !ecc_error && !acl_final;
    launch.next_hop = next_hop;
  end

  // Drive the next-hop slot
  assign slot.read = launch.next_hop_read;
  assign slot.commit = commits(hop.token, TableNextHop);
  assign slot.addr = next_hop[NextHopAddrWidth-1:0];

  // Retire the lookup after its last table read
  assign epoch.retire = hop.valid;
  assign epoch.retire_epoch = hop.epoch;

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

  // Check the next-hop entry
  assign entry = apl_next_hop_word_t'(slot.data);

  always_comb begin
    state.valid = arrived.valid;
    state.tag = arrived.tag;
    state.outcome = arrived.outcome;
    state.outcome.ecc_error = arrived.outcome.ecc_error ||
        (arrived.next_hop_read && slot.double_error);
    state.outcome.next_hop_invalid = arrived.outcome.next_hop_invalid ||
        (arrived.next_hop_read && !slot.double_error && !entry.valid);
    state.acl = arrived.acl;
    state.next_hop = arrived.next_hop;
    state.entry = entry;
  end

endmodule
