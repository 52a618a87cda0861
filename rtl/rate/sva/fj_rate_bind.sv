// Checkers bound into the rate unit

bind fj_rate fj_rate_chk u_rate_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .coded_ready   (frame_coded.ready),
    .decided_valid (frame_decided.valid),
    .decided_ready (frame_decided.ready),
    .decided_data  (decision),
    .keep_valid    (block_keep.valid),
    .keep_ready    (block_keep.ready),
    .keep_data     (keep_out),
    .feedback_valid(feedback.valid),
    .poison_valid  (poison.valid),
    .ar_valid      (mem_rd.ar_valid),
    .ar_ready      (mem_rd.ar_ready),
    .ar_len        (mem_rd.ar_len),
    .ar_addr       (mem_rd.ar_addr),
    .r_ready       (mem_rd.r_ready),
    .in_read2      (state_q inside {T_READ2, T_KEPT, T_DIVIDEND, T_DIVIDE, T_FEEDBACK}),
    .ok_decided    (status_q == STATUS_OK),
    .pass_free     (u_reader.pass_free_q),
    .header_used   (u_reader.header_used_q)
);
