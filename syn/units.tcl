# Unit list reader
proc read_units {path} {
  set units {}
  set file [open $path]
  set lines [split [read $file] \n]
  close $file
  set number 0
  foreach line $lines {
    incr number
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }

    # Take the four fixed columns
    set fields [regexp -all -inline {\S+} $line]
    if {[llength $fields] < 4} {
      error "$path:$number: a row needs a name, build, module and instance path"
    }
    lassign $fields name build module instance
    if {[dict exists $units $name]} {
      error "$path:$number: unit $name is listed twice"
    }
    set unit [dict create build $build module $module instance $instance registered {} parts {}]

    # Take the optional key=value fields
    foreach field [lrange $fields 4 end] {
      if {![regexp {^(registered|parts)=([^,=]+(,[^,=]+)*)$} $field -> key value]} {
        error "$path:$number: unknown or malformed field $field"
      }
      if {[llength [dict get $unit $key]]} {
        error "$path:$number: $key is given twice"
      }
      dict set unit $key [split $value ,]
    }
    dict set units $name $unit
  }
  return $units
}

# Name the elaborated module of a unit
# The instance path of the top unit is a dot.
proc unit_module {fields} {
  set instance [dict get $fields instance]
  if {$instance eq "."} {
    return [dict get $fields module]
  }
  return "[dict get $fields module]\$apl_top.$instance"
}

# Give the path of a part below apl_top
proc part_path {fields part} {
  set instance [dict get $fields instance]
  if {$instance eq "."} {
    return $part
  }
  return "$instance.$part"
}

# Escape the brackets of a generate-block name for a selection
proc pattern {text} {
  return [string map {[ \\[ ] \\]} $text]
}

# Name one bit of a port of the JSON netlist as the SDC reads it
proc port_bit {port body index} {
  if {[llength [dict get $body bits]] == 1} {
    return $port
  }
  set offset [expr {[dict exists $body offset] ? [dict get $body offset] : 0}]
  if {[dict exists $body upto] && [dict get $body upto]} {
    return "$port\[[expr {$offset + [llength [dict get $body bits]] - 1 - $index}]\]"
  }
  return "$port\[[expr {$offset + $index}]\]"
}

# List what a selection gives, one entry a line
proc selection {file args} {
  yosys tee -q -o $file select {*}$args
  set handle [open $file]
  set lines [split [string trim [read $handle]] \n]
  close $handle
  file delete $file
  return [lsearch -all -inline -not -exact $lines ""]
}

# List the names that a selection gives, the last part of each
proc listing {file args} {
  return [lmap line [selection $file {*}$args] {lindex [split $line /] end}]
}

# Print unit names, or one field of one unit, for make
if {[info exists argv0] && [file tail $argv0] eq "units.tcl"} {
  if {[catch {read_units [file join [file dirname $argv0] units.txt]} units]} {
    puts stderr "units: $units"
    exit 1
  }
  if {[llength $argv] == 0} {
    puts [dict keys $units]
  } else {
    lassign $argv name key
    if {![dict exists $units $name]} {
      puts stderr "units: no unit $name"
      exit 1
    }
    puts [join [dict get $units $name $key] ,]
  }
}
