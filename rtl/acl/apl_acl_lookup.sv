// ACL lookup

module apl_acl_lookup
  import apl_pkg::*;
  import apl_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Key from the front end in cycle 2
    input logic         key_valid,
    input apl_acl_key_t key,
    input apl_token_t   token,

    // Result in the next-hop read cycle
    input apl_acl_action_t       default_action,
          apl_side_if.acl_source side,

    // Table maintenance, the bucket tables and overflow array behind the slot port
    apl_acl_slot_if.bank slot,
    apl_maint_if.bank    rule_maint,

    input logic                   pattern_write_valid,
    input logic [            2:0] pattern_write_group,
    input logic [AclKeyWidth-1:0] pattern_write_value,

    // Protection
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         init_done,
    output apl_bank_error_t     [          AclBanks-1:0] error
);

  // The delay RAM is written in the key cycle and read out in the cycle before the hash.
  localparam int unsigned KeyRamCycles = AclHashCycle - 1 - AclKeyCycle;
  localparam int unsigned KeyDelayDepth = 2 ** $clog2(KeyRamCycles);
  localparam int unsigned KeyPointerWidth = $clog2(KeyDelayDepth);
  localparam int unsigned RuleWordWidth = $bits(apl_rule_word_t);

  typedef struct packed {
    logic       valid;
    apl_token_t token;
  } pass_t;

  typedef struct packed {
    logic       valid;
    logic       ecc_error;
    apl_token_t token;
  } resolve_t;

  typedef struct packed {
    logic                   valid;
    logic                   hit;
    logic [RuleIdWidth-1:0] rule_id;
    logic                   ecc_error;
  } action_t;

  function automatic pass_t pass_control();
    pass_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  function automatic resolve_t resolve_control();
    resolve_t bits = '0;
    bits.valid = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  function automatic action_t action_control();
    action_t bits = '0;
    bits.valid = 1'b1;
    return bits;
  endfunction

  pass_t                                                  entry_pass;
  pass_t                                                  read_pass;
  pass_t                                                  compare_pass;
  pass_t                                                  candidate_pass;
  resolve_t                                               resolve_in;
  resolve_t                                               resolve_out;
  action_t                                                action_in;
  action_t                                                action_out;

  logic               [KeyPointerWidth-1:0]               key_pointer;
  logic               [    AclKeyWidth-1:0]               key_delayed;
  logic               [    AclKeyWidth-1:0]               hash_key;
  logic               [    AclKeyWidth-1:0]               read_key;
  logic               [    AclKeyWidth-1:0]               compare_key;

  apl_acl_candidate_t [      AclTables-1:0][AclSlots-1:0] bucket_candidates;
  apl_acl_candidate_t [    AclOverflow-1:0]               overflow_candidates;
  apl_acl_candidate_t [  AclCandidates-1:0]               candidates;
  logic                                                   winner_valid;
  logic               [    RuleIdWidth-1:0]               winner_rule_id;
  logic               [      AclGroups-1:0]               group_ecc;
  logic               [      AclTables-1:0]               bucket_init_done;
  logic               [      AclTables-1:0]               bucket_commit;
  logic               [      AclTables-1:0]               bucket_reserve_in;
  logic               [      AclTables-1:0]               bucket_reserve;
  logic               [  AclCandidates-1:0]               candidate_valid;
  logic                                                   candidate_seen;
  logic                                                   rule_reserve_in;
  logic                                                   rule_init_done;
  logic                                                   overflow_init_done;
  // verilator lint_off UNUSEDSIGNAL
  // Lookups take the action alone, and the location and valid bits are the engine's.
  apl_rule_word_t                                         rule_word;
  // verilator lint_on UNUSEDSIGNAL

  apl_acl_answer_t                                        overflow_answer;
  apl_acl_answer_t    [      AclGroups-1:0]               group_answer_in;
  apl_acl_answer_t    [      AclGroups-1:0]               group_answer_out;
  apl_acl_answer_t                                        slot_answer;

  apl_inject_if unit_inject[AclGroups+1] ();

  apl_maint_if #(
      .ADDR_W(AclBucketAddrWidth),
      .DATA_W($bits(apl_acl_slot_t)),
      .SLICES(AclSlots)
  ) bucket_maint[AclTables] ();

  apl_maint_if #(
      .ADDR_W(AclOverflowAddrWidth),
      .DATA_W($bits(apl_acl_slot_t))
  ) overflow_maint ();

  apl_lookup_if #(
      .ADDR_W(AclRuleAddrWidth),
      .DATA_W(RuleWordWidth)
  ) rule_slot ();

  // Carry the lookup and token to the bucket read
  assign entry_pass = '{valid: key_valid, token: token};

  apl_step_delay #(
      .state_t(pass_t),
      .CYCLES (AclBucketReadCycle - AclKeyCycle),
      .CONTROL(pass_control())
  ) u_read_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (entry_pass),
      .out_state(read_pass)
  );

  // Reserve each bucket table a cycle ahead of its read or commit
  for (genvar bank = 0; bank < AclTables; bank++) begin : gen_bucket_reserve
    assign bucket_reserve_in[bank] = key_valid || commits(
        token, TableAclBucket0 + apl_table_t'(bank)
    );
  end

  apl_step_delay #(
      .state_t(logic [AclTables-1:0]),
      .CYCLES (AclBucketReadCycle - AclKeyCycle - 1),
      .CONTROL('1)
  ) u_bucket_reserve_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (bucket_reserve_in),
      .out_state(bucket_reserve)
  );

  apl_step_delay #(
      .state_t(pass_t),
      .CYCLES (AclOverflowCycle - AclBucketReadCycle),
      .CONTROL(pass_control())
  ) u_compare_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (read_pass),
      .out_state(compare_pass)
  );

  // Delay the key in a register file
  // Only the lookup valid bits qualify it, so its random contents after reset are harmless.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_pointer <= '0;
    end else begin
      key_pointer <= key_pointer + 1'b1;
    end
  end

  apl_ram_1r1w #(
      .DEPTH(KeyDelayDepth),
      .WIDTH(AclKeyWidth)
  ) u_key_delay (
      .clk  (clk),
      .we   (key_valid),
      .waddr(key_pointer),
      .wdata(key),
      .re   (1'b1),
      .raddr(key_pointer - KeyPointerWidth'(KeyRamCycles - 1)),
      .rdata(key_delayed)
  );

  always_ff @(posedge clk) begin
    hash_key    <= key_delayed;
    read_key    <= hash_key;
    compare_key <= read_key;
  end

  // Probe every group
  // A token names one table, so at most one bucket table commits in a cycle.
  for (genvar bank = 0; bank < AclTables; bank++) begin : gen_bucket_commit
    assign bucket_commit[bank] = commits(read_pass.token, TableAclBucket0 + apl_table_t'(bank));
  end

  for (genvar group = 0; group < AclGroups; group++) begin : gen_group
    apl_acl_group #(
        .GROUP(group)
    ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .pattern_write    (pattern_write_valid && 32'(pattern_write_group) == group),
        .pattern_value    (pattern_write_value),
        .read             (read_pass.valid),
        .commit           (bucket_commit[2*group+:2]),
        .reserve          (bucket_reserve[2*group+:2]),
        .hash_key         (hash_key),
        .compare_key      (compare_key),
        .table0_candidates(bucket_candidates[2*group]),
        .table1_candidates(bucket_candidates[2*group+1]),
        .ecc_error        (group_ecc[group]),
        .table0_maint     (bucket_maint[2*group]),
        .table1_maint     (bucket_maint[2*group+1]),
        .answer_in        (group_answer_in[group]),
        .answer_out       (group_answer_out[group]),
        .inject           (unit_inject[group+1]),
        .scrub_interval   (scrub_interval),
        .init_done        (bucket_init_done[2*group+:2]),
        .error            (error[2*group+1+:2])
    );
  end

  // Compare the overflow array
  apl_acl_overflow u_overflow (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup      (compare_pass.valid),
      .commit_early(commits(read_pass.token, TableOverflow)),
      .key         (compare_key),
      .candidates  (overflow_candidates),
      .maint       (overflow_maint),
      .init_done   (overflow_init_done)
  );

  // Decode slot requests
  apl_acl_slot_port u_slot_port (
      .slot          (slot),
      .answer        (slot_answer),
      .bucket_maint  (bucket_maint),
      .overflow_maint(overflow_maint)
  );

  // Chain the answers from the overflow array through the groups
  // The overflow array clears its answer fields while it does not answer, so it joins the chain
  // without a merge of its own.
  assign overflow_answer = '{
          valid: overflow_maint.rsp_valid,
          op: overflow_maint.rsp_op,
          tag: overflow_maint.rsp_tag,
          data: overflow_maint.rsp_data,
          ecc: overflow_maint.rsp_ecc,
          lane_ecc: overflow_maint.rsp_lane_ecc
      };

  always_comb begin
    group_answer_in[0] = overflow_answer;
    for (int group = 1; group < AclGroups; group++) begin
      group_answer_in[group] = group_answer_out[group-1];
    end
  end

  assign slot_answer = group_answer_out[AclGroups-1];

  // Resolve priority over cycles 28 to 33
  assign candidates  = {overflow_candidates, bucket_candidates};

  apl_acl_priority u_priority (
      .clk           (clk),
      .rst_n         (rst_n),
      .candidates    (candidates),
      .winner_valid  (winner_valid),
      .winner_rule_id(winner_rule_id)
  );

  apl_step_delay #(
      .state_t(pass_t),
      .CYCLES (1),
      .CONTROL(pass_control())
  ) u_candidate_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (compare_pass),
      .out_state(candidate_pass)
  );

  always_comb begin
    resolve_in.valid = candidate_pass.valid;
    resolve_in.ecc_error = |group_ecc;
    resolve_in.token = candidate_pass.token;
  end

  apl_step_delay #(
      .state_t(resolve_t),
      .CYCLES (AclPriorityCycles),
      .CONTROL(resolve_control())
  ) u_resolve_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (resolve_in),
      .out_state(resolve_out)
  );

  // Reserve the rule table for a lookup with a candidate, since one of them will win
  // Reduce the valid bits as a vector, which synthesis builds as a tree. A loop of ORs became a
  // chain of 45 gates across the default build's 225 candidates.
  for (genvar index = 0; index < AclCandidates; index++) begin : gen_candidate_valid
    assign candidate_valid[index] = candidates[index].valid;
  end

  assign candidate_seen = |candidate_valid;

  assign rule_reserve_in = (candidate_pass.valid && candidate_seen) || commits(
      candidate_pass.token, TableRule
  );

  apl_step_delay #(
      .state_t(logic),
      .CYCLES (AclPriorityCycles - 1),
      .CONTROL(1'b1)
  ) u_rule_reserve_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (rule_reserve_in),
      .out_state(rule_slot.reserve)
  );

  // Read the rule table
  assign rule_slot.read   = resolve_out.valid && winner_valid;
  assign rule_slot.commit = commits(resolve_out.token, TableRule);
  assign rule_slot.addr   = winner_rule_id[AclRuleAddrWidth-1:0];

  apl_table_bank #(
      .TABLE_ID(TableRule),
      .DEPTH   (AclRules),
      .DATA_W  (RuleWordWidth)
  ) u_rule_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (rule_slot),
      .maint         (rule_maint),
      .inject        (unit_inject[0]),
      .scrub_interval(scrub_interval),
      .init_done     (rule_init_done),
      .error         (error[0])
  );

  always_comb begin
    action_in = '0;
    action_in.valid = resolve_out.valid;
    action_in.hit = resolve_out.valid && winner_valid;
    action_in.rule_id = winner_rule_id;
    action_in.ecc_error = resolve_out.ecc_error;
  end

  apl_step_delay #(
      .state_t(action_t),
      .CYCLES (BankReadLatency),
      .CONTROL(action_control())
  ) u_action_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (action_in),
      .out_state(action_out)
  );

  // Drive the result
  // The action bits are used whatever the entry's valid bit says, because a deleted rule keeps
  // its action until its ID comes back from deferred free.
  assign rule_word = apl_rule_word_t'(rule_slot.data);

  always_comb begin
    side.acl = '0;
    side.acl.hit = action_out.hit;
    side.acl.rule_id = action_out.hit ? action_out.rule_id : '0;
    side.acl.action = action_out.hit ? rule_word.action : default_action;
    side.acl.ecc_error = action_out.valid &&
        (action_out.ecc_error || (action_out.hit && rule_slot.double_error));
  end

  // Split error injection by table
  apl_inject_fanout #(
      .TARGETS(AclGroups + 1)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(unit_inject)
  );

  // Gather init in a register, so that no unit passes it on through logic
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= rule_init_done && &bucket_init_done && overflow_init_done;
  end

endmodule
