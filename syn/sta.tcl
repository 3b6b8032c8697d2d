# Slow-corner timing of the whole chip
source syn/units.tcl
source syn/modules.tcl
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set units [read_units syn/units.txt]
set tree [read_modules $out/$build.modules]

# Link the buffered module netlists, or the top netlist over the timing models of its children
# The models view keeps a chip that does not fit in memory timeable. Paths inside a child are
# then timed only against its port budget, in the child's own repair run.
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  read_liberty $lib
}
set view $::env(APL_STA_VIEW)
puts "synth: linking the $build build from $view"
if {$view eq "models"} {
  foreach child [dict get $tree apl_top children] {
    read_liberty $out/$build/$child.model.lib
  }
  read_verilog $out/$build/apl_top.v
} else {
  dict for {name fields} $tree {
    read_verilog $out/$build/$name.v
  }
}
link_design -no_black_boxes apl_top
read_sdc syn/constraints.sdc

# Write the linked netlist for the gate-level checks
set netlist [open $out/$build.v w]
dict for {name fields} $tree {
  set file [open $out/$build/$name.v]
  fcopy $file $netlist
  close $file
}
close $netlist

# Time data pins only
# Placement builds the reset tree, so the reset delay before placement means nothing yet.
set_false_path -from [get_ports rst_n]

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
    set owner [string map {/ . \\ {}} [file dirname $name]]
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
# The counts come from the buffered netlist of every kept module.
proc count_module {name} {
  global out build counts
  if {![info exists counts($name)]} {
    set file [open $out/$build/$name.count]
    set cells 0
    set flops 0
    foreach line [split [string trim [read $file]] \n] {
      lassign $line key value
      switch -- $key {
        child {
          lassign [count_module $value] child_cells child_flops
          incr cells $child_cells
          incr flops $child_flops
        }
        cells {
          incr cells $value
        }
        flops {
          incr flops $value
        }
        default {
          error "unparsed line in $name.count: $line"
        }
      }
    }
    close $file
    set counts($name) [list $cells $flops]
  }
  return $counts($name)
}

# Count cells and flops per unit
puts "synth: counting cells of the $build build"
dict for {unit fields} $units {
  set name [module_name [unit_module $fields]]
  if {[catch {count_module $name} result]} {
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
proc list_paths {path_ends} {
  set rows {}
  foreach path_end $path_ends {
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
proc print_paths {rows} {
  foreach row $rows {
    lassign $row slack levels crossing owners start end
    puts [format "%9.1f %6d %-8s %s" $slack $levels $crossing $owners]
    puts [format "%25s from %s" "" $start]
    puts [format "%25s to   %s" "" $end]
  }
}

puts "synth: timing the $build build"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}
set worst [worst_slack -max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0]]
# Keep the worst path of each pair of start and end units
# One register bank can fail at thousands of endpoints over the same logic, so the list shows the
# worst path per pair, up to 200 pairs, drawn from every failing endpoint (at least 2,000).
proc pin_owner {pin} {
  if {[get_property $pin is_port]} {
    return apl_top
  }
  return [unit_of [file dirname [get_full_name $pin]]]
}

set count [expr {max(2000, $failing)}]
set pairs {}
foreach path_end [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack] {
  set pair "[pin_owner [get_property $path_end startpoint]]>[pin_owner [get_property $path_end endpoint]]"
  if {![dict exists $pairs $pair]} {
    dict set pairs $pair $path_end
    if {[dict size $pairs] == 200} {
      break
    }
  }
}
puts "worst path per start and end unit ($build): [dict size $pairs] pairs"
puts [format "%9s %6s %-8s %s" slack levels ports "units, start and end"]
print_paths [list_paths [dict values $pairs]]

# Report the worst write-data path into each macro
# A one-slice bank encodes a maintenance write in its grant cycle, so the path from the engine
# through the SECDED encoder to the macro crosses a unit port.
set macro_rows {}
foreach instance [get_cells -hierarchical * -filter "ref_name =~ fake*"] {
  set pins {}
  foreach pin [get_pins -of_objects $instance] {
    if {[string match wd_in* [get_property $pin lib_pin_name]]} {
      lappend pins $pin
    }
  }
  if {[llength $pins]} {
    lappend macro_rows {*}[list_paths [find_timing_paths -path_delay max -to $pins \
      -group_path_count 1 -endpoint_path_count 1]]
  }
}
puts "write data into macros ($build): [llength $macro_rows] macros, worst 10"
print_paths [lrange [lsort -real -index 0 $macro_rows] 0 9]

# Report the worst endpoint slack of every unit
# Register data pins and top outputs are the endpoints; macro pins are left to the paths above.
foreach {unit instance} $unit_paths {
  set unit_slack($unit) INF
}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || $slack > 1e29} {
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
  if {$slack ne "INF"} {
    set slack [format %.1f $slack]
  }
  puts [format "%-18s %12s" $unit $slack]
}
puts "failing endpoints ($build): $failing"
puts [format "worst setup slack (%s): %.1f ps" $build $worst]

# Report the credit bypass, the one path from an input to an output
set bypass [find_timing_paths -path_delay max -from [get_ports m_axis_res_tready] \
  -to [get_ports s_axis_req_tready]]
if {![llength $bypass]} {
  error "no timed path from m_axis_res_tready to s_axis_req_tready"
}
puts [format "credit bypass slack (%s): %.1f ps" $build [get_property [lindex $bypass 0] slack]]
