// ACL update engine package

package apl_acl_engine_pkg;

  import apl_pkg::*;

  // Widths and limits
  localparam int unsigned MaxMoves = 8;
  localparam int unsigned GroupSelWidth = width_of(AclGroups);
  localparam int unsigned MoveWidth = $clog2(MaxMoves + 1);
  localparam int unsigned BucketWidth = width_of(AclBuckets);
  localparam int unsigned SlotWidth = $clog2(AclSlots);
  localparam int unsigned OverflowIndexWidth = width_of(AclOverflow);
  localparam int unsigned SlotAddrWidth = BucketWidth > OverflowIndexWidth ? BucketWidth :
      OverflowIndexWidth;
  localparam int unsigned BankIndexWidth = $clog2(2 * AclGroups + 1);
  localparam int unsigned RuleAddrWidth = width_of(AclRules);
  localparam int unsigned SlotWordWidth = $bits(apl_acl_slot_t);
  localparam int unsigned RuleWordWidth = $bits(apl_rule_word_t);
  localparam logic [BankIndexWidth-1:0] OverflowBank = BankIndexWidth'(2 * AclGroups);

  // Command steps
  typedef enum logic [4:0] {
    StateIdle,
    StateDecode,
    StateRelease,
    StateRuleRead,
    StateRuleWait,
    StateGroupNext,
    StateGroupHash,
    StatePlan,
    StatePlanWait,
    StateMove,
    StateOverflow,
    StateSlotRead,
    StateSlotWait,
    StateDeleteRule,
    StateAuditRead,
    StateAuditWait,
    StateAuditDecide,
    StateStage,
    StateSettle,
    StateFree,
    StateCommit,
    StateCommitWait
  } apl_acl_engine_state_e;

  // Control state
  typedef struct packed {
    apl_acl_engine_state_e state;
    apl_status_e           status;
    apl_ecc_e              ecc;
    apl_table_t            table_id;
    logic                  unlinks;
    logic                  chain_pass;
    logic [2:0]            group;
    logic [3:0]            cursor;
    logic                  overflow;
    logic                  slot_match;
    logic                  stage_open;
    logic [SlotWidth-1:0]  slice;
    logic [SlotWidth-1:0]  zero_left;
    apl_rule_location_t    location;
  } apl_acl_engine_control_t;

  // Words and addresses of the command
  typedef struct packed {
    apl_acl_slot_t             slot;
    apl_rule_word_t            rule_word;
    logic [BankIndexWidth-1:0] stage_bank;
    logic [SlotAddrWidth-1:0]  stage_addr;
    logic [AclKeyWidth-1:0]    group_pattern;
    logic [AclGroups-1:0]      eligible;
    logic [BucketWidth-1:0]    home0;
    logic [BucketWidth-1:0]    home1;
    logic [127:0]              reply_data;
    apl_ecc_e [MaintLanes-1:0] lane_ecc;
  } apl_acl_engine_path_t;

endpackage
