// Front end checker binds

bind apl_front_end apl_handshake_chk #(
    .WIDTH(apl_pkg::RequestWidth)
) u_request_handshake_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_axis_req_tvalid),
    .ready(s_axis_req_tready),
    .data (s_axis_req_tdata)
);

bind apl_intake apl_intake_chk #(
    .CREDIT_W(CREDIT_W)
) u_intake_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_seen         (init_seen),
    .s_axis_req_tready (s_axis_req_tready),
    .accept            (accept),
    .release_credit    (release_credit),
    .credits           (credits),
    .token_request     (token_request),
    .token_taken       (token_taken),
    .entry_lookup_valid(entry_lookup.valid),
    .entry_token_valid (entry_token.valid)
);

bind apl_epoch_counter apl_epoch_counter_chk #(
    .IN_FLIGHT_LIMIT(IN_FLIGHT_LIMIT),
    .COUNT_W        (COUNT_W)
) u_epoch_counter_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enter       (enter),
    .advance     (advance),
    .retire      (retire),
    .retire_epoch(retire_epoch),
    .current     (current),
    .count       (count)
);

bind apl_range_matcher apl_range_matcher_chk u_range_matcher_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .swap  (swap),
    .shadow(shadow),
    .active(active)
);
