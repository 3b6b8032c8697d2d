// Primitive checker binds

bind apl_fifo apl_handshake_chk #(
    .WIDTH(WIDTH)
) u_in_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
);

bind apl_fifo apl_handshake_chk #(
    .WIDTH(WIDTH)
) u_out_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

bind apl_fifo apl_fifo_chk #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(CountWidth),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind apl_skid apl_handshake_chk #(
    .WIDTH(WIDTH)
) u_in_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
);

bind apl_skid apl_handshake_chk #(
    .WIDTH(WIDTH)
) u_out_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

bind apl_skid apl_fifo_chk #(
    .DEPTH(2),
    .COUNT_WIDTH(2)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (2'(out_valid) + 2'(skid_valid))
);

bind apl_ram_queue apl_handshake_chk #(
    .WIDTH(WIDTH)
) u_out_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);

bind apl_ram_queue apl_fifo_chk #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(CountWidth),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind apl_ram_queue apl_ram_queue_chk #(
    .COUNT_WIDTH   (CountWidth),
    .WRITE_REGISTER(WRITE_REGISTER)
) u_ram_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out_valid),
    .write_valid(write_valid),
    .load       (load),
    .unread     (unread),
    .count      (count)
);

bind apl_mover apl_mover_chk #(
    .ENTRY_T(ENTRY_T),
    .SLOTS  (UnitSlots)
) u_mover_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start && !busy),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_op     (req_op),
    .rsp_valid  (rsp_valid),
    .write_slot (SLICED ? UnitSlots'(1) : UnitSlots'(1) << write_slot),
    .target_word(target_word),
    .write_word (write_word)
);

bind apl_inject_fanout apl_inject_fanout_chk #(
    .TARGETS       (TARGETS),
    .ANSWER_UNOWNED(ANSWER_UNOWNED)
) u_inject_fanout_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .upstream_valid(upstream.valid),
    .upstream_done (upstream.done),
    .child_valid   (valid_q),
    .owned         (owned),
    .done          (done),
    .latency       (latency),
    .deepest       (deepest)
);
