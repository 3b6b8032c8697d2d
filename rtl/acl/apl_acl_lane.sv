// SECDED lane select and merge

module apl_acl_lane #(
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

  logic [Lanes-1:0][LaneBits-1:0] slices;
  logic [Lanes-1:0][WIDTH-1:0] replaced;

  for (genvar index = 0; index < Lanes; index++) begin : gen_lane
    localparam int unsigned Width = lane_width(index);
    localparam int unsigned Base = lane_base(index);

    // Take the lane's bits, zero-extended
    assign slices[index] = LaneBits'(word[Base+:Width]);

    // Put new bits in the lane and keep or clear the others
    always_comb begin
      replaced[index] = zero_others ? '0 : word;
      replaced[index][Base+:Width] = new_data[Width-1:0];
    end
  end

  always_comb begin
    lane_data = '0;
    merged = word;
    for (int index = 0; index < Lanes; index++) begin
      if (32'(lane) == index) begin
        lane_data = slices[index];
        merged = replaced[index];
      end
    end
  end

endmodule
