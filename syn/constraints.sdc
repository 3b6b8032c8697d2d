# Clock and port constraints (times in ps)
set clock_port [get_ports clk]
create_clock -name clk -period 2780 $clock_port

# Leave a fifth of the period outside the block on every port
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk -max 556 $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max 556 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# Credit bypass
# m_axis_res_tready reaches s_axis_req_tready through the result stage's credit return and the
# intake's ready, the one path from an input to an output. The port delays above leave it 1,668 ps.
