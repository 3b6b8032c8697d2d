# Elaboration check
set build $::env(APL_BUILD)

# Load the fakeram macros as black boxes
yosys read_slang -F rtl/apl_macros.f
yosys blackbox *

# Read the synthesizable sources
yosys read_slang -F rtl/apl_$build.f --top apl_top
yosys hierarchy -check -top apl_top
yosys proc

# Reject latches, loops and bad drivers
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert

# Reject undriven variables
# read_slang drives a variable that nothing assigns with x, which check does not report.
# Remove the x arms of muxes, then turn every x left into an $anyseq cell and reject it.
yosys opt_expr -mux_undef
yosys setundef -anyseq
yosys select -assert-none t:\$anyseq %co:+\[Y\] %co:+\[A\] %co:+\[Y\]
