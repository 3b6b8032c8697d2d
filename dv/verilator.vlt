`verilator_config

// Expose storage arrays for backdoor access
public_flat_rw -module "apl_ram_sp" -var "mem"
public_flat_rw -module "apl_ram_1r1w" -var "mem"
public_flat_rw -module "fakeram7_*" -var "mem"
public_flat_rw -module "fakeregfile_*" -var "mem"

// The package holds the constants of every unit and build, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/apl_pkg.sv"

// Stages use the corrected data and leave single-bit errors to the bank's error sideband
lint_off -rule UNUSEDSIGNAL -file "*/apl_lookup_if.sv" -match "*single_error*"

