// Epoch counter checker

module apl_epoch_counter_chk
  import apl_pkg::*;
#(
    parameter int IN_FLIGHT_LIMIT = LastReadCycle + 1,
    parameter int COUNT_W = $clog2(IN_FLIGHT_LIMIT + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enter,
    input logic                  advance,
    input logic                  retire,
    input logic [EpochWidth-1:0] retire_epoch,
    input logic [EpochWidth-1:0] current,
    input logic [   COUNT_W-1:0] count       [Epochs]
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  // Never enter a lookup and a token together
  assert property (!(enter && advance))
  else $error("lookup and epoch token entered together");

  // Change the epoch only on a token
  assert property (1'b1 |=> current == $past(current) + EpochWidth'($past(advance)))
  else $error("epoch %0d changed without a token", current);

  for (genvar epoch = 0; epoch < Epochs; epoch++) begin : gen_epoch
    // Never retire from an empty epoch
    assert property (retire && retire_epoch == EpochWidth'(epoch) |-> count[epoch] != '0)
    else $error("epoch %0d retired a lookup it did not hold", epoch);

    // Never count more lookups than the pipeline holds
    assert property (count[epoch] <= COUNT_W'(IN_FLIGHT_LIMIT))
    else $error("epoch %0d holds %0d lookups", epoch, count[epoch]);

    assert property (
        enter && current == EpochWidth'(epoch) && count[epoch] == COUNT_W'(IN_FLIGHT_LIMIT)
        |-> retire && retire_epoch == EpochWidth'(epoch))
    else $error("epoch %0d counter overflows", epoch);
  end

  // Cover the epoch wrap
  cover_epoch_wrap :
  cover property (advance && current == '1);

endmodule
