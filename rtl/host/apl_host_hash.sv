// Host table hashes

module apl_host_hash
  import apl_pkg::*;
#(
    parameter int unsigned ADDR_W = AddrWidth,
    parameter int unsigned BUCKETS = HostBuckets,
    localparam int unsigned IndexWidth = width_of(BUCKETS)
) (
    input  logic [VrfFieldWidth-1:0] vrf,
    input  logic [       ADDR_W-1:0] addr,
    output logic [   IndexWidth-1:0] home0,
    output logic [   IndexWidth-1:0] home1
);

  // Hash the key zero-extended to whole bytes: 18 for a host route, 10 for an anchor
  localparam int unsigned HashBytes = (VrfFieldWidth + ADDR_W + 7) / 8;
  localparam int unsigned HashWidth = 8 * HashBytes;
  localparam logic [31:0] Crc32 = 32'h04C11DB7;
  localparam logic [31:0] Crc32c = 32'h1EDC6F41;

  logic [HashWidth-1:0] hash_input;

  assign hash_input = {(HashWidth - VrfFieldWidth - ADDR_W)'(0), vrf, addr};

  // Index way 0 by CRC-32 and way 1 by CRC-32C
  apl_crc #(
      .DATA_W(HashWidth),
      .POLY  (Crc32),
      .OUT_W (IndexWidth)
  ) u_crc32 (
      .data(hash_input),
      .crc (home0)
  );

  apl_crc #(
      .DATA_W(HashWidth),
      .POLY  (Crc32c),
      .OUT_W (IndexWidth)
  ) u_crc32c (
      .data(hash_input),
      .crc (home1)
  );

endmodule
