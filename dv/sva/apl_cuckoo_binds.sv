// Cuckoo planner checker binds

bind apl_cuckoo_plan apl_cuckoo_plan_chk #(
    .BUCKET_W (BUCKET_W),
    .SLOTS    (SLOTS),
    .MAX_MOVES(MAX_MOVES)
) u_cuckoo_plan_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(start_valid),
    .start_ready(start_ready),
    .read_valid (read_valid),
    .read_ready (read_ready),
    .read_table (read_table),
    .rsp_valid  (rsp_valid),
    .done       (done),
    .plan_found (plan_found),
    .plan_error (plan_error),
    .plan_moves (plan_moves),
    .plan_table (plan_table),
    .plan_bucket(plan_bucket),
    .plan_slot  (plan_slot)
);

bind apl_cuckoo_plan apl_handshake_chk #(
    .WIDTH(BUCKET_W + 1)
) u_read_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(read_valid),
    .ready(read_ready),
    .data ({read_table, read_bucket})
);
