// Popcount and priority encoder testbench wrapper

module apl_select_tb (
    input  logic [ 3:0] select,
    input  logic [63:0] bits,
    output logic [ 6:0] count,
    output logic        found,
    output logic [ 5:0] index
);

  localparam int Counters = 4;
  localparam int CountWidths[Counters] = '{1, 5, 16, 64};
  localparam int Encoders = 9;
  localparam int EncoderWidths[Encoders] = '{1, 2, 2, 3, 16, 16, 37, 37, 64};
  localparam bit EncoderLowestFirst[Encoders] = '{1, 0, 1, 1, 0, 1, 0, 1, 1};

  logic [6:0] counter_count[Counters];
  logic encoder_found[Encoders];
  logic [5:0] encoder_index[Encoders];

  // Count at every width
  for (genvar counter = 0; counter < Counters; counter++) begin : gen_counter
    localparam int Width = CountWidths[counter];

    logic [$clog2(Width+1)-1:0] total;

    apl_popcount #(
        .WIDTH(Width)
    ) u_popcount (
        .bits (bits[Width-1:0]),
        .count(total)
    );

    assign counter_count[counter] = {{(7 - $bits(total)) {1'b0}}, total};
  end

  // Encode at every width and order
  for (genvar encoder = 0; encoder < Encoders; encoder++) begin : gen_encoder
    localparam int Width = EncoderWidths[encoder];

    logic [((Width > 1) ? $clog2(Width) : 1)-1:0] position;

    apl_prio_enc #(
        .WIDTH       (Width),
        .LOWEST_FIRST(EncoderLowestFirst[encoder])
    ) u_prio_enc (
        .request(bits[Width-1:0]),
        .found  (encoder_found[encoder]),
        .index  (position)
    );

    assign encoder_index[encoder] = {{(6 - $bits(position)) {1'b0}}, position};
  end

  // Show the selected instances
  always_comb begin
    count = '0;
    found = 1'b0;
    index = '0;
    for (int counter = 0; counter < Counters; counter++) begin
      if (select == 4'(counter)) count = counter_count[counter];
    end
    for (int encoder = 0; encoder < Encoders; encoder++) begin
      if (select == 4'(encoder)) begin
        found = encoder_found[encoder];
        index = encoder_index[encoder];
      end
    end
  end

endmodule
