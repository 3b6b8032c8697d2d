# Elaborated design checkpoint
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)

# Load cells and fakeram macros as black boxes
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  yosys read_liberty -lib $lib
}

# Elaborate with one module per instance
yosys read_slang -F rtl/apl_$build.f --top apl_top --keep-hierarchy
yosys hierarchy -check -top apl_top
yosys write_rtlil $out/$build.il

# List the modules that make synth keeps, the deepest first
# read_slang gives every instance a module of its own, named after the instance.
set file [open $out/$build.modules w]
foreach depth {2 1 0} selection {{A:top %M %M} {A:top %M} A:top} {
  yosys tee -q -o $out/$build.depth select -list-mod {*}$selection =A:blackbox %d
  set list [open $out/$build.depth]
  foreach module [split [string trim [read $list]] \n] {
    puts $file [list $depth $module]
  }
  close $list
}
close $file
file delete $out/$build.depth
