// Epoch stamp and in-flight counters

module apl_epoch_counter
  import apl_pkg::*;
#(
    // A lookup is counted from its intake register cycle to its last table read
    localparam int IN_FLIGHT_LIMIT = LastReadCycle + 1,
    localparam int COUNT_W = $clog2(IN_FLIGHT_LIMIT + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enter,
    input  logic                  advance,
    input  logic                  retire,
    input  logic [EpochWidth-1:0] retire_epoch,
    output logic [EpochWidth-1:0] current,
    output logic [    Epochs-1:0] busy
);

  logic [COUNT_W-1:0] count[Epochs];

  // Advance the epoch
  always_ff @(posedge clk) begin
    if (!rst_n) current <= '0;
    else if (advance) current <= current + EpochWidth'(1'b1);
  end

  // Count lookups per epoch
  for (genvar epoch = 0; epoch < Epochs; epoch++) begin : gen_epoch
    logic increment;
    logic decrement;
    logic [COUNT_W-1:0] count_next;

    assign increment  = enter && current == EpochWidth'(epoch);
    assign decrement  = retire && retire_epoch == EpochWidth'(epoch);

    assign count_next = count[epoch] + COUNT_W'(increment) - COUNT_W'(decrement);

    // Register busy from the next count, so that it leaves the front end from a flop
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[epoch] <= '0;
        busy[epoch]  <= 1'b0;
      end else begin
        count[epoch] <= count_next;
        busy[epoch]  <= count_next != '0;
      end
    end
  end

endmodule
