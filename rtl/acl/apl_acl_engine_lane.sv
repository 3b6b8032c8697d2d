// SECDED lane select and merge

module apl_acl_engine_lane #(
    parameter int unsigned WIDTH = 670
) (
    input  logic [WIDTH-1:0] word,
    input  logic [      4:0] lane,
    // verilator lint_off UNUSEDSIGNAL
    // Bits above the lane width are ignored on write.
    input  logic [    127:0] new_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             zero_others,
    output logic [    127:0] lane_data,
    output logic [WIDTH-1:0] merged
);

  localparam int unsigned LaneBits = 128;
  localparam int unsigned Lanes = (WIDTH + LaneBits - 1) / LaneBits;

  // Split the word as the table bank does, lower lanes one bit wider
  function automatic int unsigned lane_width(input int unsigned index);
    return (WIDTH + Lanes - 1 - index) / Lanes;
  endfunction

  function automatic int unsigned lane_base(input int unsigned index);
    int unsigned base = 0;
    for (int unsigned below = 0; below < index; below++) base += lane_width(below);
    return base;
  endfunction

  function automatic int unsigned lane_of(input int unsigned position);
    int unsigned found = 0;
    for (int unsigned index = 1; index < Lanes; index++) begin
      if (position >= lane_base(index)) found = index;
    end
    return found;
  endfunction

  logic [Lanes-1:0]               selected;
  logic                           clear_others;
  logic [Lanes-1:0][LaneBits-1:0] slices;

  // Decode the lane once for every bit
  always_comb begin
    selected = '0;
    for (int index = 0; index < Lanes; index++) begin
      selected[index] = 32'(lane) == index;
    end
  end

  assign clear_others = zero_others && selected != '0;

  // Merge bit by bit, since every bit of the word belongs to one lane
  for (genvar position = 0; position < WIDTH; position++) begin : gen_bit
    localparam int unsigned Lane = lane_of(position);
    localparam int unsigned Offset = position - lane_base(Lane);

    assign merged[position] = selected[Lane] ? new_data[Offset] : word[position] && !clear_others;
  end

  // Gather the lane's bits, zero-extended
  for (genvar index = 0; index < Lanes; index++) begin : gen_lane
    assign slices[index] = LaneBits'(word[lane_base(index)+:lane_width(index)]);
  end

  always_comb begin
    lane_data = '0;
    for (int index = 0; index < Lanes; index++) begin
      if (selected[index]) lane_data = lane_data | slices[index];
    end
  end

endmodule
