# Layout unit constraints
source $::env(APL_BUDGET)

# Measure port delays from the clock pin of one flop of the unit
# The flops of the neighbouring unit sit on the same clock tree, balanced to within the skew of
# the hold budget. From an ideal clock, hold on every input would fail by the whole insertion delay
# (about 120 ps at the fast corner).
apl_port_budget $::env(APL_PERIOD_PS) [split $::env(APL_REGISTERED_INPUTS) ", "] \
  [split $::env(APL_REGISTERED_PORTS)] 1
