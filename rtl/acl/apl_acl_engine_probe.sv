// ACL planner probe client

module apl_acl_engine_probe
  import apl_pkg::*;
  import apl_acl_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot reads for the planner, and the slot the sequencer registers from each
    input logic                            rsp_valid,
    input logic                            rsp_table,
    input logic          [  SlotWidth-1:0] rsp_slice,
    input apl_ecc_e                        rsp_ecc,
    // verilator lint_off UNUSEDSIGNAL
    // The planner needs only the valid bit and the value of each rule.
    input apl_acl_slot_t                   slot,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [AclKeyWidth-1:0] pattern,

    // Answer to the planner once the last slot of a bucket is in
    output logic                                 probe_valid,
    output logic                                 probe_error,
    output logic [AclSlots-1:0]                  probe_used,
    output logic [AclSlots-1:0][BucketWidth-1:0] probe_home
);

  logic                       captured;
  logic                       captured_table;
  logic     [  SlotWidth-1:0] captured_slice;
  apl_ecc_e                   captured_ecc;
  logic     [BucketWidth-1:0] slot_home0;
  logic     [BucketWidth-1:0] slot_home1;

  // Note each answer in the cycle after the read, once the sequencer holds the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured <= 1'b0;
      probe_valid <= 1'b0;
    end else begin
      captured <= rsp_valid;
      probe_valid <= captured && captured_slice == SlotWidth'(AclSlots - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      captured_table <= rsp_table;
      captured_slice <= rsp_slice;
      captured_ecc   <= rsp_ecc;
    end
  end

  // Hash the slot's rule into the other table
  apl_acl_hash u_slot_hash (
      .value  (slot.value),
      .pattern(pattern),
      .home0  (slot_home0),
      .home1  (slot_home1)
  );

  // Collect the bucket slot by slot, any uncorrectable answer marking the whole bucket
  always_ff @(posedge clk) begin
    if (captured) begin
      probe_used[captured_slice] <= slot.valid;
      probe_home[captured_slice] <= captured_table ? slot_home0 : slot_home1;
      probe_error <= (captured_slice != '0 && probe_error) || captured_ecc == EccUncorrectable;
    end
  end

endmodule
