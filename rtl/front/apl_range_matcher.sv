// Port range matcher

module apl_range_matcher
  import apl_pkg::*;
#(
    localparam int INDEX_W = $clog2(RangeEntries)
) (
    input logic clk,
    input logic rst_n,

    // Shadow table write
    input logic                           write_valid,
    input logic             [INDEX_W-1:0] write_index,
    input apl_range_entry_t               write_entry,

    // Audit read of the active copy
    input  logic             [INDEX_W-1:0] read_index,
    output apl_range_entry_t               read_entry,

    // Commit token and lookup in the intake register
    input  logic                   swap,
    input  logic [  PortWidth-1:0] port,
    output logic [RangeLabels-1:0] labels
);

  apl_range_entry_t shadow[RangeEntries];
  apl_range_entry_t active[RangeEntries];
  logic [RangeEntries-1:0] reached;
  logic [RangeEntries-1:0] reached_q;
  logic region_found;
  logic [INDEX_W-1:0] region;

  // Write the shadow copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RangeEntries; entry++) shadow[entry] <= '0;
    end else if (write_valid) begin
      shadow[write_index] <= write_entry;
    end
  end

  // Swap in the shadow copy
  // The copy takes the shadow as it stood before this cycle's write, so a write
  // in the swap cycle belongs to the next swap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RangeEntries; entry++) active[entry] <= '0;
    end else if (swap) begin
      active <= shadow;
    end
  end

  assign read_entry = active[read_index];

  // Compare with every boundary
  always_comb begin
    for (int entry = 0; entry < RangeEntries; entry++) begin
      reached[entry] = active[entry].valid && port >= active[entry].boundary;
    end
  end

  always_ff @(posedge clk) begin
    reached_q <= reached;
  end

  // Encode the region
  apl_prio_enc #(
      .WIDTH       (RangeEntries),
      .LOWEST_FIRST(1'b0)
  ) u_region (
      .request(reached_q),
      .found  (region_found),
      .index  (region)
  );

  // Select the region labels
  // The labels come from the active copy one cycle after the compare. A swap lands only at
  // the end of a token's slot, so no lookup compares before a swap and selects after it.
  always_ff @(posedge clk) begin
    labels <= region_found ? active[region].labels : '0;
  end

endmodule
