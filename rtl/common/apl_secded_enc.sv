// SECDED encoder

module apl_secded_enc #(
    parameter int DATA_W = 64,
    localparam int HammingWidth = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CheckWidth = HammingWidth + 1
) (
    input logic [DATA_W-1:0] data,
    output logic [DATA_W+CheckWidth-1:0] code
);

  // List data bits under a check
  function automatic logic [DATA_W-1:0] cover_mask(int check);
    int index;
    cover_mask = '0;
    index = 0;
    for (int position = 3; position < 2 ** HammingWidth; position++) begin
      if ((position & (position - 1)) != 0 && index < DATA_W) begin
        cover_mask[index] = ((position >> check) & 1) != 0;
        index++;
      end
    end
  endfunction

  logic [HammingWidth-1:0] hamming;

  // Compute Hamming checks
  for (genvar check = 0; check < HammingWidth; check++) begin : gen_check
    localparam logic [DATA_W-1:0] Cover = cover_mask(check);
    assign hamming[check] = ^(data & Cover);
  end

  // Append overall parity
  assign code = {^{hamming, data}, hamming, data};

endmodule
