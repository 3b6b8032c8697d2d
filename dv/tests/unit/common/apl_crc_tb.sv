// CRC testbench wrapper

module apl_crc_tb (
    input  logic [319:0] wide_data,
    input  logic [143:0] host_data,
    input  logic [ 71:0] text_data,
    output logic [ 31:0] wide_crc32,
    output logic [ 31:0] wide_crc32c,
    output logic [ 31:0] host_crc32,
    output logic [ 31:0] host_crc32c,
    output logic [ 31:0] text_crc32,
    output logic [ 31:0] text_crc32c,
    output logic [  8:0] wide_low
);

  localparam logic [31:0] Crc32 = 32'h04C11DB7;
  localparam logic [31:0] Crc32c = 32'h1EDC6F41;

  // Hash each input with both polynomials
  apl_crc #(
      .DATA_W(320),
      .POLY  (Crc32)
  ) u_wide_crc32 (
      .data(wide_data),
      .crc (wide_crc32)
  );

  apl_crc #(
      .DATA_W(320),
      .POLY  (Crc32c)
  ) u_wide_crc32c (
      .data(wide_data),
      .crc (wide_crc32c)
  );

  apl_crc #(
      .DATA_W(144),
      .POLY  (Crc32)
  ) u_host_crc32 (
      .data(host_data),
      .crc (host_crc32)
  );

  apl_crc #(
      .DATA_W(144),
      .POLY  (Crc32c)
  ) u_host_crc32c (
      .data(host_data),
      .crc (host_crc32c)
  );

  apl_crc #(
      .DATA_W(72),
      .POLY  (Crc32)
  ) u_text_crc32 (
      .data(text_data),
      .crc (text_crc32)
  );

  apl_crc #(
      .DATA_W(72),
      .POLY  (Crc32c)
  ) u_text_crc32c (
      .data(text_data),
      .crc (text_crc32c)
  );

  // Keep only the bucket index bits
  apl_crc #(
      .DATA_W(320),
      .POLY  (Crc32),
      .OUT_W (9)
  ) u_wide_low (
      .data(wide_data),
      .crc (wide_low)
  );

endmodule
