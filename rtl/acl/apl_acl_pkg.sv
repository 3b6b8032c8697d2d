// ACL lookup package

package apl_acl_pkg;

  import apl_pkg::*;

  // Schedule, in cycles after the intake register
  localparam int unsigned AclKeyCycle = KeyCycle;
  localparam int unsigned AclRuleReadCycle = NextHopReadCycle - BankReadLatency;
  localparam int unsigned AclPriorityCycles = 6;
  localparam int unsigned AclOverflowCycle = AclRuleReadCycle - AclPriorityCycles - 1;
  localparam int unsigned AclBucketReadCycle = AclOverflowCycle - 1;
  localparam int unsigned AclHashCycle = AclBucketReadCycle - 1;

  // Table widths
  localparam int unsigned AclTables = 2 * AclGroups;
  localparam int unsigned AclBanks = AclTables + 1;
  localparam int unsigned AclBucketAddrWidth = width_of(AclBuckets);
  localparam int unsigned AclRuleAddrWidth = width_of(AclRules);
  localparam int unsigned AclOverflowAddrWidth = width_of(AclOverflow);
  localparam int unsigned AclCandidates = AclTables * AclSlots + AclOverflow;

  // One matching slot, ordered by priority and then rule ID as one number
  typedef struct packed {
    logic                    valid;
    logic [AclPrioWidth-1:0] prio;
    logic [RuleIdWidth-1:0]  rule_id;
  } apl_acl_candidate_t;

  // One maintenance answer on the slot port's answer chain
  typedef struct packed {
    logic                      valid;
    apl_maint_op_e             op;
    logic [MaintTagWidth-1:0]  tag;
    apl_acl_slot_t             data;
    apl_ecc_e                  ecc;
    apl_ecc_e [MaintLanes-1:0] lane_ecc;
  } apl_acl_answer_t;

  function automatic apl_table_t bucket_table(input int unsigned group,
                                              input int unsigned table_sel);
    return TableAclBucket0 + apl_table_t'(2 * group + table_sel);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // A token's epoch advance belongs to the front end, so only its table matters here.
  function automatic logic commits(input apl_token_t token, input apl_table_t table_id);
    return token.valid && token.table_id == table_id;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Pick the better of two candidates, the lower one on equal keys
  function automatic apl_acl_candidate_t better(input apl_acl_candidate_t low,
                                                input apl_acl_candidate_t high);
    if (!high.valid) return low;
    if (!low.valid) return high;
    return ({high.prio, high.rule_id} < {low.prio, low.rule_id}) ? high : low;
  endfunction

endpackage
