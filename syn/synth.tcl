# ASAP7 synthesis
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)
set cell_libs $::env(APL_CELL_LIBS)
set macro_libs $::env(APL_MACRO_LIBS)
set seq_lib $::env(APL_SEQ_LIB)
set period_ps $::env(APL_PERIOD_PS)

# Load cells and fakeram macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -lib $lib
}

# Read the design
yosys read_slang -F rtl/apl_$build.f --top apl_top --keep-hierarchy
yosys hierarchy -check -top apl_top

# Synthesize generic logic, keeping the unit hierarchy
yosys synth -top apl_top -noabc
yosys opt_clean -purge

# Map flops and logic to the slow-corner cells
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
yosys dfflibmap -liberty $seq_lib {*}$dont_use
set liberty_args {}
foreach lib $cell_libs {
  lappend liberty_args -liberty $lib
}
yosys abc -D $period_ps {*}$liberty_args {*}$dont_use
yosys setundef -zero
yosys opt_clean -purge

# Report cells per unit
set stat_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_args -liberty $lib
}
yosys tee -o $out/$build.stat stat -top apl_top -hierarchy {*}$stat_args

yosys write_verilog -noattr -noexpr $out/$build.v
