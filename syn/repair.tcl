# Buffering and sizing of one module
source syn/units.tcl
source syn/budget.tcl
source syn/modules.tcl
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set period_ps $::env(APL_PERIOD_PS)
set name $::env(APL_MODULE)
set directory $out/$build
set tree [read_modules $out/$build.modules]
set module [dict get $tree $name module]
set children [dict get $tree $name children]
set start [clock seconds]

# Load cells, macros and the timing models of the kept children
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
  set_port_budget $period_ps $registered
}
set_false_path -from [get_ports -quiet rst_n]
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl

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
  set buses {}
  set scalars {}
  foreach port [get_ports *] {
    set pin [get_full_name $port]
    set direction [get_property $port direction]
    if {[regexp {^(.*)\[([0-9]+)\]$} $pin -> base index]} {
      if {[dict exists $buses $base]} {
        lassign [dict get $buses $base] direction low high
        dict set buses $base [list $direction [expr {min($low, $index)}] [expr {max($high, $index)}]]
      } else {
        dict set buses $base [list $direction $index $index]
      }
    } else {
      dict set scalars $pin $direction
    }
  }

  # Liberty view
  set file [open $directory/$name.lib w]
  puts $file "library ($name) {\n  delay_model : table_lookup;\n  time_unit : \"1ps\";"
  puts $file "  voltage_unit : \"1V\";\n  current_unit : \"1mA\";\n  capacitive_load_unit (1,ff);"
  puts $file "  pulling_resistance_unit : \"1kohm\";\n  leakage_power_unit : \"1pW\";"
  puts $file "  nom_process : 1;\n  nom_voltage : 0.63;\n  nom_temperature : 100;"
  set types {}
  dict for {base fields} $buses {
    lassign $fields direction low high
    if {"${low}_$high" ni $types} {
      lappend types ${low}_$high
      puts $file "  type (bus_${low}_$high) {\n    base_type : array;\n    data_type : bit;"
      puts $file "    bit_width : [expr {$high - $low + 1}];\n    bit_from : $high;\n    bit_to : $low;"
      puts $file "    downto : true;\n  }"
    }
  }
  puts $file "  cell ($name) {\n    area : 1;\n    is_macro_cell : true;"
  dict for {pin direction} $scalars {
    puts $file "    pin (\"$pin\") {\n      direction : $direction;"
    if {$direction eq "input"} {
      puts $file "      capacitance : 1;"
    }
    if {$pin eq "clk"} {
      puts $file "      clock : true;"
    }
    puts $file "    }"
  }
  dict for {base fields} $buses {
    lassign $fields direction low high
    puts $file "    bus (\"$base\") {\n      bus_type : bus_${low}_$high;\n      direction : $direction;"
    if {$direction eq "input"} {
      puts $file "      capacitance : 1;"
    }
    puts $file "    }"
  }
  puts $file "  }\n}"
  close $file

  # LEF view, because OpenROAD wants a LEF master for every Liberty cell
  set file [open $directory/$name.lef w]
  puts $file "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $file "MACRO $name\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 1 BY 1 ;"
  foreach port [get_ports *] {
    set pin [get_full_name $port]
    set direction [string toupper [get_property $port direction]]
    puts $file "  PIN $pin\n    DIRECTION $direction ;\n    USE SIGNAL ;\n    PORT\n      LAYER M4 ;"
    puts $file "        RECT 0 0 0.024 0.024 ;\n    END\n  END $pin"
  }
  puts $file "END $name\n\nEND LIBRARY"
  close $file

  # Timing model for a chip timed from the models view
  if {[info exists ::env(APL_STA_VIEW)] && $::env(APL_STA_VIEW) eq "models"} {
    write_timing_model -library_name ${name}_model -cell_name $name $directory/$name.model.lib
  }
}
puts "repair: $name ($cells cells, $flops flops) done in [expr {[clock seconds] - $start}] s"
