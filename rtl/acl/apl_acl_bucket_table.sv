// ACL bucket table and slot compare

module apl_acl_bucket_table
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    parameter apl_table_t TABLE_ID = TableAclBucket0
) (
    input logic clk,
    input logic rst_n,

    // Read in the bucket read cycle, compare in the next
    input logic                          read,
    input logic                          commit,
    // Raised in the cycle before each read or commit
    input logic                          reserve,
    input logic [AclBucketAddrWidth-1:0] index,
    input logic [       AclKeyWidth-1:0] key,

    output apl_acl_candidate_t [AclSlots-1:0] candidates,
    output logic                              ecc_error,

           apl_maint_if.bank                             maint,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         init_done,
    output apl_bank_error_t                              error
);

  localparam int unsigned WordWidth = $bits(apl_acl_bucket_word_t);

  apl_lookup_if #(
      .ADDR_W(AclBucketAddrWidth),
      .DATA_W(WordWidth)
  ) slot ();

  logic                 compare_valid;
  apl_acl_bucket_word_t word;
  logic                 word_usable;

  // Drive the bank slot
  assign slot.read    = read;
  assign slot.commit  = commit;
  assign slot.reserve = reserve;
  assign slot.addr    = index;

  apl_table_bank #(
      .TABLE_ID  (TABLE_ID),
      .DEPTH     (AclBuckets),
      .DATA_W    (WordWidth),
      .EARLY_SLOT(1'b1),
      .SLICES    (AclSlots)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (slot),
      .maint         (maint),
      .inject        (inject),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

  // Follow the read into the compare cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
    end else begin
      compare_valid <= read;
    end
  end

  // Compare every slot of the corrected word
  // Only the match, priority and rule ID are registered, never the word itself.
  assign word = apl_acl_bucket_word_t'(slot.data);
  assign word_usable = compare_valid && !slot.double_error;

  always_ff @(posedge clk) begin
    for (int slot_index = 0; slot_index < AclSlots; slot_index++) begin
      candidates[slot_index].valid <= rst_n && word_usable && word[slot_index].valid
          && (key & word[slot_index].mask) == word[slot_index].value;
      candidates[slot_index].prio <= word[slot_index].prio;
      candidates[slot_index].rule_id <= word[slot_index].rule_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_error <= 1'b0;
    end else begin
      ecc_error <= compare_valid && slot.double_error;
    end
  end

endmodule
