// Model of fakeram7_128x64

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input logic [6:0] addr_in,
    input logic we_in,
    input logic [63:0] wd_in,
    input logic clk,
    input logic ce_in
);

  logic [63:0] mem[128];

  // Write word, read old contents
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
