// Internal bitmap match

module apl_internal_match
  import apl_pkg::*;
  import apl_walk_pkg::*;
(
    input  logic [      InternalBits-1:0] internal,
    input  logic [            Stride-1:0] nibble,
    output logic                          hit,
    output logic [InternalCountWidth-1:0] offset
);

  logic [Levels-1:0] level_hit;
  logic [InternalCountWidth-1:0] level_count[Levels];

  // Count the set bits below each level's position
  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned LevelBase = (1 << level) - 1;

    logic [Stride-1:0] position;
    logic [InternalBits-1:0] below;
    logic [InternalBits-1:0] at;

    assign position = Stride'(LevelBase + (int'(nibble) >> (Stride - level)));

    always_comb begin
      for (int index = 0; index < InternalBits; index++) begin
        below[index] = internal[index] && (index < int'(position));
        at[index] = internal[index] && (index == int'(position));
      end
    end

    assign level_hit[level] = |at;

    apl_popcount #(
        .WIDTH(InternalBits)
    ) u_count (
        .bits (below),
        .count(level_count[level])
    );
  end

  // Take the longest level that matches
  always_comb begin
    hit = 1'b0;
    offset = '0;
    for (int level = 0; level < Levels; level++) begin
      if (level_hit[level]) begin
        hit = 1'b1;
        offset = level_count[level];
      end
    end
  end

endmodule
