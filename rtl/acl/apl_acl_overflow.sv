// ACL overflow array

module apl_acl_overflow
  import apl_pkg::*;
  import apl_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Compare in AclOverflowCycle, and take the commit a cycle ahead of its write
    input logic                   lookup,
    input logic                   commit_early,
    input logic [AclKeyWidth-1:0] key,

    output apl_acl_candidate_t [AclOverflow-1:0] candidates,

           apl_maint_if.bank maint,
    output logic             init_done
);

  localparam int unsigned SlotWidth = $bits(apl_acl_slot_t);

  apl_acl_slot_t                            entries          [AclOverflow];
  logic                                     entry_valid      [AclOverflow];

  logic                                     commit;
  logic                                     port_open;
  logic                                     maint_grant;
  logic                                     maint_write;
  logic                                     maint_stage;
  logic          [AclOverflowAddrWidth-1:0] sweep_addr;
  logic                                     write_enable;
  logic          [AclOverflowAddrWidth-1:0] write_addr;
  apl_acl_slot_t                            write_entry;

  logic                                     staged;
  logic                                     commit_done;
  logic          [AclOverflowAddrWidth-1:0] staged_addr;
  apl_acl_slot_t                            staged_entry;

  logic                                     response_p1;
  apl_maint_op_e                            response_op_p1;
  logic          [       MaintTagWidth-1:0] response_tag_p1;
  logic          [AclOverflowAddrWidth-1:0] response_addr_p1;
  logic                                     response_valid;
  apl_maint_op_e                            response_op;
  logic          [       MaintTagWidth-1:0] response_tag;
  apl_acl_slot_t                            response_entry;

  // Arbitrate the port
  // The token's commit writes in the compare cycle, so the port is closed then, as in a bank.
  // Ready is a flop that can still be high in the first cycle of a reset, and the grant ignores
  // that handshake because the engine is in reset too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit    <= 1'b0;
      port_open <= 1'b0;
    end else begin
      commit    <= commit_early;
      port_open <= (init_done || 32'(sweep_addr) == AclOverflow - 1) && !commit_early;
    end
  end

  assign maint.req_ready = port_open;
  assign maint_grant = rst_n && maint.req_valid && port_open;
  assign maint_write = maint_grant && maint.req_op == MaintWrite;
  assign maint_stage = maint_grant && maint.req_op == MaintStage;

  // Clear every entry after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (32'(sweep_addr) == AclOverflow - 1) init_done <= 1'b1;
    end
  end

  // Select the write
  always_comb begin
    write_enable = 1'b0;
    write_addr   = sweep_addr;
    write_entry  = '0;
    if (!init_done) begin
      write_enable = 1'b1;
    end else if (commit) begin
      write_enable = 1'b1;
      write_addr   = staged_addr;
      write_entry  = staged_entry;
    end else if (maint_write) begin
      write_enable = 1'b1;
      write_addr   = maint.req_addr;
      write_entry  = apl_acl_slot_t'(maint.req_data);
    end
  end

  // Hold the entries
  // Only the valid bits are reset, because every other field is qualified by them.
  for (genvar index = 0; index < AclOverflow; index++) begin : gen_entry
    logic selected;

    assign selected = write_enable && write_addr == AclOverflowAddrWidth'(index);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid[index] <= 1'b0;
      end else if (selected) begin
        entry_valid[index] <= write_entry.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (selected) entries[index] <= write_entry;
    end

    // Compare with the key
    always_ff @(posedge clk) begin
      candidates[index].valid <= rst_n && lookup && entry_valid[index]
          && (key & entries[index].mask) == entries[index].value;
      candidates[index].prio <= entries[index].prio;
      candidates[index].rule_id <= entries[index].rule_id;
    end
  end

  // Hold the staged commit entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (maint_stage) begin
      staged <= 1'b1;
    end else if (commit) begin
      staged <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (maint_stage) begin
      staged_addr  <= maint.req_addr;
      staged_entry <= apl_acl_slot_t'(maint.req_data);
    end
  end

  // Report the commit in the cycle after its write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
    end else begin
      commit_done <= commit;
    end
  end

  assign maint.staged      = staged;
  assign maint.commit_done = commit_done;

  // Answer in request order, BankReadLatency cycles after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_p1    <= 1'b0;
      response_valid <= 1'b0;
    end else begin
      response_p1    <= maint_grant;
      response_valid <= response_p1;
    end
  end

  // Clear the answer fields in a cycle without an answer, because the slot port merges the
  // answers of every bank by OR
  always_ff @(posedge clk) begin
    response_op_p1   <= maint.req_op;
    response_tag_p1  <= maint.req_tag;
    response_addr_p1 <= maint.req_addr;
    response_op      <= response_p1 ? response_op_p1 : apl_maint_op_e'('0);
    response_tag     <= response_p1 ? response_tag_p1 : '0;
    response_entry   <= '0;
    if (response_p1 && response_op_p1 == MaintRead) begin
      response_entry <= entries[response_addr_p1];
      response_entry.valid <= entry_valid[response_addr_p1];
    end
  end

  assign maint.rsp_valid = response_valid;
  assign maint.rsp_op    = response_op;
  assign maint.rsp_tag   = response_tag;
  assign maint.rsp_data  = SlotWidth'(response_entry);
  assign maint.rsp_ecc   = EccClean;
  assign maint.rsp_lane_ecc = {MaintLanes{EccClean}};

endmodule
