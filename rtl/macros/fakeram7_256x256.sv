// Model of fakeram7_256x256

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [255:0] wd_in,
    input logic clk,
    input logic ce_in
);

  logic [255:0] mem[256];

  // Write word, read old contents
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
