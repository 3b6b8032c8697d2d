// ACL engine checker binds

bind apl_acl_engine apl_acl_engine_chk #(
    .PENDING_DEPTH  (DeferredFreeDepth + 2),
    .PENDING_INDEX_W($clog2(DeferredFreeDepth + 2)),
    .PENDING_COUNT_W($clog2(DeferredFreeDepth + 3))
) u_acl_engine_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .command_valid     (command.valid),
    .command_ready     (command.ready),
    .commit_req_valid  (commit.req_valid),
    .commit_req_ready  (commit.req_ready),
    .commit_req_table  (commit.req_table),
    .commit_req_unlinks(commit.req_unlinks),
    .commit_status     (commit.req_completion.status),
    .commit_free_valid (commit.free_valid),
    .commit_free_ready (commit.free_ready),
    .staged            (staged),
    .slot_rsp_valid    (slot_rsp_valid),
    .mover_busy        (mover_busy),
    .mover_req_valid   (mover_req_valid),
    .mover_req_op      (mover_req_op),
    .mover_req_ready   (slot_accept_ready),
    .update_busy       (update_busy),
    .commit_waiting    (now.state == apl_acl_engine_pkg::StateCommitWait),
    .range_swapped     (range_swapped),
    .range_write_valid (range_write_valid),
    .range_swap        (is_range_swap),
    .commit_turn       (now.state == apl_acl_engine_pkg::StateCommit),
    .pending_push      (u_directory.pending_push),
    .pending_full      (u_directory.pending_full),
    .release_valid     (rule_release_valid),
    .release_ready     (rule_release_ready),
    .release_id        (rule_release_id),
    .pending           (u_directory.pending),
    .pending_head      (u_directory.pending_head),
    .pending_count     (u_directory.pending_count)
);

bind apl_acl_engine apl_handshake_chk #(
    .WIDTH($bits(apl_pkg::apl_completion_t))
) u_commit_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(commit.req_valid),
    .ready(commit.req_ready),
    .data (commit.req_completion)
);

bind apl_acl_engine apl_acl_move_chk #(
    .MAX_MOVES(apl_acl_engine_pkg::MaxMoves),
    .BANK_W   (apl_acl_engine_pkg::BankIndexWidth),
    .ADDR_W   (apl_acl_engine_pkg::SlotAddrWidth)
) u_acl_move_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .idle          (command.ready),
    .move_start    (u_mover.start),
    .moved_valid   (moved_valid),
    .moved_rule_id (moved_rule_id),
    .group         (now.group),
    .left_table    (u_mover.previous_table),
    .left_bucket   (u_mover.previous_bucket),
    .left_slot     (u_mover.previous_slot),
    .slot_req_valid(slot_req_valid),
    .slot_req_ready(slot_req_ready),
    .slot_req_op   (slot_req_op),
    .slot_req_bank (slot_req_bank),
    .slot_req_addr (slot_req_addr),
    .slot_req_slice(slot_req_slice),
    .slot_req_data (slot_req_data),
    .commit_done   (u_sequencer.commit_done)
);

bind apl_acl_engine apl_acl_slot_chk u_acl_slot_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(slot.req_valid),
    .req_ready(slot.req_ready),
    .req_bank (slot.req_bank),
    .req_op   (slot.req_op),
    .rsp_valid(slot.rsp_valid)
);
