// ACL overflow array model

module apl_acl_overflow_model
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic slot_busy,
    input logic commit,

    apl_maint_if.bank maint
);

  localparam int unsigned IndexWidth = width_of(AclOverflow);

  typedef struct packed {
    logic                     valid;
    apl_maint_op_e            op;
    logic [MaintTagWidth-1:0] tag;
    logic [IndexWidth-1:0]    addr;
    apl_acl_slot_t            data;
  } request_t;

  apl_acl_slot_t entries[AclOverflow];
  request_t [BankReadLatency-1:0] pipe;
  logic staged;
  logic [IndexWidth-1:0] staged_addr;
  apl_acl_slot_t staged_data;

  // Grant in cycles the lookup leaves free and answer a fixed time later
  assign maint.req_ready = rst_n && !slot_busy && !commit;
  assign maint.rsp_valid = pipe[BankReadLatency-1].valid;
  assign maint.rsp_op = pipe[BankReadLatency-1].op;
  assign maint.rsp_tag = pipe[BankReadLatency-1].tag;
  assign maint.rsp_data = pipe[BankReadLatency-1].data;
  assign maint.rsp_ecc = EccClean;
  assign maint.rsp_lane_ecc = {MaintLanes{EccClean}};
  assign maint.staged = staged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe <= '0;
      staged <= 1'b0;
      maint.commit_done <= 1'b0;
      for (int index = 0; index < AclOverflow; index++) entries[index] <= '0;
    end else begin
      pipe[0] <= '{
          valid: maint.req_valid && maint.req_ready,
          op: maint.req_op,
          tag: maint.req_tag,
          addr: maint.req_addr,
          data: entries[maint.req_addr]
      };
      for (int stage = 1; stage < BankReadLatency; stage++) pipe[stage] <= pipe[stage-1];

      // Write and stage in the grant cycle, as the table bank does
      if (maint.req_valid && maint.req_ready && maint.req_op == MaintWrite) begin
        entries[maint.req_addr] <= maint.req_data;
      end
      if (maint.req_valid && maint.req_ready && maint.req_op == MaintStage) begin
        staged <= 1'b1;
        staged_addr <= maint.req_addr;
        staged_data <= maint.req_data;
      end

      // Write the staged entry when the token passes
      maint.commit_done <= commit && staged;
      if (commit && staged) begin
        entries[staged_addr] <= staged_data;
        staged <= 1'b0;
      end
    end
  end

endmodule
