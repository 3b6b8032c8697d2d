# Clock tree hooks of a long-clock unit

# Raise the hold repair buffer cap
source [file join [file dirname [info script]] hold_buffers.tcl]

# Let detailed placement move a clock buffer off a macro
# A buffer of a macro clock cluster can land at the middle of a wide macro, farther than the stock
# search of 500 sites and 100 rows from a free site, and detailed placement then stops the run.
rename detailed_placement apl_stock_detailed_placement
proc detailed_placement { args } {
  apl_stock_detailed_placement -max_displacement {200 100} {*}$args
}
