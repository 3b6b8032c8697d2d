# Slow-corner timing of the synthesized netlist
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)

foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$build.v
link_design apl_top
read_sdc syn/constraints.sdc

# Time data pins only
# The reset net has no buffer tree before placement, so its fanout delay means nothing yet.
set_false_path -from [get_ports rst_n]

puts "worst paths ($build)"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew}
report_tns
report_wns
puts "worst setup slack ($build): [format %.1f [worst_slack -max]] ps"
