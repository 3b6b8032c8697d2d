# Port budgets of the unit runs

# Shares of the period at a crossing between two units
# A signal driven through logic gets half the period in its producer and 0.4 in its consumer, and
# a tenth is left for the wire between the units and the clock skew between them. A signal that
# leaves a flop reaches its port by 0.07 of the period and the consumer's pin by 0.1. The chip ports
# keep the fifth of the period outside the block that syn/constraints.sdc gives them.
set apl_share(logic) 0.5
set apl_share(wire) 0.1
set apl_share(flop) 0.07
set apl_share(flop_wire) 0.03
set apl_share(chip) 0.2

# Hold budget
# The top clock tree must bring the flops of two neighbouring units within 20 ps of each other. An
# output holds for 40 ps after its own clock, so an input changes no sooner than 20 ps after its.
set apl_hold(skew) 20
set apl_hold(output) 40

# Signals that pass a unit through logic
# An arc from an input through logic to an output of the same unit would get a negative budget
# from the shares above, so each such signal has its own deadline at its producer's output (out)
# and its own arrival at its consumer's input (in), as fractions of the period. The credit bypass
# runs from the chip input m_axis_res_tready through a 250 ps arc of the result stage and 278 ps
# of wire into the front end, which passes it on to s_axis_req_tready. A walk stage (and an
# extension stage) steps through its node by 0.55 of the period, and the next stage passes that
# address and read through buffers to its bank, and compares the commit token of the context, by
# 0.7. A bank takes its lookup slot at 0.76, from every unit that drives one. The reset is a chip
# input that the top's buffer tree takes to every unit within the wire share.
proc apl_signals {period_ps} {
  set chip [expr {$::apl_share(chip) * $period_ps}]
  set bypass_arc 250
  set bypass_wire 278
  set signals [dict create \
    in:rst_n [expr {$chip + $::apl_share(wire) * $period_ps}] \
    in:m_axis_res_tready $chip \
    out:credit.release_credit [expr {$chip + $bypass_arc}] \
    in:credit.release_credit [expr {$chip + $bypass_arc + $bypass_wire}]]
  foreach {name deadline arrival} {
    node_addr_out 0.55 {} node_valid_out 0.55 {} context_out 0.55 {}
    node_addr_in {} 0.62 node_valid_in {} 0.62 context_in {} 0.62
    slot.read 0.7 0.76 slot.addr 0.7 0.76 slot.commit 0.7 0.76
  } {
    if {$deadline ne ""} {
      dict set signals out:$name [expr {$deadline * $period_ps}]
    }
    if {$arrival ne ""} {
      dict set signals in:$name [expr {$arrival * $period_ps}]
    }
  }
  return $signals
}

# Chip ports keep their names in the units that hold them
proc apl_chip_port {name} {
  return [regexp {^(s_axis_req_|m_axis_res_|s_axi_|s_axil_|irq$)} $name]
}

# Find the outputs that leave a flop through buffers and inverters alone
# A RAM macro is no flop here, because its access time does not fit the flop deadline, and
# extraction gives its outputs to the consumer as logic.
proc apl_flop_outputs {} {
  set registers {}
  foreach cell [all_registers -cells] {
    if {![get_property $cell is_memory]} {
      dict set registers [get_full_name $cell] 1
    }
  }
  set outputs {}
  foreach port [all_outputs] {
    set flop 0
    set logic 0
    foreach cell [get_fanin -flat -only_cells -to $port] {
      # Skip the design's own instance, which the fan-in lists as a cell of the top module
      if {[get_property $cell is_hierarchical]} {
        continue
      }
      if {[dict exists $registers [get_full_name $cell]]} {
        set flop 1
      } elseif {![regexp {^(BUF|INV|HB\d|CKINV|CKBUF)} [get_property $cell ref_name]]} {
        set logic 1
        break
      }
    }
    if {$flop && !$logic} {
      dict set outputs [get_full_name $port] 1
    }
  }
  return $outputs
}

# Apply the port budget of a unit
# prefixes: name prefixes of the inputs that the neighbouring unit drives straight from a flop.
# names: whole names of the part outputs that leave a flop. With reference set, port delays are
# measured from the clock pin of one flop of the unit, which layout needs (pnr/constraint.sdc).
proc apl_port_budget {period_ps prefixes names reference} {
  set clock_port [get_ports -quiet clk]
  if {[llength $clock_port]} {
    create_clock -name clk -period $period_ps $clock_port
  } else {
    create_clock -name clk -period $period_ps
  }
  set reference_args {}
  set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  if {$reference && $reference_pin ne ""} {
    set reference_args [list -reference_pin $reference_pin]
  }
  set logic [expr {$::apl_share(logic) * $period_ps}]
  set wire [expr {$::apl_share(wire) * $period_ps}]
  set flop [expr {$::apl_share(flop) * $period_ps}]
  set flop_wire [expr {$::apl_share(flop_wire) * $period_ps}]
  set chip [expr {$::apl_share(chip) * $period_ps}]
  set signals [apl_signals $period_ps]

  # Give each input its arrival
  set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
  foreach port $data_inputs {
    set name [get_full_name $port]
    set bus [regsub {\[\d+\]$} $name {}]
    set registered [expr {$bus in $names}]
    foreach prefix $prefixes {
      if {$prefix ne "" && [string first $prefix $name] == 0} {
        set registered 1
      }
    }
    if {[dict exists $signals in:$bus]} {
      set arrival [dict get $signals in:$bus]
    } elseif {[apl_chip_port $name]} {
      set arrival $chip
    } elseif {$registered} {
      set arrival [expr {$flop + $flop_wire}]
    } else {
      set arrival [expr {$logic + $wire}]
    }
    set_input_delay -clock clk {*}$reference_args -max $arrival $port
  }
  if {[llength $data_inputs]} {
    set_input_delay -clock clk {*}$reference_args -min \
      [expr {$::apl_hold(output) - $::apl_hold(skew)}] $data_inputs
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  }

  # Give each output its deadline
  set flop_outputs [apl_flop_outputs]
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set bus [regsub {\[\d+\]$} $name {}]
    if {[dict exists $signals out:$bus]} {
      set deadline [dict get $signals out:$bus]
    } elseif {[apl_chip_port $name]} {
      set deadline [expr {$period_ps - $chip}]
    } elseif {[dict exists $flop_outputs $name]} {
      set deadline $flop
    } else {
      set deadline $logic
    }
    set_output_delay -clock clk {*}$reference_args -max [expr {$period_ps - $deadline}] $port
  }
  if {[llength [all_outputs]]} {
    set_output_delay -clock clk {*}$reference_args -min [expr {-$::apl_hold(output)}] \
      [all_outputs]
    set_load 2.0 [all_outputs]
  }
}
