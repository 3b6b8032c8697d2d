// Parallel CRC

module apl_crc #(
    parameter int unsigned DATA_W = 320,
    parameter logic [31:0] POLY = 32'h04C11DB7,
    parameter int unsigned OUT_W = 32
) (
    input  logic [DATA_W-1:0] data,
    output logic [ OUT_W-1:0] crc
);

  localparam int unsigned CrcWidth = 32;

  typedef logic [CrcWidth-1:0][DATA_W-1:0] matrix_t;

  // Shift data in most significant bit first, with no reflection and no final XOR
  function automatic logic [CrcWidth-1:0] serial_crc(input logic [DATA_W-1:0] value,
                                                     input logic [CrcWidth-1:0] init);
    logic [CrcWidth-1:0] state;
    logic feedback;
    state = init;
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      feedback = state[CrcWidth-1] ^ value[bit_index];
      state = {state[CrcWidth-2:0], 1'b0} ^ (feedback ? POLY : '0);
    end
    return state;
  endfunction

  // Derive the XOR matrix from unit vectors, because the CRC is linear in the data
  function automatic matrix_t crc_matrix();
    matrix_t matrix;
    logic [CrcWidth-1:0] column;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = serial_crc(DATA_W'(1) << bit_index, '0);
      for (int out_index = 0; out_index < CrcWidth; out_index++) begin
        matrix[out_index][bit_index] = column[out_index];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = crc_matrix();
  localparam logic [CrcWidth-1:0] InitTerm = serial_crc('0, '1);

  // Reduce each output bit as one XOR tree
  for (genvar out_index = 0; out_index < OUT_W; out_index++) begin : gen_bit
    assign crc[out_index] = ^(data & Matrix[out_index]) ^ InitTerm[out_index];
  end

endmodule
