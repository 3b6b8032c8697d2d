# ASAP7 synthesis of one module
source syn/modules.tcl
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set cell_libs $::env(APL_CELL_LIBS)
set seq_lib $::env(APL_SEQ_LIB)
set period_ps $::env(APL_PERIOD_PS)
set name $::env(APL_MODULE)
set tree [read_modules $out/$build.modules]
set module [dict get $tree $name module]
set log $out/$build/$name.log
set start [clock seconds]

# Log every step to the module's own file
proc step {args} {
  global log
  yosys tee -q -a $log {*}$args
}

# Keep one module of the elaborated design
step read_rtlil $out/$build.il
step hierarchy -top $module

# Leave the other kept modules as black boxes and flatten the rest
yosys tee -q -o $out/$build/$name.present select -list-mod *
set file [open $out/$build/$name.present]
set present [split [string trim [read $file]] \n]
close $file
file delete $out/$build/$name.present
dict for {other_name fields} $tree {
  set other [dict get $fields module]
  if {$other ne $module && $other in $present} {
    step blackbox [string map {[ \\[ ] \\]} $other]
  }
}
# Stop before the final hierarchy check
# An interface tied off in the parent (the slice index of a one-slice bank) leaves a constant on
# an output of a kept child, which the check rejects. Both drivers give the same value.
step synth -top $module -flatten -noabc -run :check
step opt_clean -purge

# Map flops and logic to the slow-corner cells
# abc runs its plain delay-driven mapper without buffering, because its default script takes
# many minutes on each ACL group and OpenROAD buffers the linked chip.
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
step dfflibmap -liberty $seq_lib {*}$dont_use
set liberty_args {}
foreach lib $cell_libs {
  lappend liberty_args -liberty $lib
}
step abc -script "+strash;dretime;map,-D,$period_ps" {*}$liberty_args {*}$dont_use
step setundef -zero
step opt_clean -purge

# Name the module and its kept children as the netlists do
foreach child [dict get $tree $name children] {
  step chtype -map [dict get $tree $child module] $child
}
step rename -top $name

# Write the netlist and cell counts
yosys tee -q -o $out/$build/$name.stat stat -top $name
step write_verilog -noattr -noexpr $out/$build/$name.mapped.v
puts "synth: $module done in [expr {[clock seconds] - $start}] s"
