// Skid buffer

module apl_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic push;
  logic load;
  logic skid_valid;
  logic [WIDTH-1:0] skid_data;

  assign push = in_valid && in_ready;
  assign load = !out_valid || out_ready;

  // Fill output first, park in skid while stalled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (load) begin
        out_valid  <= skid_valid || push;
        skid_valid <= 1'b0;
      end else if (push) begin
        skid_valid <= 1'b1;
      end
      in_ready <= load || !(skid_valid || push);
    end
  end

  // Steer data into output or skid
  always_ff @(posedge clk) begin
    if (load && skid_valid) out_data <= skid_data;
    else if (load && push) out_data <= in_data;
    if (!load && push) skid_data <= in_data;
  end

endmodule
