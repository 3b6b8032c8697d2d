// Cuckoo move visibility binds

bind apl_mover apl_mover_visible_chk #(
    .ENTRY_T  (ENTRY_T),
    .SLOTS    (SLOTS),
    .BUCKET_W (BUCKET_W),
    .MAX_MOVES(MAX_MOVES),
    .SLICED   (SLICED)
) u_mover_visible_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start && !busy),
    .busy       (busy),
    .error      (error),
    .moves      (moves),
    .plan_table (plan_table),
    .plan_bucket(plan_bucket),
    .plan_slot  (plan_slot),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_table  (req_table),
    .req_op     (req_op),
    .req_bucket (req_bucket),
    .req_slot   (req_slot),
    .req_data   (req_data),
    .rsp_valid  (rsp_valid),
    .rsp_data   (rsp_data),
    .rsp_ecc    (rsp_ecc)
);
