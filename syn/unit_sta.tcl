# Slow-corner timing of one unit
source syn/units.tcl
source syn/budget.tcl
set unit $::env(APL_UNIT)
set fields [dict get [read_units syn/units.txt] $unit]
set out $::env(APL_SYNTH_DIR)
set period_ps $::env(APL_PERIOD_PS)

foreach lef $::env(APL_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$unit.v
link_design apl_unit_$unit

# Clock and port budget
apl_port_budget $period_ps [dict get $fields registered] {} 0

# Buffer high-fanout nets before timing
# Yosys leaves the nets that fan out to many macro pins unbuffered, and placement would buffer them.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0

# Time data pins only
# Reset timing is left to placement, which builds its buffer tree.
set_false_path -from [get_ports rst_n]

# Size and buffer failing paths, as the module runs of make synth and the layout flow do
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
repair_timing -setup -repair_tns 0 -skip_last_gasp

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -format end
with_output_to_variable worst {
  report_checks -path_delay max -fields {fanout cap slew}
}
puts $worst

# Summarize the worst path
# Lines with a fanout are the start and every cell output after it.
regexp {Startpoint: (\S+)} $worst -> startpoint
regexp {Endpoint: (\S+)} $worst -> endpoint
set levels [expr {[regexp -all -line {^\s+\d+(\s+-?[\d.]+){4} [v^] } $worst] - 1}]
if {[llength [dict get $fields parts]]} {
  puts "black-box parts ($unit): [join [dict get $fields parts] {, }], paths through them not timed"
}
puts [format "worst setup slack (%s): %.1f ps, %s to %s, %d logic levels" $unit \
  [worst_slack -max] $startpoint $endpoint $levels]
