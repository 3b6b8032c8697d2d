// Request intake and credits

module apl_intake
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Request stream
    input  logic                    s_axis_req_tvalid,
    output logic                    s_axis_req_tready,
    input  logic [RequestWidth-1:0] s_axis_req_tdata,

    // Output FIFO credit return
    input logic release_credit,

    // Commit token
    input  logic       token_request,
    input  apl_table_t token_table,
    input  logic       token_advance,
    output logic       token_taken,

    // Epoch stamp
    input  logic [EpochWidth-1:0] epoch_current,
    output logic                  accept,

    // Intake register
    output apl_lookup_t                     entry_lookup,
    output apl_token_t                      entry_token,
    output logic        [    AddrWidth-1:0] entry_src_addr,
    output logic        [    PortWidth-1:0] entry_src_port,
    output logic        [    PortWidth-1:0] entry_dst_port,
    output logic        [              7:0] entry_protocol,
    output logic        [              5:0] entry_dscp,
    output logic        [              5:0] entry_tcp_flags,
    output logic                            entry_ingress_port,
    output logic        [VrfFieldWidth-1:0] entry_vrf
);

  localparam logic [VrfFieldWidth:0] VRF_LIMIT = (VrfFieldWidth + 1)'(VrfCount);
  localparam int unsigned IPV4_W = 32;
  localparam int CREDIT_W = $clog2(OutputFifoDepth + 1);

  // Reserved request fields are dropped at intake
  /* verilator lint_off UNUSEDSIGNAL */
  apl_request_t request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CREDIT_W-1:0] credits;
  logic [CREDIT_W-1:0] credits_next;
  logic init_seen;
  logic ready;

  assign request = apl_request_t'(s_axis_req_tdata);
  assign accept = s_axis_req_tvalid && s_axis_req_tready;

  // Open the intake on a held credit or a leaving result's credit
  // Both registers still hold their old values in the first reset cycle, so rst_n
  // gates tready and taken to avoid a transfer into logic that is being reset.
  assign s_axis_req_tready = rst_n && (ready || (init_seen && release_credit));

  // Give free slots to the token
  // Note that taken depends on s_axis_req_tvalid in the same cycle, because a token
  // may only take a slot that no request takes.
  assign token_taken = token_request && init_seen && rst_n && !accept;

  // Count credits
  // A leaving result's credit counts in the cycle it leaves, so a lookup taken on it in the
  // same cycle uses it up and the count never goes below zero.
  assign credits_next = credits - CREDIT_W'(accept) + CREDIT_W'(release_credit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits   <= CREDIT_W'(OutputFifoDepth);
      init_seen <= 1'b0;
      ready     <= 1'b0;
    end else begin
      credits   <= credits_next;
      init_seen <= init_done;
      ready     <= init_done && credits_next != '0;
    end
  end

  // Fill the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_lookup.valid <= 1'b0;
      entry_token.valid  <= 1'b0;
    end else begin
      entry_lookup.valid <= accept;
      entry_token.valid  <= token_taken;
    end
  end

  // Load the accepted request
  always_ff @(posedge clk) begin
    if (accept) begin
      entry_lookup.epoch     <= epoch_current;
      entry_lookup.tag       <= request.tag;
      entry_lookup.vrf       <= request.vrf[VrfWidth-1:0];
      entry_lookup.bad_vrf   <= {1'b0, request.vrf} >= VRF_LIMIT;
      entry_lookup.family    <= request.family;
      entry_lookup.flow_hash <= request.flow_hash;
      if (request.family == FamilyIpv6) begin
        entry_lookup.key <= request.dst_addr;
        entry_src_addr   <= request.src_addr;
      end else begin
        entry_lookup.key <= {request.dst_addr[IPV4_W-1:0], (AddrWidth - IPV4_W)'(0)};
        entry_src_addr   <= AddrWidth'(request.src_addr[IPV4_W-1:0]);
      end
      entry_src_port     <= request.src_port;
      entry_dst_port     <= request.dst_port;
      entry_protocol     <= request.protocol;
      entry_dscp         <= request.dscp;
      entry_tcp_flags    <= request.tcp_flags;
      entry_ingress_port <= request.ingress_port;
      entry_vrf          <= request.vrf;
    end
  end

  // Load the taken token
  always_ff @(posedge clk) begin
    if (token_taken) begin
      entry_token.table_id      <= token_table;
      entry_token.epoch_advance <= token_advance;
    end
  end

endmodule
