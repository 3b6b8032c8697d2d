// ACL planner probe client

module apl_acl_engine_probe
  import apl_pkg::*;
  import apl_acl_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bucket read for the planner, and the word the sequencer registers from it
    input logic                                   rsp_valid,
    input logic                                   rsp_table,
    input apl_ecc_e                               rsp_ecc,
    input apl_acl_bucket_word_t                   word,
    input logic                 [AclKeyWidth-1:0] pattern,

    // Answer to the planner
    output logic                                 probe_valid,
    output logic                                 probe_error,
    output logic [AclSlots-1:0]                  probe_used,
    output logic [AclSlots-1:0][BucketWidth-1:0] probe_home
);

  logic                                     probe_table;
  apl_ecc_e                                 probe_ecc;
  logic     [AclSlots-1:0][BucketWidth-1:0] slot_home0;
  logic     [AclSlots-1:0][BucketWidth-1:0] slot_home1;

  // Answer in the cycle after the read, once the sequencer holds the word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else begin
      probe_valid <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      probe_table <= rsp_table;
      probe_ecc   <= rsp_ecc;
    end
  end

  assign probe_error = probe_ecc == EccUncorrectable;

  // Hash each slot's rule into the other table
  for (genvar slot = 0; slot < AclSlots; slot++) begin : gen_slot
    apl_acl_hash u_slot_hash (
        .value  (word[slot].value),
        .pattern(pattern),
        .home0  (slot_home0[slot]),
        .home1  (slot_home1[slot])
    );

    assign probe_used[slot] = word[slot].valid;
    assign probe_home[slot] = probe_table ? slot_home0[slot] : slot_home1[slot];
  end

endmodule
