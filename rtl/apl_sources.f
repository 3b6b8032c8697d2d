common/apl_pkg.sv
common/apl_macro_pkg.sv
walk/apl_walk_pkg.sv
update/apl_route_pkg.sv
result/apl_result_pkg.sv
ecmp/apl_ecmp_pkg.sv
acl/apl_acl_pkg.sv
common/apl_lookup_if.sv
common/apl_maint_if.sv
common/apl_entry_if.sv
common/apl_route_if.sv
common/apl_side_if.sv
common/apl_epoch_if.sv
common/apl_token_if.sv
common/apl_credit_if.sv
common/apl_commit_if.sv
common/apl_command_if.sv
common/apl_order_if.sv
common/apl_alloc_if.sv
common/apl_inject_if.sv
acl/apl_acl_slot_if.sv
common/apl_secded_enc.sv
common/apl_secded_fix.sv
common/apl_secded_dec.sv
common/apl_ram_sp.sv
common/apl_ram_1r1w.sv
common/apl_fifo.sv
common/apl_skid.sv
common/apl_crc.sv
common/apl_cuckoo_plan.sv
common/apl_mover.sv
common/apl_popcount.sv
common/apl_prio_enc.sv
common/apl_bank_scrubber.sv
common/apl_table_bank.sv
common/apl_inject_fanout.sv
common/apl_maint_absent.sv
update/apl_buddy_bitmap.sv
update/apl_buddy_allocator.sv
update/apl_epoch_unit.sv
update/apl_alloc_set.sv
update/apl_route_port.sv
update/apl_route_issue.sv
update/apl_route_path.sv
update/apl_route_plan.sv
update/apl_route_copy.sv
update/apl_route_alloc.sv
update/apl_route_anchor.sv
update/apl_route_pair.sv
update/apl_route_collapse.sv
update/apl_route_control.sv
update/apl_route_engine.sv
host/apl_host_stash.sv
host/apl_host_hash.sv
host/apl_host_table.sv
host/apl_host_update.sv
front/apl_intake.sv
front/apl_epoch_counter.sv
front/apl_range_matcher.sv
front/apl_acl_key.sv
front/apl_front_end.sv
walk/apl_internal_match.sv
walk/apl_node_step.sv
walk/apl_root_stage.sv
walk/apl_walk_stage.sv
walk/apl_walk.sv
ext/apl_anchor_table.sv
ext/apl_extension.sv
result/apl_step_delay.sv
result/apl_route_read.sv
result/apl_ecmp_read.sv
result/apl_next_hop_read.sv
result/apl_merge.sv
result/apl_result_stage.sv
ecmp/apl_ecmp_command.sv
ecmp/apl_ecmp_members.sv
ecmp/apl_ecmp_map.sv
ecmp/apl_ecmp_ports.sv
ecmp/apl_ecmp_manager.sv
acl/apl_acl_hash.sv
acl/apl_acl_answer_merge.sv
acl/apl_acl_bucket_table.sv
acl/apl_acl_group.sv
acl/apl_acl_overflow.sv
acl/apl_acl_slot_port.sv
acl/apl_acl_priority.sv
acl/apl_acl_lookup.sv
acl/apl_acl_engine_pkg.sv
acl/apl_acl_engine_decode.sv
acl/apl_acl_engine_lane.sv
acl/apl_acl_engine_directory.sv
acl/apl_acl_engine_probe.sv
acl/apl_acl_engine_rules.sv
acl/apl_acl_engine_sequencer.sv
acl/apl_acl_engine.sv
ctrl/apl_ram_queue.sv
ctrl/apl_command_queue.sv
ctrl/apl_completion_queue.sv
ctrl/apl_axi_command.sv
ctrl/apl_command_check.sv
ctrl/apl_dispatcher.sv
ctrl/apl_commit_sequencer.sv
ctrl/apl_error_log.sv
ctrl/apl_registers.sv
ctrl/apl_control.sv
top/apl_top.sv
