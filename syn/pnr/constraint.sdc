# Layout unit constraints
source $::env(APL_BUDGET)

# Measure port delays from the clock pin of one flop of the unit
# The flops of the neighbouring unit sit on the same clock tree, balanced to within the skew of
# the hold budget. From an ideal clock, hold on every input would fail by the whole insertion delay
# (about 120 ps at the fast corner).
apl_port_budget $::env(APL_PERIOD_PS) [split $::env(APL_REGISTERED_INPUTS) ", "] \
  [split $::env(APL_REGISTERED_PORTS)] 1

# Leave feedthroughs to the crossing they belong to
# A part output that reaches a unit output through no cell is routing between the part and the
# unit's consumer, like a port that extraction drops, and the shares of the two ends cover it.
set handle [open $::env(APL_FEEDTHROUGHS)]
foreach line [split [string trim [read $handle]] \n] {
  if {$line ne ""} {
    set_false_path -from [get_ports [lindex $line 0]] -to [get_ports [lindex $line 1]]
  }
}
close $handle
