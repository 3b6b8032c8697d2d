// Host table checker binds

bind apl_host_table apl_host_table_chk u_host_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .way_read      ({way_slot[1].read, way_slot[0].read}),
    .way_commit    ({way_slot[1].commit, way_slot[0].commit}),
    .compare_read  (compare.read),
    .stash_commit  (stash_commit),
    .stash_staged  (stash_maint.staged),
    .host_hit      (side.host.hit),
    .host_ecc_error(side.host.ecc_error)
);

bind apl_host_stash apl_host_stash_chk #(
    .ADDR_W (IndexWidth),
    .DATA_W (EntryWidth),
    .ENTRIES(ENTRIES)
) u_host_stash_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (maint.req_valid),
    .req_ready  (maint.req_ready),
    .req_op     (maint.req_op),
    .req_addr   (maint.req_addr),
    .req_data   (maint.req_data),
    .rsp_valid  (maint.rsp_valid),
    .staged     (staged),
    .commit     (commit),
    .commit_done(maint.commit_done),
    .entries    (entries)
);

bind apl_host_stash apl_handshake_chk #(
    .WIDTH(2 + IndexWidth + EntryWidth)
) u_host_stash_request_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(maint.req_valid),
    .ready(maint.req_ready),
    .data ({maint.req_op, maint.req_addr, maint.req_data})
);

bind apl_host_update apl_host_update_chk #(
    .TABLE_WAY0 (TABLE_WAY0),
    .TABLE_WAY1 (TABLE_WAY1),
    .TABLE_STASH(TABLE_STASH)
) u_host_update_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .busy             (state != StateIdle),
    .done             (done),
    .finish_valid     (finish_valid),
    .finish_table     (finish_table),
    .finish_fire      (finish_valid && finish_ready),
    .stash_req_fire   (stash_maint.req_valid && stash_maint.req_ready),
    .stash_req_op     (stash_maint.req_op),
    .stash_staged     (stash_maint.staged),
    .stash_commit_done(stash_maint.commit_done),
    .way_staged       (way_staged),
    .commit_state     (state == StateCommit),
    .report_state     (state == StateReport),
    .hold_state       (state == StateHold),
    .finish_state     (state == StateFinish),
    .client           (client),
    .target_table     (target_stash ? TABLE_STASH : (target_way ? TABLE_WAY1 : TABLE_WAY0)),
    .finish_status    (finish_status),
    .held             (held),
    .staged_valid     (staged_valid),
    .staged_table     (staged_table)
);

bind apl_host_update apl_handshake_chk #(
    .WIDTH($bits(apl_table_t) + $bits(apl_status_e))
) u_host_finish_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(finish_valid),
    .ready(finish_ready),
    .data ({finish_table, finish_status})
);
