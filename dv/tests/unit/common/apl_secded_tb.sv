// SECDED testbench wrapper

module apl_secded_tb (
    input  logic [  2:0] select,
    input  logic [127:0] data,
    input  logic [136:0] error_mask,
    output logic [136:0] code,
    output logic [127:0] decoded,
    output logic         single_error,
    output logic         double_error
);

  localparam int Lanes = 5;
  localparam int DataWidths[Lanes] = '{8, 21, 64, 66, 128};

  logic [136:0] lane_code[Lanes];
  logic [127:0] lane_decoded[Lanes];
  logic lane_single[Lanes];
  logic lane_double[Lanes];

  // Encode, flip and decode at every width
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    localparam int DataWidth = DataWidths[lane];
    localparam int CodeWidth = DataWidth + $clog2(DataWidth + $clog2(DataWidth + 1) + 1) + 1;

    logic [CodeWidth-1:0] encoded;
    logic [CodeWidth-1:0] received;
    logic [DataWidth-1:0] corrected;

    apl_secded_enc #(
        .DATA_W(DataWidth)
    ) u_enc (
        .data(data[DataWidth-1:0]),
        .code(encoded)
    );

    assign received = encoded ^ error_mask[CodeWidth-1:0];

    apl_secded_dec #(
        .DATA_W(DataWidth)
    ) u_dec (
        .code        (received),
        .data        (corrected),
        .single_error(lane_single[lane]),
        .double_error(lane_double[lane])
    );

    assign lane_code[lane] = {{(137 - CodeWidth) {1'b0}}, encoded};
    assign lane_decoded[lane] = {{(128 - DataWidth) {1'b0}}, corrected};
  end

  // Show the selected width
  always_comb begin
    code = '0;
    decoded = '0;
    single_error = 1'b0;
    double_error = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (select == 3'(lane)) begin
        code = lane_code[lane];
        decoded = lane_decoded[lane];
        single_error = lane_single[lane];
        double_error = lane_double[lane];
      end
    end
  end

endmodule
