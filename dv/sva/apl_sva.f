apl_epoch_counter_chk.sv
apl_fifo_chk.sv
apl_ram_queue_chk.sv
apl_queue_fill_chk.sv
apl_handshake_chk.sv
apl_flow_chk.sv
apl_intake_chk.sv
apl_range_matcher_chk.sv
apl_result_chk.sv
apl_table_bank_chk.sv
apl_inject_fanout_chk.sv
apl_maint_port_chk.sv
apl_walk_chk.sv
apl_extension_chk.sv
apl_axi_chk.sv
apl_axil_chk.sv
apl_control_chk.sv
apl_dispatcher_chk.sv
apl_error_log_chk.sv
apl_ecmp_chk.sv
apl_ecmp_members_chk.sv
apl_alloc_chk.sv
apl_epoch_unit_chk.sv
apl_route_engine_chk.sv
apl_route_issue_chk.sv
apl_acl_lookup_chk.sv
apl_cuckoo_plan_chk.sv
apl_acl_engine_chk.sv
apl_acl_move_chk.sv
apl_acl_slot_chk.sv
apl_acl_answer_chk.sv
apl_host_table_chk.sv
apl_host_stash_chk.sv
apl_host_update_chk.sv
apl_mover_chk.sv
apl_mover_visible_chk.sv
apl_bank_binds.sv
apl_front_binds.sv
apl_prim_binds.sv
apl_result_binds.sv
apl_walk_binds.sv
apl_ext_binds.sv
apl_ctrl_binds.sv
apl_ecmp_binds.sv
apl_alloc_binds.sv
apl_route_binds.sv
apl_acl_binds.sv
apl_cuckoo_binds.sv
apl_acl_engine_binds.sv
apl_host_binds.sv
apl_mover_visible_binds.sv
apl_queue_binds.sv
apl_top_binds.sv
