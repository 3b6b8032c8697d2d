// Route engine checker binds

bind apl_route_engine apl_route_engine_chk u_route_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .command_valid(command.valid),
    .command_ready(command.ready),
    .commit_free_valid(commit.free_valid),
    .commit_free_ready(commit.free_ready),
    .commit_free(commit.free),
    .commit_req_valid(commit.req_valid),
    .commit_req_ready(commit.req_ready),
    .commit_req_table(commit.req_table),
    .commit_req_unlinks(commit.req_unlinks),
    .commit_req_last(commit.req_last),
    .commit_req_completion(commit.req_completion),
    .bank_req_valid(bank_req_valid),
    .bank_req_ready(bank_req_ready),
    .bank_req_op(bank_req_op),
    .bank_rsp_valid(rsp_valid),
    .bank_rsp_op(rsp_op),
    .bank_commit_done(commit_done),
    .bank_req_addr(bank_req_addr),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_size(alloc_size),
    .alloc_reserve(alloc_reserve),
    .grant_valid(grant_valid),
    .grant_status(grant_status),
    .grant_addr(grant_addr),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_addr(free_addr),
    .free_size(free_size),
    .anchor_staged(anchor_staged),
    .restoring(u_control.restoring),
    .restore(restore),
    .old_addr(unlink_addr),
    .old_class(unlink_class)
);

bind apl_route_port apl_handshake_chk #(
    .WIDTH(2 + ADDR_W + DATA_W + apl_pkg::MaintTagWidth)
) u_request_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(maint.req_valid),
    .ready(maint.req_ready),
    .data ({maint.req_op, maint.req_addr, maint.req_data, maint.req_tag})
);

bind apl_route_issue apl_route_issue_chk u_route_issue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rsp_valid (rsp_valid),
    .rsp_op    (rsp_op),
    .read_valid(read_valid)
);
