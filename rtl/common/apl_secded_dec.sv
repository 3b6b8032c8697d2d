// SECDED decoder

module apl_secded_dec #(
    parameter int DATA_W = 64,
    localparam int HammingWidth = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CheckWidth = HammingWidth + 1
) (
    input logic [DATA_W+CheckWidth-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic single_error,
    output logic double_error
);

  // verilator lint_off UNUSEDSIGNAL
  // Check-bit flips matter only to callers that write the code word back.
  logic [DATA_W+CheckWidth-1:0] flip;
  // verilator lint_on UNUSEDSIGNAL

  apl_secded_fix #(
      .DATA_W(DATA_W)
  ) u_fix (
      .code        (code),
      .flip        (flip),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Correct the data bits
  assign data = code[DATA_W-1:0] ^ flip[DATA_W-1:0];

endmodule
