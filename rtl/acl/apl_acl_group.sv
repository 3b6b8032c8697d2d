// ACL group

module apl_acl_group
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    // Pattern, written only while the group holds no rule
    input logic                   pattern_write,
    input logic [AclKeyWidth-1:0] pattern_value,

    // Hash, read and compare in the three cycles from AclHashCycle
    input logic                   read,
    input logic [            1:0] commit,
    input logic [            1:0] reserve,
    input logic [AclKeyWidth-1:0] hash_key,
    input logic [AclKeyWidth-1:0] compare_key,

    output apl_acl_candidate_t [AclSlots-1:0] table0_candidates,
    output apl_acl_candidate_t [AclSlots-1:0] table1_candidates,
    output logic                              ecc_error,

           apl_maint_if.bank                             table0_maint,
           apl_maint_if.bank                             table1_maint,
    input  apl_acl_answer_t                              answer_in,
    output apl_acl_answer_t                              answer_out,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                [                   1:0] init_done,
    output apl_bank_error_t     [                   1:0] error
);

  localparam apl_table_t Table0 = bucket_table(GROUP, 0);
  localparam apl_table_t Table1 = bucket_table(GROUP, 1);

  logic            [       AclKeyWidth-1:0] pattern;
  logic            [AclBucketAddrWidth-1:0] hash0;
  logic            [AclBucketAddrWidth-1:0] hash1;
  logic            [AclBucketAddrWidth-1:0] index0;
  logic            [AclBucketAddrWidth-1:0] index1;
  logic            [                   1:0] table_ecc;
  apl_acl_answer_t [                   1:0] table_answers;
  apl_acl_answer_t                          answer_merged;

  apl_inject_if table_inject[2] ();

  // Hold the mask pattern
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pattern <= '0;
    end else if (pattern_write) begin
      pattern <= pattern_value;
    end
  end

  // Hash the masked key with the engine's own hash, so both agree on every home bucket
  apl_acl_hash u_hash (
      .value  (hash_key),
      .pattern(pattern),
      .home0  (hash0),
      .home1  (hash1)
  );

  always_ff @(posedge clk) begin
    index0 <= hash0;
    index1 <= hash1;
  end

  // Split the injection between the two tables
  apl_inject_fanout #(
      .TARGETS(2)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(table_inject)
  );

  // Read both bucket tables
  apl_acl_bucket_table #(
      .TABLE_ID(Table0)
  ) u_table0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .read          (read),
      .commit        (commit[0]),
      .reserve       (reserve[0]),
      .index         (index0),
      .key           (compare_key),
      .candidates    (table0_candidates),
      .ecc_error     (table_ecc[0]),
      .maint         (table0_maint),
      .inject        (table_inject[0]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done[0]),
      .error         (error[0])
  );

  apl_acl_bucket_table #(
      .TABLE_ID(Table1)
  ) u_table1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .read          (read),
      .commit        (commit[1]),
      .reserve       (reserve[1]),
      .index         (index1),
      .key           (compare_key),
      .candidates    (table1_candidates),
      .ecc_error     (table_ecc[1]),
      .maint         (table1_maint),
      .inject        (table_inject[1]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done[1]),
      .error         (error[1])
  );

  assign ecc_error = |table_ecc;

  // Merge the two tables' answers into the chain and register them
  // Every group behind this one adds a cycle to its answers. That is safe only because the
  // engine never has answers open in two groups, so no two answers meet at a merge.
  assign table_answers[0] = '{
          valid: table0_maint.rsp_valid,
          op: table0_maint.rsp_op,
          tag: table0_maint.rsp_tag,
          data: table0_maint.rsp_data,
          ecc: table0_maint.rsp_ecc,
          lane_ecc: table0_maint.rsp_lane_ecc
      };
  assign table_answers[1] = '{
          valid: table1_maint.rsp_valid,
          op: table1_maint.rsp_op,
          tag: table1_maint.rsp_tag,
          data: table1_maint.rsp_data,
          ecc: table1_maint.rsp_ecc,
          lane_ecc: table1_maint.rsp_lane_ecc
      };

  apl_acl_answer_merge #(
      .INPUTS(2)
  ) u_answer_merge (
      .answer_in (answer_in),
      .answers   (table_answers),
      .answer_out(answer_merged)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) answer_out <= '0;
    else answer_out <= answer_merged;
  end

endmodule
