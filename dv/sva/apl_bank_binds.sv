// Table bank checker binds

// Check grants and responses on the request the bank arbitrates, which is the port's request
// without the request buffer
bind apl_table_bank apl_table_bank_chk #(
    .TABLE_ID      (TABLE_ID),
    .SLICES        (SLICES),
    .MAINT_REGISTER(MAINT_REGISTER)
) u_table_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_read        (slot.read),
    .slot_commit      (slot.commit),
    .slot_reserve     (slot.reserve),
    .slot_double_error(slot.double_error),
    .port_valid       (maint.req_valid),
    .port_ready       (maint.req_ready),
    .port_op          (maint.req_op),
    .port_addr        (TableAddrWidth'(maint.req_addr)),
    .req_valid        (request_valid),
    .req_ready        (request_ready),
    .req_op           (request_op),
    .req_addr         (TableAddrWidth'(request_addr)),
    .req_tag          (request_tag),
    .rsp_valid        (maint.rsp_valid),
    .rsp_op           (maint.rsp_op),
    .rsp_tag          (maint.rsp_tag),
    .staged           (maint.staged),
    .commit_done      (maint.commit_done),
    .init_done        (init_done),
    .init_write       (init_write),
    .scrub_read       (scrub_read),
    .scrub_write      (scrub_write),
    .inject_valid     (inject.valid),
    .inject_flip_count(inject.flip_count),
    .inject_lane      (inject.lane),
    .inject_table     (inject.table_id),
    .inject_allocator (inject.allocator),
    .inject_addr      (inject.addr),
    .inject_owned     (inject.owned),
    .inject_done      (inject.done),
    .inject_skipped   (inject.skipped),
    .inject_read      (inject_read),
    .inject_write     (inject_write),
    .clearing         (clearing),
    .maint_take       (maint_take),
    .merge_p1         (merge_p1),
    .merge_write      (merge_write),
    .merge_store      (merge_store),
    .scrub_capture    (scrub_capture),
    .inject_capture   (inject_capture)
);

// Check the port itself for order only, since the request buffer adds a wait of its own
bind apl_table_bank apl_maint_port_chk #(
    .TABLE_ID (TABLE_ID),
    .IN_FLIGHT(BankReadLatency + 2 * 32'(MAINT_REGISTER))
) u_maint_port_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(init_done),
    .req_valid(maint.req_valid),
    .req_ready(maint.req_ready),
    .req_op   (maint.req_op),
    .req_tag  (maint.req_tag),
    .rsp_valid(maint.rsp_valid),
    .rsp_op   (maint.rsp_op),
    .rsp_tag  (maint.rsp_tag)
);
