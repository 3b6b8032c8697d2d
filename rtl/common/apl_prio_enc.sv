// Priority encoder

module apl_prio_enc #(
    parameter int WIDTH = 16,
    parameter bit LOWEST_FIRST = 1'b1,
    localparam int IndexWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [     WIDTH-1:0] request,
    output logic                  found,
    output logic [IndexWidth-1:0] index
);

  localparam int Levels = $clog2(WIDTH);

  if (WIDTH == 1) begin : gen_single
    assign found = request[0];
    assign index = '0;
  end else begin : gen_tree
    // Merge aligned blocks, one index bit per level
    for (genvar level = 1; level <= Levels; level++) begin : gen_level
      localparam int Nodes = (WIDTH + 2 ** level - 1) / 2 ** level;
      localparam int Children = (WIDTH + 2 ** (level - 1) - 1) / 2 ** (level - 1);

      logic node_found[Nodes];
      logic [level-1:0] node_index[Nodes];

      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        if (level == 1 && 2 * node + 1 < WIDTH) begin : gen_pair
          assign node_found[node] = request[2*node] || request[2*node+1];
          assign node_index[node] = LOWEST_FIRST ? !request[2*node] : request[2*node+1];
        end else if (level == 1) begin : gen_bit
          assign node_found[node] = request[2*node];
          assign node_index[node] = 1'b0;
        end else if (2 * node + 1 < Children) begin : gen_merge
          logic low_found;
          logic high_found;
          logic take_high;

          assign low_found = gen_level[level-1].node_found[2*node];
          assign high_found = gen_level[level-1].node_found[2*node+1];
          assign take_high = LOWEST_FIRST ? !low_found : high_found;
          assign node_found[node] = low_found || high_found;
          assign node_index[node] = take_high ? {1'b1, gen_level[level-1].node_index[2*node+1]} :
              {1'b0, gen_level[level-1].node_index[2*node]};
        end else begin : gen_pass
          assign node_found[node] = gen_level[level-1].node_found[2*node];
          assign node_index[node] = {1'b0, gen_level[level-1].node_index[2*node]};
        end
      end
    end

    assign found = gen_level[Levels].node_found[0];
    assign index = gen_level[Levels].node_index[0];
  end

endmodule
