// ECMP manager table ports

module apl_ecmp_ports
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    // Tables
    apl_maint_if.engine group_maint,
    apl_maint_if.engine bucket_maint,
    apl_maint_if.engine next_hop_maint,

    // Port and table of the current step
    input apl_ecmp_port_e port,
    input apl_table_t     table_id,

    // Request on the port in use
    input  logic                               maint_valid,
    output logic                               maint_ready,
    input  apl_maint_op_e                      maint_op,
    input  logic          [MaintAddrWidth-1:0] maint_addr,
    input  logic          [StageDataWidth-1:0] maint_data,
    input  logic          [ MaintTagWidth-1:0] maint_tag,

    // Merged response and commit status
    output logic                               rsp_valid,
    output apl_maint_op_e                      rsp_op,
    output logic          [ MaintTagWidth-1:0] rsp_tag,
    output logic          [StageDataWidth-1:0] rsp_data,
    output apl_ecc_e                           rsp_ecc,
    output logic                               staged,
    output logic                               commit_done
);

  // Drive the requests
  assign group_maint.req_valid = maint_valid && port == PortGroup;
  assign group_maint.req_op = maint_op;
  assign group_maint.req_addr = maint_addr[GroupWidth-1:0];
  assign group_maint.req_data = maint_data[GroupWordWidth-1:0];
  assign group_maint.req_tag = maint_tag;

  assign bucket_maint.req_valid = maint_valid && port == PortBucket;
  assign bucket_maint.req_op = maint_op;
  assign bucket_maint.req_addr = maint_addr[PoolPtrWidth-1:0];
  assign bucket_maint.req_data = maint_data;
  assign bucket_maint.req_tag = maint_tag;

  assign next_hop_maint.req_valid = maint_valid && port == PortNextHop;
  assign next_hop_maint.req_op = maint_op;
  assign next_hop_maint.req_addr = maint_addr[NextHopAddrWidth-1:0];
  assign next_hop_maint.req_data = maint_data[NextHopWordWidth-1:0];
  assign next_hop_maint.req_tag = maint_tag;

  // Take the ready of the port in use
  always_comb begin
    case (port)
      PortGroup: maint_ready = group_maint.req_ready;
      PortBucket: maint_ready = bucket_maint.req_ready;
      default: maint_ready = next_hop_maint.req_ready;
    endcase
  end

  // Merge the responses
  // Only the port in use answers, so the responses are merged without looking at the port.
  assign rsp_valid = group_maint.rsp_valid || bucket_maint.rsp_valid || next_hop_maint.rsp_valid;

  always_comb begin
    rsp_op   = MaintRead;
    rsp_tag  = '0;
    rsp_data = '0;
    rsp_ecc  = EccClean;
    if (group_maint.rsp_valid) begin
      rsp_op   = group_maint.rsp_op;
      rsp_tag  = group_maint.rsp_tag;
      rsp_data = StageDataWidth'(group_maint.rsp_data);
      rsp_ecc  = group_maint.rsp_ecc;
    end
    if (bucket_maint.rsp_valid) begin
      rsp_op   = bucket_maint.rsp_op;
      rsp_tag  = bucket_maint.rsp_tag;
      rsp_data = bucket_maint.rsp_data;
      rsp_ecc  = bucket_maint.rsp_ecc;
    end
    if (next_hop_maint.rsp_valid) begin
      rsp_op   = next_hop_maint.rsp_op;
      rsp_tag  = next_hop_maint.rsp_tag;
      rsp_data = StageDataWidth'(next_hop_maint.rsp_data);
      rsp_ecc  = next_hop_maint.rsp_ecc;
    end
  end

  // Follow the commit of the table written
  always_comb begin
    case (table_id)
      TableGroup: begin
        staged = group_maint.staged;
        commit_done = group_maint.commit_done;
      end
      TableBucket: begin
        staged = bucket_maint.staged;
        commit_done = bucket_maint.commit_done;
      end
      TableNextHop: begin
        staged = next_hop_maint.staged;
        commit_done = next_hop_maint.commit_done;
      end
      default: begin
        staged = 1'b1;
        commit_done = 1'b0;
      end
    endcase
  end

endmodule
