// ACL lookup checker binds

bind apl_acl_lookup apl_acl_lookup_chk u_acl_lookup_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .key_valid      (key_valid),
    .token          (token),
    .result_valid   (action_out.valid),
    .bucket_read    (read_pass.valid),
    .bucket_commit  (bucket_commit),
    .rule_read      (rule_slot.read),
    .rule_commit    (rule_slot.commit),
    .overflow_commit(commits(compare_pass.token, TableOverflow)),
    .req_valid      (overflow_maint.req_valid),
    .req_ready      (overflow_maint.req_ready),
    .req_op         (overflow_maint.req_op),
    .req_tag        (overflow_maint.req_tag),
    .rsp_valid      (overflow_maint.rsp_valid),
    .rsp_op         (overflow_maint.rsp_op),
    .rsp_tag        (overflow_maint.rsp_tag),
    .staged         (overflow_maint.staged),
    .commit_done    (overflow_maint.commit_done),
    .init_done      (overflow_init_done)
);

bind apl_acl_lookup apl_acl_slot_chk u_acl_slot_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(slot.req_valid),
    .req_ready(slot.req_ready),
    .req_bank (slot.req_bank),
    .req_op   (slot.req_op),
    .rsp_valid(slot.rsp_valid)
);

bind apl_acl_group apl_acl_answer_chk #(
    .SOURCES(2)
) u_acl_answer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .answer_in   (answer_in),
    .source_valid({table1_maint.rsp_valid, table0_maint.rsp_valid})
);
