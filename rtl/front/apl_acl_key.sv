// ACL key build

module apl_acl_key
  import apl_pkg::*;
#(
    parameter int DELAY = 2
) (
    input logic clk,
    input logic rst_n,

    // Lookup in the intake register
    input logic                            lookup_valid,
    input apl_token_t                      token,
    input apl_family_e                     family,
    input logic        [    AddrWidth-1:0] key,
    input logic        [    AddrWidth-1:0] src_addr,
    input logic        [              7:0] protocol,
    input logic        [              5:0] dscp,
    input logic        [              5:0] tcp_flags,
    input logic                            ingress_port,
    input logic        [VrfFieldWidth-1:0] vrf,

    // Range labels, DELAY cycles later
    input logic [RangeLabels-1:0] src_labels,
    input logic [RangeLabels-1:0] dst_labels,

    // ACL key, aligned with the labels
    output logic         acl_key_valid,
    output apl_acl_key_t acl_key,
    output apl_token_t   acl_token
);

  localparam int unsigned IPV4_W = 32;

  apl_acl_key_t key_in;
  logic valid_stage[DELAY];
  apl_token_t token_stage[DELAY];
  apl_acl_key_t key_stage[DELAY];

  // Gather the key fields
  // The labels join at the output, so the delay line carries them as zero.
  always_comb begin
    key_in              = '0;
    key_in.ingress_port = ingress_port;
    key_in.tcp_flags    = tcp_flags;
    key_in.dscp         = dscp;
    key_in.protocol     = protocol;
    key_in.src_addr     = src_addr;
    key_in.vrf          = vrf;
    key_in.family       = family;
    if (family == FamilyIpv6) key_in.dst_addr = key;
    else key_in.dst_addr = AddrWidth'(key[AddrWidth-1-:IPV4_W]);
  end

  // Delay to the label cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        valid_stage[stage] <= 1'b0;
        token_stage[stage] <= '0;
      end
    end else begin
      valid_stage[0] <= lookup_valid;
      token_stage[0] <= token;
      for (int stage = 1; stage < DELAY; stage++) begin
        valid_stage[stage] <= valid_stage[stage-1];
        token_stage[stage] <= token_stage[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    key_stage[0] <= key_in;
    for (int stage = 1; stage < DELAY; stage++) key_stage[stage] <= key_stage[stage-1];
  end

  // Insert the labels
  always_comb begin
    acl_key_valid      = valid_stage[DELAY-1];
    acl_key            = key_stage[DELAY-1];
    acl_key.src_labels = src_labels;
    acl_key.dst_labels = dst_labels;
    acl_token          = token_stage[DELAY-1];
  end

endmodule
