// Top-level checker binds

bind apl_top apl_flow_chk u_flow_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_req_tready(s_axis_req_tready),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tready(m_axis_res_tready),
    .credits          (u_front_end.u_intake.credits),
    .fifo_count       (u_result_stage.fifo_count)
);
