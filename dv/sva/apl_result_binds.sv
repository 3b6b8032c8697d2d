// Result stage checker binds

bind apl_result_stage apl_result_chk u_result_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_in      (route.walk.valid),
    .token          (route.token),
    .result_read    (result_slot.read),
    .result_commit  (result_slot.commit),
    .group_read     (group_slot.read),
    .group_commit   (group_slot.commit),
    .bucket_read    (bucket_slot.read),
    .bucket_commit  (bucket_slot.commit),
    .next_hop_read  (next_hop_slot.read),
    .next_hop_commit(next_hop_slot.commit),
    .retire         (epoch.retire),
    .push           (result_valid),
    .push_ready     (fifo_in_ready),
    .release_credit (credit.release_credit),
    .tvalid         (m_axis_res_tvalid),
    .tready         (m_axis_res_tready),
    .tdata          (m_axis_res_tdata)
);
