// ACL lookup checker

module apl_acl_lookup_chk
  import apl_pkg::*;
  import apl_acl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              key_valid,
    input apl_token_t                        token,
    input logic                              result_valid,
    input logic                              bucket_read,
    input logic          [    AclTables-1:0] bucket_commit,
    input logic                              rule_read,
    input logic                              rule_commit,
    input logic                              overflow_commit,
    input logic                              req_valid,
    input logic                              req_ready,
    input apl_maint_op_e                     req_op,
    input logic          [MaintTagWidth-1:0] req_tag,
    input logic                              rsp_valid,
    input apl_maint_op_e                     rsp_op,
    input logic          [MaintTagWidth-1:0] rsp_tag,
    input logic                              staged,
    input logic                              commit_done,
    input logic                              init_done
);

  default disable iff (!rst_n || $time == 0);

  localparam int unsigned ResultDelay = AclRuleReadCycle + BankReadLatency - AclKeyCycle;
  localparam int unsigned OverflowDelay = AclOverflowCycle - AclKeyCycle;
  localparam int unsigned RuleDelay = AclRuleReadCycle - AclKeyCycle;
  localparam int unsigned BucketDelay = AclBucketReadCycle - AclKeyCycle;

  apl_token_t                                             token_line  [RuleDelay+1];
  logic                                                   grant;
  logic          [BankReadLatency-1:0]                    grant_delay;
  logic          [BankReadLatency-1:0][MaintTagWidth-1:0] tag_delay;
  apl_maint_op_e [BankReadLatency-1:0]                    op_delay;

  assign grant = req_valid && req_ready;

  // Follow every token from cycle 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= RuleDelay; stage++) token_line[stage] <= '0;
    end else begin
      token_line[0] <= token;
      for (int stage = 1; stage <= RuleDelay; stage++) token_line[stage] <= token_line[stage-1];
    end
  end

  // Keep keys and tokens apart
  assert property (@(posedge clk) !(key_valid && token.valid))
  else $error("ACL key and token in one slot");

  // Answer every lookup exactly at the result cycle
  assert property (@(posedge clk) key_valid |-> ##ResultDelay result_valid)
  else $error("ACL result missing %0d cycles after the key", ResultDelay);

  assert property (@(posedge clk) result_valid |-> $past(key_valid, ResultDelay))
  else $error("ACL result without a key %0d cycles before", ResultDelay);

  // Commit each token in exactly the bank it names, at that bank's read cycle
  assert property (@(posedge clk) $onehot0(bucket_commit))
  else $error("two bucket tables commit one token");

  assert property (@(posedge clk) bucket_commit != '0 |-> !bucket_read)
  else $error("bucket commit in a lookup slot");

  assert property (@(posedge clk)
      overflow_commit == (token_line[OverflowDelay-1].valid
      && token_line[OverflowDelay-1].table_id == TableOverflow))
  else $error("overflow commit away from cycle %0d of its token", AclOverflowCycle);

  assert property (@(posedge clk)
      rule_commit == (token_line[RuleDelay-1].valid && token_line[RuleDelay-1].table_id == TableRule))
  else $error("rule table commit away from cycle %0d of its token", AclRuleReadCycle);

  assert property (@(posedge clk) !(rule_read && rule_commit))
  else $error("rule table read and commit in one cycle");

  for (genvar bank = 0; bank < AclTables; bank++) begin : gen_bucket
    assert property (@(posedge clk)
        bucket_commit[bank] == (token_line[BucketDelay-1].valid
        && token_line[BucketDelay-1].table_id == TableAclBucket0 + apl_table_t'(bank)))
    else $error("bucket table %0d commit away from cycle %0d", bank, AclBucketReadCycle);
  end

  // Hold the overflow port closed in reset, before init and in the commit cycle
  assert property (@(posedge clk) !rst_n |=> !req_ready)
  else $error("overflow port ready after a reset cycle");

  assert property (@(posedge clk) !init_done |-> !req_ready)
  else $error("overflow port ready before init is done");

  assert property (@(posedge clk) overflow_commit |-> !req_ready)
  else $error("overflow port ready in the commit cycle");

  // Answer the overflow port in order, BankReadLatency cycles after each grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_delay <= '0;
    end else begin
      grant_delay <= {grant_delay[BankReadLatency-2:0], grant};
    end
    tag_delay <= {tag_delay[BankReadLatency-2:0], req_tag};
    op_delay  <= {op_delay[BankReadLatency-2:0], req_op};
  end

  assert property (@(posedge clk) rsp_valid == grant_delay[BankReadLatency-1])
  else $error("overflow response not %0d cycles after its grant", BankReadLatency);

  assert property (@(posedge clk)
      rsp_valid |-> rsp_tag == tag_delay[BankReadLatency-1] && rsp_op == op_delay[BankReadLatency-1])
  else $error("overflow response tag or op differs from its request");

  // Commit only a staged entry, and stage only one at a time
  assert property (@(posedge clk) overflow_commit |-> staged)
  else $error("overflow commit with nothing staged");

  assert property (@(posedge clk) grant && req_op == MaintStage |-> !staged)
  else $error("overflow stage while an entry is staged");

  assert property (@(posedge clk) disable iff (!rst_n) commit_done == $past(overflow_commit))
  else $error("overflow commit_done not in the cycle after the commit");

endmodule
