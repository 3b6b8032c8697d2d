# Layout unit extraction
package require json
source syn/units.tcl
set unit $::env(APL_UNIT)
set out $::env(APL_UNIT_DIR)
set fields [dict get [read_units syn/units.txt] $unit]
set build [dict get $fields build]
set name [dict get $fields module]
set module [unit_module $fields]
set parts [dict get $fields parts]

# Keep one unit of the elaborated build
yosys read_rtlil $::env(APL_SYNTH_DIR)/$build.il
yosys hierarchy -top $module

# Find the part outputs that leave a flop
# Every bit must be a flop's Q net in the JSON netlist, which merges connected wires. A port
# assigned from a register is only connected to it, and a selection cone stops at that wire.
set registered {}
foreach part $parts {
  set part_module [listing $out/select.txt -list-mod \
    "*\$apl_top.[pattern [part_path $fields $part]]"]
  if {[llength $part_module] != 1} {
    error "part $part of unit $unit is not one module"
  }
  set part_module [lindex $part_module 0]
  yosys design -push-copy
  yosys hierarchy -top $part_module
  yosys flatten
  yosys opt_clean
  yosys select {t:$*dff*} o:*
  yosys write_json -selected $out/part.json
  yosys select -clear
  yosys design -pop
  set handle [open $out/part.json]
  set netlist [dict get [json::json2dict [read $handle]] modules $part_module]
  close $handle
  file delete $out/part.json

  # Collect the flop outputs, then keep the ports made of them alone
  set flop_bits {}
  dict for {cell body} [dict get $netlist cells] {
    if {[string match {$*dff*} [dict get $body type]]} {
      foreach bit [dict get $body connections Q] {
        dict set flop_bits $bit 1
      }
    }
  }
  dict for {port body} [dict get $netlist ports] {
    if {[dict get $body direction] ne "output"} {
      continue
    }
    set flop 1
    foreach bit [dict get $body bits] {
      if {![dict exists $flop_bits $bit]} {
        set flop 0
      }
    }
    if {$flop} {
      dict lappend registered $part $port
    }
  }
  yosys blackbox $part_module
}

# Flatten the unit around its parts
yosys flatten
if {$module ne $name} {
  yosys rename $module $name
}

# Turn each part into ports of the unit
# A part input becomes a unit output and a part output a unit input. Generate-block brackets are
# taken out of the port names, because the SDC would read them as bit selects.
set registered_ports {}
foreach part $parts {
  yosys expose -evert -sep __ [pattern $name/$part]
  set prefix [string trim [regsub -all {_+} [string map {[ _ ] _ . _} $part] _] _]
  foreach port [listing $out/select.txt -list [pattern $name/$part]__*] {
    set suffix [string range $port [expr {[string length $part] + 2}] end]
    set port_name "${prefix}__[regsub -all {\[(\d+)\]} $suffix {_\1}]"
    if {$port ne $port_name} {
      yosys cd $name
      yosys rename $port $port_name
      yosys cd ..
    }
    if {[dict exists $registered $part] && $suffix in [dict get $registered $part]} {
      lappend registered_ports $port_name
    }
  }
}

# Drop the ports that reach no cell of the unit
# A wire that only passes from one part to another, or from a unit port to a part, is routing
# between units and not logic of this one. An input that drives a kept output bit is kept, and
# such a bit driven by an input alone is listed as a feedthrough.
set feedthroughs {}
if {[llength $parts]} {
  yosys opt_clean
  yosys write_json $out/unit.json
  set handle [open $out/unit.json]
  set netlist [dict get [json::json2dict [read $handle]] modules $name]
  close $handle
  file delete $out/unit.json

  # Skip constant bits, which JSON writes as 0, 1, x and z beside the numbered nets
  set driven {}
  set read {}
  dict for {cell body} [dict get $netlist cells] {
    set directions [dict get $body port_directions]
    dict for {pin bits} [dict get $body connections] {
      foreach bit $bits {
        if {$bit in {0 1 x z}} {
          continue
        }
        if {[dict get $directions $pin] eq "output"} {
          dict set driven $bit 1
        } else {
          dict set read $bit 1
        }
      }
    }
  }

  # Name every bit of an input port
  set ports [dict get $netlist ports]
  set input_bits {}
  dict for {port body} $ports {
    if {[dict get $body direction] eq "input"} {
      set index 0
      foreach bit [dict get $body bits] {
        dict set input_bits $bit [port_bit $port $body $index]
        incr index
      }
    }
  }

  dict for {port body} $ports {
    if {[dict get $body direction] ne "output"} {
      continue
    }
    set kept 0
    foreach bit [dict get $body bits] {
      if {[dict exists $driven $bit]} {
        set kept 1
      }
    }
    if {$kept} {
      set index 0
      foreach bit [dict get $body bits] {
        dict set read $bit 1
        if {![dict exists $driven $bit] && [dict exists $input_bits $bit]} {
          lappend feedthroughs [list [dict get $input_bits $bit] [port_bit $port $body $index]]
        }
        incr index
      }
    } else {
      yosys delete -port [pattern $name/$port]
    }
  }
  dict for {port body} $ports {
    if {[dict get $body direction] ne "input" || $port eq "clk"} {
      continue
    }
    set kept 0
    foreach bit [dict get $body bits] {
      if {[dict exists $read $bit]} {
        set kept 1
      }
    }
    if {!$kept} {
      yosys delete -port [pattern $name/$port]
    }
  }
}
yosys hierarchy -top $name
yosys opt_clean
yosys select -assert-none [pattern $name]/t:*\$apl_top.*
set inputs [listing $out/select.txt -list [pattern $name]/i:*]
set registered_ports [lmap port $registered_ports {
  if {$port ni $inputs} continue
  set port
}]

# Map flop arrays to flops and lower bitwise muxes
# The flow refuses an inferred memory over 4,096 bits (the ACL overflow array is one), and
# write_verilog leaves bitwise muxes as cell instances that slang cannot read.
yosys memory
yosys bwmuxmap

# Write the unit and the part ports driven from a flop
yosys write_verilog -noattr $out/$name.v
set handle [open $out/registered.txt w]
puts $handle [join $registered_ports \n]
close $handle
set handle [open $out/feedthrough.txt w]
foreach pair $feedthroughs {
  puts $handle [join $pair " "]
}
close $handle
