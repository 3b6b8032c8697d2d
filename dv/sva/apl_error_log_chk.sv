// Error log checker

module apl_error_log_chk
  import apl_pkg::*;
#(
    parameter int LOG_COUNT_WIDTH = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [LOG_COUNT_WIDTH-1:0] log_count,
    input logic                       clear_single,
    input logic                       clear_double,
    input logic                       clear_dropped,
    input logic [               31:0] single_count,
    input logic [               31:0] double_count,
    input logic [               15:0] dropped
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  // Stay within the log depth
  assert property (log_count <= LOG_COUNT_WIDTH'(ErrorLogDepth))
  else $error("error log holds %0d entries", log_count);

  // Saturate counters instead of wrapping
  assert property (!clear_single |=> single_count >= $past(single_count))
  else $error("corrected error count wrapped");

  assert property (!clear_double |=> double_count >= $past(double_count))
  else $error("uncorrectable error count wrapped");

  assert property (!clear_dropped |=> dropped >= $past(dropped))
  else $error("dropped count wrapped");

endmodule
