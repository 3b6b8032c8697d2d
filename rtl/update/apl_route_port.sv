// Route engine bank port

module apl_route_port
  import apl_pkg::*;
  import apl_route_pkg::*;
#(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 8
) (
    input logic clk,
    input logic rst_n,

    apl_maint_if.engine maint,

    input  logic                               next_valid,
    output logic                               next_ready,
    input  apl_maint_op_e                      next_op,
    // verilator lint_off UNUSEDSIGNAL
    // The engine's address and word buses are as wide as the widest bank.
    input  logic          [RouteAddrWidth-1:0] next_addr,
    input  logic          [     WordWidth-1:0] next_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [ MaintTagWidth-1:0] next_tag,

    output logic                              rsp_valid,
    output apl_maint_op_e                     rsp_op,
    output logic          [MaintTagWidth-1:0] rsp_tag,
    output logic          [    WordWidth-1:0] rsp_data,
    output apl_ecc_e                          rsp_ecc,

    output logic idle,
    output logic staged,
    output logic commit_done
);

  localparam int unsigned FlightWidth = $clog2(MaintInFlight + 1);

  logic                              request_valid;
  apl_maint_op_e                     request_op;
  logic          [       ADDR_W-1:0] request_addr;
  logic          [       DATA_W-1:0] request_data;
  logic          [MaintTagWidth-1:0] request_tag;
  logic                              grant;
  logic          [  FlightWidth-1:0] in_flight;

  // Hold one request until the bank has a free cycle
  assign grant = request_valid && maint.req_ready;
  assign next_ready = !request_valid || maint.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (next_ready) begin
      request_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (next_ready && next_valid) begin
      request_op   <= next_op;
      request_addr <= next_addr[ADDR_W-1:0];
      request_data <= next_data[DATA_W-1:0];
      request_tag  <= next_tag;
    end
  end

  assign maint.req_valid = request_valid;
  assign maint.req_op    = request_op;
  assign maint.req_addr  = request_addr;
  assign maint.req_data  = request_data;
  assign maint.req_tag   = request_tag;

  // Count granted operations until their responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FlightWidth'(grant) - FlightWidth'(maint.rsp_valid);
    end
  end

  assign idle = !request_valid && in_flight == '0;

  // Pass responses on at the engine's word width
  assign rsp_valid = maint.rsp_valid;
  assign rsp_op = maint.rsp_op;
  assign rsp_tag = maint.rsp_tag;
  always_comb begin
    rsp_data = '0;
    rsp_data[DATA_W-1:0] = maint.rsp_data;
  end
  assign rsp_ecc = maint.rsp_ecc;
  assign staged = maint.staged;
  assign commit_done = maint.commit_done;

endmodule
