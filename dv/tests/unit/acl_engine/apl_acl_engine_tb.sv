// ACL engine test harness

module apl_acl_engine_tb
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    localparam int unsigned BucketTables = 2 * AclGroups,
    localparam int unsigned Banks = BucketTables + 2,
    localparam int unsigned OverflowBank = BucketTables + 1,
    localparam int unsigned WordWidth = $bits(apl_acl_bucket_word_t),
    localparam int unsigned SlotBits = $bits(apl_acl_slot_t),
    localparam int unsigned RangeIndexWidth = $clog2(RangeEntries)
) (
    input logic clk,
    input logic rst_n,

    input  logic                       command_valid,
    output logic                       command_ready,
    input  logic [DescriptorWidth-1:0] command_descriptor,
    input  logic [       SeqWidth-1:0] command_seq,

    output logic            commit_free_valid,
    input  logic            commit_free_ready,
    output apl_free_t       commit_free,
    output logic            commit_req_valid,
    input  logic            commit_req_ready,
    output apl_table_t      commit_req_table,
    output logic            commit_req_unlinks,
    output logic            commit_req_last,
    output apl_completion_t commit_req_completion,

    // Lookup slots and commit tokens, bank 0 the rule table, then the buckets, then overflow
    input  logic [Banks-1:0] slot_busy,
    input  logic [Banks-1:0] token_commit,
    output logic             init_done,

    // Error injection
    input  logic                            inject_valid,
    input  logic       [               1:0] inject_flip_count,
    input  logic       [               4:0] inject_lane,
    input  apl_table_t                      inject_table,
    input  logic       [TableAddrWidth-1:0] inject_addr,
    output logic                            inject_done,
    output logic                            inject_skipped,

    // Port taps for the visibility checker
    output logic          [Banks-1:0]                     tap_grant,
    output apl_maint_op_e [Banks-1:0]                     tap_op,
    output logic          [Banks-1:0][TableAddrWidth-1:0] tap_addr,
    output logic          [Banks-1:0][               1:0] tap_slice,
    output logic          [Banks-1:0][      SlotBits-1:0] tap_data,
    output logic          [Banks-1:0]                     tap_commit_done,

    output logic                   pattern_write_valid,
    output logic [            2:0] pattern_write_group,
    output logic [AclKeyWidth-1:0] pattern_write_value,

    output logic                                   range_write_valid,
    output apl_table_t                             range_write_table,
    output logic             [RangeIndexWidth-1:0] range_write_index,
    output apl_range_entry_t                       range_write_entry,
    output logic             [RangeIndexWidth-1:0] range_read_index,
    input  apl_range_entry_t                       range_src_entry,
    input  apl_range_entry_t                       range_dst_entry,
    input  logic                                   range_swapped,

    input  logic                   rule_release_valid,
    output logic                   rule_release_ready,
    input  logic [RuleIdWidth-1:0] rule_release_id,

    output logic [$clog2(AclRules+1)-1:0] rules_used,
    output logic [$clog2(AclOverflow+1)-1:0] overflow_used
);

  apl_command_if #(.fields_t(apl_acl_fields_t)) command ();
  apl_commit_if commit ();
  apl_inject_if inject ();
  apl_inject_if bank_inject[BucketTables+1] ();

  apl_maint_if #(
      .ADDR_W(width_of(AclRules)),
      .DATA_W($bits(apl_rule_word_t))
  ) rule_maint ();

  apl_acl_slot_if slot ();

  apl_maint_if #(
      .ADDR_W(width_of(AclBuckets)),
      .DATA_W(SlotBits),
      .SLICES(AclSlots)
  ) bucket_maint[BucketTables] ();

  apl_maint_if #(
      .ADDR_W(width_of(AclOverflow)),
      .DATA_W($bits(apl_acl_slot_t))
  ) overflow_maint ();

  apl_lookup_if #(
      .ADDR_W(width_of(AclRules)),
      .DATA_W($bits(apl_rule_word_t))
  ) rule_slot ();

  apl_lookup_if #(
      .ADDR_W(width_of(AclBuckets)),
      .DATA_W(WordWidth)
  ) bucket_slot[BucketTables] ();

  logic [BucketTables:0] bank_init_done;
  apl_acl_answer_t [BucketTables:0] bank_answers;
  apl_acl_answer_t [AclGroups:0] chain_answers;
  apl_acl_answer_t [AclGroups-1:0] merged_answers;
  apl_acl_answer_t slot_answer;
  logic [BucketTables:0] answer_valid;

  assign command.valid = command_valid;
  assign command.fields = acl_fields_of(command_descriptor);
  assign command.seq = command_seq;
  assign command_ready = command.ready;

  assign commit_free_valid = commit.free_valid;
  assign commit.free_ready = commit_free_ready;
  assign commit_free = commit.free;
  assign commit_req_valid = commit.req_valid;
  assign commit.req_ready = commit_req_ready;
  assign commit_req_table = commit.req_table;
  assign commit_req_unlinks = commit.req_unlinks;
  assign commit_req_last = commit.req_last;
  assign commit_req_completion = commit.req_completion;

  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane = inject_lane;
  assign inject.table_id = inject_table;
  assign inject.allocator = 1'b0;
  assign inject.addr = inject_addr;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  apl_inject_fanout #(
      .TARGETS       (BucketTables + 1),
      .ANSWER_UNOWNED(1'b1)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(bank_inject)
  );

  // Use each busy slot a cycle after the bench names it, which is when it reserves it
  logic [BucketTables:0] slot_busy_q;
  logic [BucketTables:0] token_commit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q    <= '0;
      token_commit_q <= '0;
    end else begin
      slot_busy_q    <= slot_busy;
      token_commit_q <= token_commit;
    end
  end

  // Rule table bank
  assign rule_slot.read    = slot_busy_q[0] && !token_commit_q[0];
  assign rule_slot.commit  = token_commit_q[0];
  assign rule_slot.reserve = slot_busy[0] || token_commit[0];
  assign rule_slot.addr    = '0;

  apl_table_bank #(
      .TABLE_ID(TableRule),
      .DEPTH   (AclRules),
      .DATA_W  ($bits(apl_rule_word_t))
  ) u_rule_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (rule_slot),
      .maint         (rule_maint),
      .inject        (bank_inject[0]),
      .scrub_interval('0),
      .init_done     (bank_init_done[0]),
      .error         ()
  );

  assign tap_grant[0] = rule_maint.req_valid && rule_maint.req_ready;
  assign tap_op[0] = rule_maint.req_op;
  assign tap_addr[0] = TableAddrWidth'(rule_maint.req_addr);
  assign tap_slice[0] = '0;
  assign tap_data[0] = SlotBits'(rule_maint.req_data);
  assign tap_commit_done[0] = rule_maint.commit_done;

  // Bucket table banks
  for (genvar bank = 0; bank < BucketTables; bank++) begin : gen_bucket
    assign bucket_slot[bank].read    = slot_busy_q[bank+1] && !token_commit_q[bank+1];
    assign bucket_slot[bank].commit  = token_commit_q[bank+1];
    assign bucket_slot[bank].reserve = slot_busy[bank+1] || token_commit[bank+1];
    assign bucket_slot[bank].addr    = '0;

    apl_table_bank #(
        .TABLE_ID  (TableAclBucket0 + apl_table_t'(bank)),
        .DEPTH     (AclBuckets),
        .DATA_W    (WordWidth),
        .EARLY_SLOT(1'b1),
        .SLICES    (AclSlots)
    ) u_bucket_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot          (bucket_slot[bank]),
        .maint         (bucket_maint[bank]),
        .inject        (bank_inject[bank+1]),
        .scrub_interval('0),
        .init_done     (bank_init_done[bank+1]),
        .error         ()
    );

    assign tap_grant[bank+1] = bucket_maint[bank].req_valid && bucket_maint[bank].req_ready;
    assign tap_op[bank+1] = bucket_maint[bank].req_op;
    assign tap_addr[bank+1] = TableAddrWidth'(bucket_maint[bank].req_addr);
    assign tap_slice[bank+1] = bucket_maint[bank].req_slice;
    assign tap_data[bank+1] = bucket_maint[bank].req_data;
    assign tap_commit_done[bank+1] = bucket_maint[bank].commit_done;

    assign bank_answers[bank] = '{
            valid: bucket_maint[bank].rsp_valid,
            op: bucket_maint[bank].rsp_op,
            tag: bucket_maint[bank].rsp_tag,
            data: bucket_maint[bank].rsp_data,
            ecc: bucket_maint[bank].rsp_ecc,
            lane_ecc: bucket_maint[bank].rsp_lane_ecc
        };
  end

  // Overflow array, in flops behind the same port
  apl_acl_overflow_model u_overflow (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_busy(slot_busy[OverflowBank]),
      .commit   (token_commit[OverflowBank]),
      .maint    (overflow_maint)
  );

  assign tap_grant[OverflowBank] = overflow_maint.req_valid && overflow_maint.req_ready;
  assign tap_op[OverflowBank] = overflow_maint.req_op;
  assign tap_addr[OverflowBank] = TableAddrWidth'(overflow_maint.req_addr);
  assign tap_slice[OverflowBank] = '0;
  assign tap_data[OverflowBank] = overflow_maint.req_data;
  assign tap_commit_done[OverflowBank] = overflow_maint.commit_done;

  assign bank_answers[BucketTables] = '{
          valid: overflow_maint.rsp_valid,
          op: overflow_maint.rsp_op,
          tag: overflow_maint.rsp_tag,
          data: overflow_maint.rsp_data,
          ecc: overflow_maint.rsp_ecc,
          lane_ecc: overflow_maint.rsp_lane_ecc
      };

  // Decode slot requests and chain the answers as the lookup does
  apl_acl_slot_port u_slot_port (
      .slot          (slot),
      .answer        (slot_answer),
      .bucket_maint  (bucket_maint),
      .overflow_maint(overflow_maint)
  );

  // Mask the overflow model's answer, because unlike the array it keeps its fields between answers
  assign chain_answers[0] = bank_answers[BucketTables].valid ? bank_answers[BucketTables] : '0;

  for (genvar group = 0; group < AclGroups; group++) begin : gen_chain
    apl_acl_answer_merge #(
        .INPUTS(2)
    ) u_answer_merge (
        .answer_in (chain_answers[group]),
        .answers   (bank_answers[2*group+:2]),
        .answer_out(merged_answers[group])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) chain_answers[group+1] <= '0;
      else chain_answers[group+1] <= merged_answers[group];
    end

    apl_acl_answer_chk #(
        .SOURCES(2)
    ) u_chain_chk (
        .clk         (clk),
        .rst_n       (rst_n),
        .answer_in   (chain_answers[group]),
        .source_valid({bank_answers[2*group+1].valid, bank_answers[2*group].valid})
    );
  end

  assign slot_answer = chain_answers[AclGroups];

  always_comb begin
    for (int bank = 0; bank <= BucketTables; bank++) answer_valid[bank] = bank_answers[bank].valid;
  end

  apl_acl_answer_chk #(
      .SOURCES(BucketTables + 1)
  ) u_answer_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .answer_in   ('0),
      .source_valid(answer_valid)
  );

  assign init_done = &bank_init_done;

  apl_acl_engine u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .command            (command),
      .commit             (commit),
      .slot               (slot),
      .rule_maint         (rule_maint),
      .pattern_write_valid(pattern_write_valid),
      .pattern_write_group(pattern_write_group),
      .pattern_write_value(pattern_write_value),
      .range_write_valid  (range_write_valid),
      .range_write_table  (range_write_table),
      .range_write_index  (range_write_index),
      .range_write_entry  (range_write_entry),
      .range_read_index   (range_read_index),
      .range_src_entry    (range_src_entry),
      .range_dst_entry    (range_dst_entry),
      .range_swapped      (range_swapped),
      .rule_release_valid (rule_release_valid),
      .rule_release_ready (rule_release_ready),
      .rule_release_id    (rule_release_id),
      .rules_used         (rules_used),
      .overflow_used      (overflow_used)
  );

endmodule
