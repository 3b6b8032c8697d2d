# Hold repair after detailed routing

set block [ord::get_db_block]
set margin $::env(APL_ROUTED_HOLD_MARGIN)
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
define_process_corner -ext_model_index 0 X

# Extract the routed parasitics and return the worst hold slack
proc apl_routed_hold { spef } {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
  set worst {}
  foreach scene [sta::scenes] {
    set slack [expr {[sta::worst_slack_scene $scene min] * 1e12}]
    puts [format "routed hold: %s %.2f ps" $scene $slack]
    lappend worst $slack
  }
  return [tcl::mathfunc::min {*}$worst]
}

# Record the place and master of every cell
proc apl_cell_state { block } {
  set state {}
  foreach inst [$block getInsts] {
    dict set state [$inst getName] [list {*}[$inst getLocation] [[$inst getMaster] getName]]
  }
  return $state
}

# Count the pins of every net
proc apl_net_pins { block } {
  set pins {}
  foreach net [$block getNets] {
    dict set pins [$net getName] [llength [$net getITerms]]
  }
  return $pins
}

# Repair until the extracted hold slack reaches the margin, in two rounds at most
set worst [apl_routed_hold $spef]
set round 0
while {$worst < $margin && $round < 2} {
  incr round
  puts "routed hold: round $round, repairing to $margin ps"
  set cells [apl_cell_state $block]
  set pins [apl_net_pins $block]

  # Insert hold buffers on the routed parasitics
  if { [env_var_exists_and_non_empty DONT_USE_CELLS] } {
    set_dont_use $::env(DONT_USE_CELLS)
  }
  repair_timing -hold -hold_margin $margin -max_buffer_percent 100

  # Legalize the new buffers and route their guides
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  check_placement -verbose

  # Collect the nets of new, moved or resized cells and of changed connections
  set touched {}
  foreach inst [$block getInsts] {
    set name [$inst getName]
    set state [list {*}[$inst getLocation] [[$inst getMaster] getName]]
    if { [dict exists $cells $name] && [dict get $cells $name] eq $state } {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net ne "NULL" } {
        dict set touched [$net getName] $net
      }
    }
  }
  foreach net [$block getNets] {
    set name [$net getName]
    if { ![dict exists $pins $name] || [dict get $pins $name] != [llength [$net getITerms]] } {
      dict set touched $name $net
    }
  }

  # Rip up the touched signal and clock wires, then route them again
  # The incremental global route of the resizer already drops the wires of the nets that it
  # changes, so this catches the cells that legalization moved.
  set ripped 0
  dict for {name net} $touched {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set wire [$net getWire]
    if { $wire ne "NULL" } {
      odb::dbWire_destroy $wire
      incr ripped
    }
  }
  puts "routed hold: [dict size $touched] nets touched, $ripped wires ripped up"
  detailed_route {*}$::all_args

  set worst [apl_routed_hold $spef]
}
file delete $spef
