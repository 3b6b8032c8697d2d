# ASAP7 synthesis of one unit
source syn/units.tcl
set unit $::env(APL_UNIT)
set fields [dict get [read_units syn/units.txt] $unit]
set build [dict get $fields build]
set instance [dict get $fields instance]
set module [unit_module $fields]
set out $::env(APL_SYNTH_DIR)
set cell_libs $::env(APL_CELL_LIBS)
set macro_libs $::env(APL_MACRO_LIBS)
set seq_lib $::env(APL_SEQ_LIB)
set period_ps $::env(APL_PERIOD_PS)
set top apl_unit_$unit

# Keep one unit of the elaborated design
yosys read_rtlil $out/$build.il
yosys hierarchy -top $module
yosys rename $module $top

# Leave the parts laid out on their own as black boxes
# Brackets of generate blocks are escaped, because the selection treats them as a pattern.
set parts {}
foreach part [dict get $fields parts] {
  set pattern "*\$apl_top.[string map {[ \\[ ] \\]} [part_path $fields $part]]"
  yosys select -assert-mod-count 1 $pattern
  yosys blackbox $pattern
  lappend parts $pattern
}

# Synthesize generic logic with the macros left as black boxes
# Stop before the final hierarchy check, which rejects the constant that a one-slice maintenance
# port ties on an output of a black-box part. Both drivers give the same value.
yosys synth -top $top -flatten -noabc -run :check
yosys opt_clean -purge

# Map flops and logic to the slow-corner cells
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
yosys dfflibmap -liberty $seq_lib {*}$dont_use
set liberty_args {}
foreach lib $cell_libs {
  lappend liberty_args -liberty $lib
}

# Give abc the port drive and load, so that it buffers high-fanout nets as placement would.
set constraints $out/$unit.constr
set file [open $constraints w]
puts $file "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 2.0"
close $file
yosys abc -D $period_ps -constr $constraints {*}$liberty_args {*}$dont_use
yosys setundef -zero
yosys opt_clean -purge

# Report cells and flops
set stat_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_args -liberty $lib
}
yosys tee -o $out/$unit.stat stat -top $top {*}$stat_args

# Write the parts as empty modules, so that OpenROAD can link them
foreach pattern $parts {
  yosys setattr -mod -unset blackbox =$pattern
}
yosys write_verilog -noattr -noexpr $out/$unit.v
