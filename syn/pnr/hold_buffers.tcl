# Hold repair buffer cap

# Lift the cap on inserted buffers from the stock 20% of the instances
# A unit with long clock wires to many macro data inputs reaches the stock cap before its hold
# margin, and the command queue, whose macro write inputs come straight from its ports, took 2,955
# buffers for 1,024 inputs, where a cap of 40% stopped it at 1,841.
rename repair_timing_helper apl_stock_repair_timing_helper
proc repair_timing_helper { args } {
  apl_stock_repair_timing_helper -max_buffer_percent 100 {*}$args
}
