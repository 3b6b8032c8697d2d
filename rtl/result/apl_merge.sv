// Result merge

module apl_merge
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  apl_merge_state_t                        state,
    input  apl_action_e                             miss_action,
    input  logic             [NextHopDataWidth-1:0] miss_data,
    output logic                                    result_valid,
    output apl_result_t                             result
);

  apl_outcome_t outcome;
  logic         acl_deny;
  logic         acl_trap;
  apl_result_t  merged;

  assign outcome  = state.outcome;
  assign acl_deny = state.acl.action.action == AclDeny;
  assign acl_trap = state.acl.action.action == AclTrap;

  // Rank the outcomes
  always_comb begin
    merged = '0;
    merged.tag = state.tag;
    merged.acl_hit = state.acl.hit;
    merged.host_hit = outcome.host_hit;
    merged.ecmp = outcome.ecmp;
    merged.rule_id = state.acl.rule_id;
    merged.policer = state.acl.action.policer;
    merged.policer_valid = state.acl.action.policer_valid;
    merged.counter = state.acl.action.counter;
    merged.counter_valid = state.acl.action.counter_valid;

    if (outcome.ecc_error) begin
      merged = '0;
      merged.tag = state.tag;
      merged.action = ActionTrap;
      merged.reason = ReasonEcc;
    end else if (acl_deny) begin
      merged.action = ActionDrop;
      merged.reason = ReasonAclDeny;
    end else if (acl_trap) begin
      merged.action = ActionTrap;
      merged.reason = ReasonAclTrap;
    end else if (outcome.bad_vrf) begin
      merged.action = miss_action;
      merged.reason = ReasonBadVrf;
      merged.next_hop_data = miss_data;
    end else if (outcome.route_miss) begin
      merged.action = miss_action;
      merged.reason = ReasonRouteMiss;
      merged.next_hop_data = miss_data;
    end else if (outcome.group_invalid) begin
      merged.action = miss_action;
      merged.reason = ReasonGroupInvalid;
      merged.next_hop_data = miss_data;
    end else if (outcome.next_hop_invalid) begin
      merged.action = miss_action;
      merged.reason = ReasonNextHopInvalid;
      merged.next_hop = state.next_hop;
      merged.next_hop_data = miss_data;
    end else begin
      merged.action = state.entry.action;
      merged.reason = ReasonNextHop;
      merged.next_hop = state.next_hop;
      merged.next_hop_data = state.entry.data;
    end
  end

  // Register the result for the output FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= state.valid;
    end
  end

  always_ff @(posedge clk) begin
    result <= merged;
  end

endmodule
