# Slow-corner timing of one unit
source syn/units.tcl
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
# Each unit is timed alone, so a port gets 30% of the period on the far side. An input that the
# neighbouring unit drives straight from a flop gets 10%, its clock-to-output delay and wire.
set clock_port [get_ports clk]
create_clock -name clk -period $period_ps $clock_port
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set late_inputs {}
set registered_inputs {}
foreach port $data_inputs {
  set name [get_full_name $port]
  set registered 0
  foreach prefix [dict get $fields registered] {
    if {[string first $prefix $name] == 0} {
      set registered 1
    }
  }
  if {$registered} {
    lappend registered_inputs $port
  } else {
    lappend late_inputs $port
  }
}
set budget [expr {0.3 * $period_ps}]
set_input_delay -clock clk -max $budget $late_inputs
if {[llength $registered_inputs]} {
  set_input_delay -clock clk -max [expr {0.1 * $period_ps}] $registered_inputs
}
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Buffer high-fanout nets before timing
# Yosys leaves the nets that fan out to many macro pins unbuffered, and placement would buffer them.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 16 [current_design]
repair_design -pre_placement -buffer_gain 4.0

# Time data pins only
# Reset timing is left to placement, which builds its buffer tree.
set_false_path -from [get_ports rst_n]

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
