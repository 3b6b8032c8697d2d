# Slow-corner timing of the whole chip
source syn/units.tcl
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set units [read_units syn/units.txt]

# Link the module netlists
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  read_liberty $lib
}
foreach netlist [lsort [glob $out/$build/*.v]] {
  read_verilog $netlist
}
link_design apl_top
read_sdc syn/constraints.sdc

# Time data pins only
# The reset net has no buffer tree before placement, so its fanout delay means nothing yet.
set_false_path -from [get_ports rst_n]

# Leave high-fanout nets unbuffered
# OpenROAD flattens the chip into its database, and its repair_design on the 1/16-scale chip ran
# out of the memory a shared machine allows. OpenSTA times the hierarchical netlist instead, so
# paths through wide fanouts (macro address and enable nets) are pessimistic here. The unit runs
# buffer those nets.

# Name the unit that holds an instance
# Flat names use / between kept modules and . inside flattened ones, and units.txt uses . only.
proc unit_of {name} {
  global unit_paths
  set path [string map {/ . \\ {}} $name]
  set owner ""
  set length 0
  foreach {unit instance} $unit_paths {
    if {[string length $instance] > $length && [string first "$instance." $path] == 0} {
      set owner $unit
      set length [string length $instance]
    }
  }
  if {$owner eq ""} {
    set owner [string map {\\ {}} [file dirname $name]]
    if {$owner eq "."} {
      set owner apl_top
    }
  }
  return $owner
}
set unit_paths {}
dict for {unit fields} $units {
  if {[lsearch -exact $unit_paths [dict get $fields instance]] < 0} {
    lappend unit_paths $unit [dict get $fields instance]
  }
}

# Count cells and flops of a module and the modules below it
# The counts come from the Yosys report of every kept module, before OpenROAD adds buffers.
proc count_module {module} {
  global out build counts
  if {![info exists counts($module)]} {
    set name [regsub -all {[^A-Za-z0-9_]+} [regsub {\$apl_top\.} $module _] _]
    set file [open $out/$build/$name.stat]
    set cells 0
    set flops 0
    foreach line [split [read $file] \n] {
      if {![regexp {^\s+(\d+)\s+(\S+)$} $line -> count type]} {
        continue
      }
      if {[string match {*$apl_top*} $type]} {
        lassign [count_module $type] child_cells child_flops
        incr cells [expr {$count * $child_cells}]
        incr flops [expr {$count * $child_flops}]
      } elseif {[regexp {_ASAP7_|^fake} $type]} {
        incr cells $count
        if {[regexp {^(ASYNC_)?DFF} $type]} {
          incr flops $count
        }
      }
    }
    close $file
    set counts($module) [list $cells $flops]
  }
  return $counts($module)
}

# Count cells and flops per unit
puts "synth: counting cells of the $build build"
dict for {unit fields} $units {
  set module [unit_module $fields]
  if {[catch {count_module $module} result]} {
    puts "synth: unit $unit is not a kept module of the $build build ($result)"
    exit 1
  }
  lassign $result unit_cells($unit) unit_flops($unit)
}
lassign [count_module apl_top] total_cells total_flops
puts [format "%-18s %-36s %9s %8s" unit instance cells flops]
foreach {unit instance} $unit_paths {
  puts [format "%-18s %-36s %9d %8d" $unit $instance $unit_cells($unit) $unit_flops($unit)]
}
puts [format "%-18s %-36s %9d %8d" chip apl_top $total_cells $total_flops]

# List the worst paths, one per endpoint
# A path crosses unit ports when its cells belong to more than one unit or to the glue between them.
proc list_paths {count} {
  set rows {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
      -sort_by_slack] {
    set start_pin [get_property $path_end startpoint]
    set end_pin [get_property $path_end endpoint]
    set start_name [get_full_name $start_pin]
    set start_cell [file dirname $start_name]
    set levels 0
    set owners {}
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set name [get_full_name $pin]
      if {[get_property $pin is_port]} {
        set owner apl_top
      } else {
        set owner [unit_of [file dirname $name]]
        if {[get_property $pin direction] eq "output" && [file dirname $name] ne $start_cell} {
          incr levels
        }
      }
      if {[lindex $owners end] ne $owner} {
        lappend owners $owner
      }
    }
    set crossing [expr {[llength [lsort -unique $owners]] > 1 ? "crosses" : "inside"}]
    lappend rows [list [get_property $path_end slack] $levels $crossing [join $owners >] \
      $start_name [get_full_name $end_pin]]
  }
  return $rows
}

# Report the worst paths and every failing endpoint
puts "synth: timing the $build build"
report_checks -path_delay max -fields {fanout cap slew}
set worst [worst_slack -max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0]]
set count [expr {max(10, min($failing, 200))}]
puts [format "%9s %6s %-8s %s" slack levels ports "units, start and end"]
foreach row [list_paths $count] {
  lassign $row slack levels crossing owners start end
  puts [format "%9.1f %6d %-8s %s" $slack $levels $crossing $owners]
  puts [format "%25s from %s" "" $start]
  puts [format "%25s to   %s" "" $end]
}

# Report the worst endpoint slack of every unit
# Register data pins and top outputs are the endpoints; macro pins are left to the paths above.
foreach {unit instance} $unit_paths {
  set unit_slack($unit) INF
}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack]} {
    continue
  }
  set owner [unit_of [file dirname [get_full_name $pin]]]
  if {[info exists unit_slack($owner)] && ($unit_slack($owner) eq "INF" || $slack < $unit_slack($owner))} {
    set unit_slack($owner) $slack
  }
}
puts [format "%-18s %12s" unit "worst slack"]
foreach {unit instance} $unit_paths {
  set slack $unit_slack($unit)
  puts [format "%-18s %12s" $unit [expr {$slack eq "INF" ? $slack : [format %.1f $slack]}]]
}
puts "failing endpoints ($build): $failing"
puts [format "worst setup slack (%s): %.1f ps" $build $worst]
