// ACL bucket hashes

module apl_acl_hash
  import apl_pkg::*;
#(
    localparam int unsigned BucketWidth = width_of(AclBuckets)
) (
    input  logic [AclKeyWidth-1:0] value,
    input  logic [AclKeyWidth-1:0] pattern,
    output logic [BucketWidth-1:0] home0,
    output logic [BucketWidth-1:0] home1
);

  localparam logic [31:0] Crc32 = 32'h04C11DB7;
  localparam logic [31:0] Crc32c = 32'h1EDC6F41;

  logic [AclKeyWidth-1:0] masked;

  assign masked = value & pattern;

  // Index table 0 by CRC-32 and table 1 by CRC-32C
  apl_crc #(
      .DATA_W(AclKeyWidth),
      .POLY  (Crc32),
      .OUT_W (BucketWidth)
  ) u_crc32 (
      .data(masked),
      .crc (home0)
  );

  apl_crc #(
      .DATA_W(AclKeyWidth),
      .POLY  (Crc32c),
      .OUT_W (BucketWidth)
  ) u_crc32c (
      .data(masked),
      .crc (home1)
  );

endmodule
