# Chip clock and port constraints (times in ps)
source syn/budget.tcl
set period_ps $::env(APL_PERIOD_PS)
set clock_port [get_ports clk]
create_clock -name clk -period $period_ps $clock_port

# Leave a fifth of the period outside the block on every port
# m_axis_res_tready reaches s_axis_req_tready through the result stage's credit return and the
# intake's ready, the one path from an input to an output, which these delays leave 1,666 ps.
set outside [expr {$apl_share(chip) * $period_ps}]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk -max $outside $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max $outside [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]
