// SECDED correction mask

module apl_secded_fix #(
    parameter int DATA_W = 64,
    localparam int HammingWidth = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CheckWidth = HammingWidth + 1
) (
    input logic [DATA_W+CheckWidth-1:0] code,
    output logic [DATA_W+CheckWidth-1:0] flip,
    output logic single_error,
    output logic double_error
);

  localparam int LastPosition = DATA_W + HammingWidth;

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

  // Find codeword position of a data bit
  function automatic logic [HammingWidth-1:0] data_position(int bit_index);
    int index;
    data_position = '0;
    index = 0;
    for (int position = 3; position < 2 ** HammingWidth; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (index == bit_index) data_position = HammingWidth'(position);
        index++;
      end
    end
  endfunction

  logic [HammingWidth-1:0] syndrome;
  logic parity_odd;
  logic syndrome_in_range;

  // Recompute checks
  for (genvar check = 0; check < HammingWidth; check++) begin : gen_syndrome
    localparam logic [DATA_W-1:0] Cover = cover_mask(check);
    assign syndrome[check] = code[DATA_W+check] ^ (^(code[DATA_W-1:0] & Cover));
  end

  assign parity_odd = ^code;

  // Flag syndromes past the last codeword position
  if (LastPosition == 2 ** HammingWidth - 1) begin : gen_full_range
    assign syndrome_in_range = 1'b1;
  end else begin : gen_short_range
    assign syndrome_in_range = syndrome <= HammingWidth'(LastPosition);
  end

  // Decode flipped data bit
  for (genvar index = 0; index < DATA_W; index++) begin : gen_data_flip
    localparam logic [HammingWidth-1:0] Position = data_position(index);
    assign flip[index] = parity_odd && syndrome == Position;
  end

  // Decode flipped check bit
  for (genvar check = 0; check < HammingWidth; check++) begin : gen_check_flip
    assign flip[DATA_W+check] = parity_odd && syndrome == HammingWidth'(1 << check);
  end

  // An odd word with a zero syndrome has only its overall parity bit flipped.
  assign flip[DATA_W+HammingWidth] = parity_odd && syndrome == '0;

  // Classify
  assign single_error = parity_odd && syndrome_in_range;
  assign double_error = parity_odd ? !syndrome_in_range : syndrome != '0;

endmodule
