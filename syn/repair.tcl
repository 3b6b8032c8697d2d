# Buffering and sizing of one module
source syn/units.tcl
source syn/budget.tcl
source syn/modules.tcl
source syn/views.tcl
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set period_ps $::env(APL_PERIOD_PS)
set name $::env(APL_MODULE)
set directory $out/$build
set tree [read_modules $out/$build.modules]
set module [dict get $tree $name module]
set children [dict get $tree $name children]
set start [clock seconds]

# Load cells, macros and the views of the kept children
foreach lef $::env(APL_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  read_liberty $lib
}
foreach child $children {
  read_liberty $directory/$child.lib
  read_lef $directory/$child.lef
}
read_verilog $directory/$name.mapped.v
link_design $name

# Constrain the top as the chip and every other module by its port budget
# A module that holds a layout unit takes that unit's registered inputs.
if {$name eq "apl_top"} {
  read_sdc syn/constraints.sdc
} else {
  set registered {}
  dict for {unit fields} [read_units syn/units.txt] {
    if {"[dict get $fields module]\$apl_top.[dict get $fields instance]" eq $module} {
      set registered [dict get $fields registered]
    }
  }
  apl_port_budget $period_ps $registered {} 0
}

# Time data pins only
# Placement builds the reset tree, so the reset delay of a module netlist means nothing yet.
set_false_path -from [get_ports -quiet rst_n]
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl

# Drive constant nets from tie cells
# Without them OpenROAD writes the constants as the undriven nets zero_ and one_.
insert_tiecells TIELOx1_ASAP7_75t_R/L -prefix tie_zero_
insert_tiecells TIEHIx1_ASAP7_75t_R/H -prefix tie_one_

# Buffer high-fanout nets, then size and buffer failing paths
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 16 [current_design]
repair_design -pre_placement
set before [worst_slack -max]
repair_timing -setup -repair_tns 0 -skip_last_gasp
puts [format "repair: %s worst setup slack %.1f ps before sizing, %.1f ps after" $name $before \
  [worst_slack -max]]
report_checks -path_delay max -fields {fanout cap slew}

# Count own cells and flops, leaving the children to their own counts
set cells 0
set flops 0
set file [open $directory/$name.count w]
foreach instance [get_cells *] {
  set master [get_property [get_property $instance liberty_cell] name]
  if {$master in $children} {
    puts $file "child $master"
    continue
  }
  incr cells
  if {[regexp {^(ASYNC_)?DFF} $master]} {
    incr flops
  }
}
puts $file "cells $cells\nflops $flops"
close $file

# Write the netlist and the child views for the parent
# The parent sees the module as a block with pins and no timing arcs, so that its own run buffers
# and sizes only its own logic. Paths through the module are timed in the linked chip.
write_verilog $directory/$name.v
if {$name ne "apl_top"} {
  write_child_views $name $directory

  # Timing model for a chip timed from the models view
  if {[info exists ::env(APL_STA_VIEW)] && $::env(APL_STA_VIEW) eq "models"} {
    write_timing_model -library_name ${name}_model -cell_name $name $directory/$name.model.lib
  }
}
puts "repair: $name ($cells cells, $flops flops) done in [expr {[clock seconds] - $start}] s"
