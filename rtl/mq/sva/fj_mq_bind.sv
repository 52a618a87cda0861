// Checkers bound into the MQ coder unit

bind fj_mq_engine fj_mq_engine_chk #(
    .LANES(LANES),
    .LaneW(LaneW)
) u_engine_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .lane_valid     (lane_valid),
    .lane_ready     (lane_ready),
    .lane_sym       (lane_sym),
    .lane_last      (lane_last),
    .lane_none      (lane_none),
    .lane_drop      (lane_drop),
    .held_valid_q   (held_valid_q),
    .credit_ok      (credit_ok),
    .issue          (issue),
    .issue_slot     (issue_slot),
    .s1_valid_q     (s1_valid_q),
    .s1_slot_q      (s1_slot_q),
    .s3_valid_q     (s3_valid_q),
    .s3_slot_q      (s3_slot_q),
    .s3_first_out_q (s3_first_out_q),
    .s3_second_out  (s3_second_out),
    .s3_third_shift (s3_third_shift),
    .s3_second_count(s3_first.count),
    .s3_emit_bytes  (s3_emit_bytes),
    .s3_emit_count  (s3_emit_count),
    .queue_push     (queue_push),
    .queue_pop      (queue_pop),
    .queue_count_q  (queue_count_q)
);

bind fj_mq_buffer fj_mq_buffer_chk #(
    .BUFFER_PAGES(BUFFER_PAGES)
) u_buffer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_start),
    .seal           (seal),
    .drain_page_done(drain_page_done),
    .drain_page_q   (drain_page_q),
    .drain_pages_q  (drain_pages_q),
    .page_wait      (page_wait),
    .engine_ready   (engine_ready),
    .write_now      (write_now),
    .need_page      (need_page),
    .entry_pass     (entry_pass),
    .drop_now       (drop_now),
    .victim         (victim),
    .victim_words   (victim_words),
    .free_head_q    (free_head_q),
    .free_count_q   (free_count_q),
    .head_q         (head_q),
    .tail_q         (tail_q),
    .words_q        (words_q),
    .drain_read     (drain_read),
    .in_job         (in_job),
    .dropped_q      (dropped_q)
);

bind fj_mq_drain fj_mq_drain_chk u_drain_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .data_start   (data_start),
    .phase_q      (phase_q),
    .pack_push    (pack_push),
    .pack_beat    (pack_beat),
    .queue_pop    (queue_pop),
    .queue_count_q(queue_count_q),
    .read_valid   (read_valid),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_addr     (req_addr),
    .req_len      (req_len),
    .beat_valid   (beat_valid),
    .beat_ready   (beat_ready)
);

bind fj_mq_coder fj_mq_coder_chk u_coder_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (sym.job_valid),
    .job_ready       (sym.job_ready),
    .job             (sym.job),
    .sym_valid       (sym.sym_valid),
    .stat_valid      (sym.stat_valid),
    .stat_ready      (sym.stat_ready),
    .stat            (sym.stat),
    .stat_last       (sym.stat_last),
    .first_pass_q    (first_pass_q),
    .pass_count_q    (pass_count_q),
    .stat_count_q    (stat_count_q),
    .state_q         (state_q),
    .track_valid_q   (track_valid_q),
    .track_issued_q  (track_issued_q),
    .track_returned_q(track_returned_q),
    .resp_valid      (resp_valid),
    .done_valid      (done_valid),
    .done_ready      (done_ready),
    .done_job        (done_job)
);

bind fj_mq_arb fj_mq_arb_chk u_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .aw_valid        (mem_wr.aw_valid),
    .aw_ready        (mem_wr.aw_ready),
    .aw_addr         (mem_wr.aw_addr),
    .aw_len          (mem_wr.aw_len),
    .aw_tag          (mem_wr.aw_tag),
    .w_valid         (mem_wr.w_valid),
    .w_ready         (mem_wr.w_ready),
    .w_last          (mem_wr.w_last),
    .b_valid         (mem_wr.b_valid),
    .b_ready         (mem_wr.b_ready),
    .b_tag           (mem_wr.b_tag),
    .req_valid       (alloc.req_valid),
    .req_ready       (alloc.req_ready),
    .req_bytes       (alloc.req_bytes),
    .done_valid      (alloc.done_valid),
    .done_ready      (alloc.done_ready),
    .done_coder      (alloc.done_coder),
    .wr_req_ready    (wr_req_ready),
    .alloc_req_ready (alloc_req_ready),
    .done_ready_coder(done_ready),
    .alloc_rsp_valid (alloc_rsp_valid)
);
