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
