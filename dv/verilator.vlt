`verilator_config

// Expose storage arrays for backdoor access
public_flat_rw -module "apl_ram_sp" -var "mem"
public_flat_rw -module "apl_ram_1r1w" -var "mem"
public_flat_rw -module "fakeram7_*" -var "mem"
public_flat_rw -module "fakeregfile_*" -var "mem"

// Expose the internal signals that unit tests sample
public_flat_rd -module "apl_cuckoo_plan" -var "done"
public_flat_rd -module "apl_cuckoo_plan" -var "plan_found"
public_flat_rd -module "apl_mover" -var "target_loaded"
public_flat_rd -module "apl_skid" -var "skid_valid"
public_flat_rd -module "apl_table_bank" -var "inject_read"
public_flat_rd -module "apl_table_bank" -var "inject_write"
public_flat_rd -module "apl_bank_scrubber" -var "sweep_addr"
public_flat_rd -module "apl_bank_scrubber" -var "scrub_read"
public_flat_rd -module "apl_bank_scrubber" -var "waiting"
public_flat_rd -module "apl_intake" -var "credits"
public_flat_rd -module "apl_epoch_counter" -var "count"
public_flat_rd -module "apl_control" -var "post_valid"
public_flat_rd -module "apl_control" -var "post_ready"
public_flat_rd -module "apl_control" -var "post_record"
public_flat_rd -module "apl_control" -var "completion_count"
public_flat_rd -module "apl_control" -var "command_count"

// The package holds the constants of every unit and build, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/apl_pkg.sv"

// Stages use the corrected data and leave single-bit errors to the bank's error sideband
lint_off -rule UNUSEDSIGNAL -file "*/apl_lookup_if.sv" -match "*single_error*"

// The ECMP manager returns every pool block through deferred free and never frees on its
// allocator port
lint_off -rule UNUSEDSIGNAL -file "*/apl_alloc_if.sv" -match "*: 'free_ready'*"
