# Registered input check
source syn/units.tcl
set out $::env(APL_SYNTH_DIR)
set units [read_units syn/units.txt]
set only_build [expr {[info exists ::env(APL_BUILD)] ? $::env(APL_BUILD) : ""}]

# Write the JSON netlist of the loaded build and find where each module begins in it
# The JSON netlist numbers each net once, across the wires that are connected to each other. It
# is written once for the whole build, because a write of one selected module takes 0.4 s however
# small the module is.
proc index_modules {} {
  global out offsets
  yosys write_json -noscopeinfo $out/registered.json
  set starts {}
  foreach line [split [exec grep -b -E {^    "} $out/registered.json] \n] {
    if {![regexp {^(\d+):    "(.*)": \{$} $line -> offset name]} {
      error "unexpected module line $line in the JSON netlist"
    }
    lappend starts [subst -nocommands -novariables $name] $offset
  }
  lappend starts {} [file size $out/registered.json]
  set offsets {}
  for {set index 0} {$index < [llength $starts] - 2} {incr index 2} {
    lassign [lrange $starts $index [expr {$index + 3}]] name start - end
    dict set offsets $name [list $start [expr {$end - $start}]]
  }
}

# Read one module from the JSON netlist
# Only the ports, the drivers of every net and the connections of $buf cells and child instances
# are kept. The text is read line by line, because the tcllib JSON parser takes seconds for a
# large module.
proc read_module {module} {
  global out offsets
  if {![dict exists $offsets $module]} {
    error "module $module is not in the JSON netlist"
  }
  lassign [dict get $offsets $module] start length
  set handle [open $out/registered.json]
  fconfigure $handle -translation binary
  seek $handle $start
  set lines [split [read $handle $length] \n]
  close $handle

  set names {}
  set section {}
  set ports {}
  set cells {}
  set drivers {}
  foreach line $lines {
    set text [string trimleft $line]
    set split [string first {": } $text]
    if {[string index $text 0] ne "\"" || $split < 0} {
      continue
    }
    set key [subst -nocommands -novariables [string range $text 1 [expr {$split - 1}]]]
    set value [string trim [string range $text [expr {$split + 3}] end] {",}]
    switch [expr {[string length $line] - [string length $text]}] {
      4 {
        lappend names $key
      }
      6 {
        set section $key
        if {$section eq "netnames"} {
          break
        }
      }
      8 {
        set name $key
        set part {}
        set directions {}
      }
      10 {
        if {$section eq "ports"} {
          if {$key eq "bits"} {
            set value [string map {\" "" , ""} [string range $value 1 end-1]]
          }
          dict set ports $name $key $value
        } elseif {$section eq "cells" && $key eq "type"} {
          set type [subst -nocommands -novariables $value]
          set keep [expr {$type eq {$buf} || [string match {$memrd*} $type] ||
            [string match {*$apl_top.*} $type]}]
          dict set cells $name type $type
        } elseif {$value eq "\{"} {
          set part $key
        }
      }
      12 {
        if {$section ne "cells"} {
          continue
        }
        if {$part eq "parameters" && $key eq "CLK_ENABLE"} {
          dict set cells $name clocked [expr {[string first 1 $value] >= 0}]
        } elseif {$part eq "port_directions"} {
          dict set directions $key $value
        } elseif {$part eq "connections"} {
          set bits [string map {\" "" , ""} [string range $value 1 end-1]]
          if {$keep} {
            dict set cells $name connections $key $bits
          }
          if {![dict exists $directions $key]} {
            error "pin $key of cell $name in $module has no direction"
          }
          if {[dict get $directions $key] ne "input"} {
            set index 0
            foreach bit $bits {
              if {$bit ni {0 1 x z}} {
                dict lappend drivers $bit [list $name $key $index]
              }
              incr index
            }
          }
        }
      }
    }
  }
  if {$names ne [list $module]} {
    error "the JSON netlist of $module holds the modules {$names}"
  }

  # Name every bit of an input port
  set inputs {}
  dict for {port body} $ports {
    if {![dict exists $body direction] || ![dict exists $body bits]} {
      error "port $port of $module has no direction or bits"
    }
    if {[dict get $body direction] ne "output"} {
      set index 0
      foreach bit [dict get $body bits] {
        dict set inputs $bit [list $port $index]
        incr index
      }
    }
  }
  return [dict create ports $ports cells $cells drivers $drivers inputs $inputs]
}

# Read each module once
proc netlist {module} {
  global netlists
  if {![dict exists $netlists $module]} {
    dict set netlists $module [read_module $module]
  }
  return [dict get $netlists $module]
}

# Give the instance path of a module below apl_top, which read_slang puts in its name
proc module_path {module} {
  if {$module eq "apl_top"} {
    return ""
  }
  if {![regexp {\$apl_top\.(.*)$} $module -> path]} {
    error "module $module is not an instance of apl_top"
  }
  return $path
}

# Give the instance path of a cell
proc cell_path {module cell} {
  set path [module_path $module]
  return [expr {$path eq "" ? $cell : "$path.$cell"}]
}

# Find the driver of one net bit
# The trace passes $buf cells, which read_slang places for assignments, goes down into a child
# instance at its output and up to the parent at an input port. It stops at the first other cell
# and returns whether that is a flop's Q, with the cell type and path. An unclocked read of an
# unpacked array at a constant address counts as a flop, because the array is a flop array
# (RAMs are macros) and that read is one word's Q once the array is mapped.
proc trace {module bit} {
  global parents
  set visited {}
  while {1} {
    if {$bit in {0 1 x z}} {
      return [list 0 constant 1'b$bit]
    }
    if {[dict exists $visited $module/$bit]} {
      return [list 0 loop $module]
    }
    dict set visited $module/$bit 1
    set design [netlist $module]

    # Go up to the parent at an input port
    if {![dict exists $design drivers $bit]} {
      if {![dict exists $design inputs $bit]} {
        return [list 0 undriven "net $bit of $module"]
      }
      lassign [dict get $design inputs $bit] port index
      if {$module eq "apl_top"} {
        return [list 0 "chip input" $port]
      }
      set path [module_path $module]
      if {![dict exists $parents $path]} {
        error "no instance of $module was found"
      }
      lassign [dict get $parents $path] module cell
      set bit [lindex [dict get [netlist $module] cells $cell connections $port] $index]
      continue
    }

    # Take the cell that drives the bit
    set drivers [dict get $design drivers $bit]
    if {[llength $drivers] != 1} {
      set cells [lmap driver $drivers {cell_path $module [lindex $driver 0]}]
      return [list 0 "multiple drivers" [join $cells ", "]]
    }
    lassign [lindex $drivers 0] cell pin index
    set type [dict get $design cells $cell type]
    if {$type eq {$buf}} {
      set bit [lindex [dict get $design cells $cell connections A] $index]
    } elseif {[string match {*$apl_top.*} $type]} {
      set module $type
      set bit [lindex [dict get [netlist $module] ports $pin bits] $index]
    } elseif {[string match {$memrd*} $type]} {
      set body [dict get $design cells $cell]
      set fixed [expr {[lsearch -not [dict get $body connections ADDR] {[01]}] < 0}]
      set flop [expr {$fixed && ![dict get $body clocked]}]
      return [list $flop $type [cell_path $module $cell]]
    } else {
      set flop [expr {[string match {$*dff*} $type] && $pin eq "Q"}]
      return [list $flop $type [cell_path $module $cell]]
    }
  }
}

# Check the registered inputs of every unit, one build at a time
set builds {}
dict for {unit fields} $units {
  if {[llength [dict get $fields registered]]} {
    dict lappend builds [expr {$only_build eq "" ? [dict get $fields build] : $only_build}] $unit
  }
}
set failures 0
dict for {build names} $builds {
  puts "registered: $build build, [llength $names] units"
  yosys design -reset
  yosys read_rtlil $out/$build.il
  index_modules
  set netlists {}

  # Map every instance path to its parent module and cell
  set parents {}
  foreach entry [selection $out/registered.txt -list t:*\$apl_top.*] {
    set slash [string first / $entry]
    set parent [string range $entry 0 [expr {$slash - 1}]]
    set cell [string range $entry [expr {$slash + 1}] end]
    dict set parents [cell_path $parent $cell] [list $parent $cell]
  }

  foreach unit $names {
    set fields [dict get $units $unit]
    set module [unit_module $fields]
    set instance [dict get $fields instance]
    set failed {}
    set constant 0
    if {![dict exists $parents $instance]} {
      lappend failed "instance $instance is not in the $build build"
    } else {
      lassign [dict get $parents $instance] parent cell
      set type [dict get [netlist $parent] cells $cell type]
      if {$type ne $module} {
        lappend failed "$instance is an instance of $type, not of $module"
      }
    }
    if {[llength $failed]} {
      puts "registered: $unit, 0 bits, 1 failing"
      puts "registered:   [lindex $failed 0]"
      incr failures
      continue
    }

    # Trace every input bit under a registered prefix
    set connections [dict get [netlist $parent] cells $cell connections]
    set unused [dict get $fields registered]
    set checked 0
    dict for {port body} [dict get [netlist $module] ports] {
      set prefixes [lmap prefix [dict get $fields registered] {
        if {[string first $prefix $port] != 0} continue
        set prefix
      }]
      if {[dict get $body direction] ne "input" || ![llength $prefixes]} {
        continue
      }
      set unused [lmap prefix $unused {
        if {$prefix in $prefixes} continue
        set prefix
      }]
      if {![dict exists $connections $port]} {
        lappend failed "$port is not connected"
        continue
      }
      set index 0
      foreach bit [dict get $connections $port] {
        lassign [trace $parent $bit] flop type driver
        if {$type eq "constant"} {
          incr constant
        } elseif {!$flop} {
          lappend failed "[port_bit $port $body $index] from $type $driver"
        }
        incr index
        incr checked
      }
    }
    foreach prefix $unused {
      lappend failed "$prefix matches no input"
    }

    # Report the unit and each failing bit
    set summary "registered: $unit, $checked bits, [llength $failed] failing"
    if {$constant} {
      append summary ", $constant tied to a constant"
    }
    puts $summary
    foreach line $failed {
      puts "registered:   $line"
    }
    incr failures [llength $failed]
  }
}

file delete $out/registered.json
if {$failures} {
  puts "registered: $failures failures"
  exit 1
}
puts "registered: every listed input is driven straight from a flop"
