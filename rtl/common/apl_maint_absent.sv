// Maintenance port of a table the build leaves out

module apl_maint_absent
  import apl_pkg::*;
(
    apl_maint_if.bank maint
);

  // verilator lint_off UNUSEDSIGNAL
  // No request is ever granted, so the request fields are folded into a bit that nothing reads.
  logic requests;
  // verilator lint_on UNUSEDSIGNAL

  assign requests = ^{maint.req_valid, maint.req_op, maint.req_addr, maint.req_data, maint.req_tag};

  // Grant nothing and answer nothing
  assign maint.req_ready = 1'b0;
  assign maint.rsp_valid = 1'b0;
  assign maint.rsp_op = MaintRead;
  assign maint.rsp_tag = '0;
  assign maint.rsp_data = '0;
  assign maint.rsp_ecc = EccClean;
  assign maint.rsp_lane_ecc = {MaintLanes{EccClean}};
  assign maint.staged = 1'b0;
  assign maint.commit_done = 1'b0;

endmodule
