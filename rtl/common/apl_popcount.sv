// Population count

module apl_popcount #(
    parameter int WIDTH = 16,
    localparam int CountWidth = $clog2(WIDTH + 1)
) (
    input logic [WIDTH-1:0] bits,
    output logic [CountWidth-1:0] count
);

  localparam int Levels = $clog2(WIDTH);

  // Widen one bit per level, except a top level that cannot reach a power of two
  function automatic int level_width(int level);
    return (level == Levels) ? CountWidth : level + 1;
  endfunction

  // Add pairs level by level
  for (genvar level = 0; level <= Levels; level++) begin : gen_level
    localparam int Nodes = (WIDTH + 2 ** level - 1) / 2 ** level;
    localparam int Children = (level > 0) ? (WIDTH + 2 ** (level - 1) - 1) / 2 ** (level - 1) : 0;
    localparam int Width = level_width(level);

    logic [Width-1:0] partial[Nodes];

    for (genvar node = 0; node < Nodes; node++) begin : gen_node
      if (level == 0) begin : gen_leaf
        assign partial[node] = bits[node];
      end else if (2 * node + 1 < Children) begin : gen_add
        logic [level-1:0] low;
        logic [level-1:0] high;

        assign low  = gen_level[level-1].partial[2*node];
        assign high = gen_level[level-1].partial[2*node+1];
        if (Width > level) begin : gen_carry
          assign partial[node] = {1'b0, low} + {1'b0, high};
        end else begin : gen_no_carry
          assign partial[node] = low + high;
        end
      end else begin : gen_pass
        assign partial[node] = {1'b0, gen_level[level-1].partial[2*node]};
      end
    end
  end

  assign count = gen_level[Levels].partial[0];

endmodule
