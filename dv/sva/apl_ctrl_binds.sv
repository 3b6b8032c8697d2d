// Control unit checker binds

bind apl_axi_command apl_axi_chk u_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (s_axi_awid),
    .awaddr (s_axi_awaddr),
    .awlen  (s_axi_awlen),
    .awsize (s_axi_awsize),
    .awburst(s_axi_awburst),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata  (s_axi_wdata),
    .wstrb  (s_axi_wstrb),
    .wlast  (s_axi_wlast),
    .wvalid (s_axi_wvalid),
    .wready (s_axi_wready),
    .bid    (s_axi_bid),
    .bresp  (s_axi_bresp),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .arid   (s_axi_arid),
    .araddr (s_axi_araddr),
    .arlen  (s_axi_arlen),
    .arsize (s_axi_arsize),
    .arburst(s_axi_arburst),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid    (s_axi_rid),
    .rdata  (s_axi_rdata),
    .rresp  (s_axi_rresp),
    .rlast  (s_axi_rlast),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready)
);

bind apl_registers apl_axil_chk u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awaddr (s_axil_awaddr),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);

bind apl_command_queue apl_handshake_chk #(
    .WIDTH(apl_pkg::DescriptorWidth)
) u_push_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(push_valid),
    .ready(push_ready),
    .data (push_descriptor)
);

bind apl_dispatcher apl_handshake_chk #(
    .WIDTH($bits(apl_pkg::apl_route_fields_t) + apl_pkg::SeqWidth)
) u_route_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(route_command.valid),
    .ready(route_command.ready),
    .data ({route_command.fields, route_command.seq})
);

bind apl_dispatcher apl_handshake_chk #(
    .WIDTH($bits(apl_pkg::apl_ecmp_fields_t) + apl_pkg::SeqWidth)
) u_ecmp_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ecmp_command.valid),
    .ready(ecmp_command.ready),
    .data ({ecmp_command.fields, ecmp_command.seq})
);

bind apl_dispatcher apl_handshake_chk #(
    .WIDTH($bits(apl_pkg::apl_acl_fields_t) + apl_pkg::SeqWidth)
) u_acl_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(acl_command.valid),
    .ready(acl_command.ready),
    .data ({acl_command.fields, acl_command.seq})
);

// Bound in the control unit, because it ties the dispatcher to the command queue's count
bind apl_control apl_dispatcher_chk u_dispatcher_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .take           (command_valid && command_ready),
    .take_descriptor(command_descriptor),
    .staged_valid   (u_dispatcher.staged_valid),
    .skid_valid     (u_dispatcher.u_head_stage.skid_valid),
    .busy           (dispatcher_busy),
    .fire           (u_dispatcher.fire),
    .fire_seq       (u_dispatcher.staged_seq),
    .dispatched     (command_dispatched),
    .fence_request  (dispatcher_commit.req_valid && u_dispatcher.own_head.fence),
    .fence_seq      (u_dispatcher.own_head.seq),
    .head_seq       (completion_next_seq),
    .frees_pending  (frees_pending),
    .command_count  (command_count),
    .queue_count    (u_command_queue.queue_count),
    .push_ready     (push_ready),
    .queue_ready    (u_command_queue.queue_ready)
);

bind apl_commit_sequencer apl_control_chk u_control_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .order_valid      (order.valid),
    .order_ready      (order.ready),
    .order_engine     (order.engine),
    .order_seq        (order.seq),
    .req_valid        (req_valid),
    .req_ready        (req_ready),
    .req_completion   (req_completion),
    .req_table        (req_table),
    .req_unlinks      (req_unlinks),
    .req_last         (req_last),
    .free_valid       (engine_free_valid),
    .free_ready       (engine_free_ready),
    .stage_valid      (free_valid),
    .stage_epoch      (free_epoch),
    .epoch_current    (epoch.current),
    .grant_valid      (grant_valid),
    .epoch_can_advance(epoch_can_advance),
    .token_request    (commit_token.request),
    .token_taken      (commit_token.taken),
    .token            (commit_token.token),
    .token_seq        (grant_completion.seq),
    .post_valid       (post_valid),
    .post_ready       (post_ready),
    .post_seq         (post_record.seq)
);

bind apl_error_log apl_error_log_chk #(
    .LOG_COUNT_WIDTH(LogCountWidth)
) u_error_log_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .log_count    (log_count),
    .clear_single (clear_single),
    .clear_double (clear_double),
    .clear_dropped(clear_dropped),
    .single_count (single_count),
    .double_count (double_count),
    .dropped      (dropped)
);
