# Pin-only Liberty and LEF views of a module for its parent
# Brackets inside a port name (node_maint[1].req_addr) are escaped in the LEF view only. The
# Liberty reader escapes them itself and would escape an escape again.
proc escape_pin {pin} {
  if {[regexp {^(.*)(\[[0-9]+\])$} $pin -> base index]} {
    return "[string map {[ \\[ ] \\]} $base]$index"
  }
  return [string map {[ \\[ ] \\]} $pin]
}

proc write_child_views {name directory} {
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

  # LEF view
  # OpenROAD wants a LEF master for every Liberty cell, and nothing here is placed.
  set file [open $directory/$name.lef w]
  puts $file "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $file "MACRO $name\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 1 BY 1 ;"
  foreach port [get_ports *] {
    set pin [escape_pin [get_full_name $port]]
    set direction [string toupper [get_property $port direction]]
    puts $file "  PIN $pin\n    DIRECTION $direction ;\n    USE SIGNAL ;\n    PORT\n      LAYER M4 ;"
    puts $file "        RECT 0 0 0.024 0.024 ;\n    END\n  END $pin"
  }
  puts $file "END $name\n\nEND LIBRARY"
  close $file
}
