// Checkers bound into every block coder

bind fj_t1_coder fj_t1_coder_chk u_coder_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .handoff_valid   (handoff_valid),
    .handoff_ready   (handoff_ready),
    .handoff_job     (sym.job),
    .prepare         (prepare_q),
    .prepare_job     (bank_job_q[prepare_bank_q]),
    .prepare_passes  (prepared_passes),
    .stat_valid      (sym.stat_valid),
    .stat_ready      (sym.stat_ready),
    .stat_last       (stat_last),
    .stat            (stat),
    .job_end         (job_end),
    .out_bank        (out_bank),
    .stats_busy      (stats_busy),
    .stats_count     (u_stats.held_count[u_stats.send_bank]),
    .stats_count_next(pass_count_q[out_bank]),
    .advance         (scan_enable),
    .lane_active     (lane_active_q[out_bank]),
    .lane_writes     (lane_writes),
    .lane_room       (lane_room),
    .final_token     (final_q),
    .loaded          (loaded_q),
    .fetch_start     (fetch_start),
    .job_take        (job_take),
    .take_job        (job.data)
);

bind fj_t1_lane_fifo fj_t1_lane_fifo_chk #(
    .MaxWrite(MaxWrite)
) u_lane_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .close     (close),
    .written   (written),
    .mark_last (mark_last),
    .push_none (push_none),
    .push_count(push_count),
    .count     (count),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_symbol(out_symbol),
    .out_last  (out_last),
    .out_none  (out_none)
);

bind fj_t1_scan fj_t1_scan_chk u_scan_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (step),
    .column_valid(column_valid),
    .rows        (column.rows),
    .column      (column.column),
    .stripe      (column.stripe),
    .final_column(column.final_column)
);

bind fj_t1_fetch fj_t1_fetch_chk u_fetch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .read_valid     (read_valid),
    .read_addr      (read_addr),
    .width          (width[request_tag.bank]),
    .height         (height[request_tag.bank]),
    .response_valid (response_valid),
    .expect_response(response_due),
    .fifo_push      (fifo_push),
    .fifo_ready     (fifo_ready),
    .reserved       (reserved),
    .start          (start),
    .issue_valid    (issue.valid),
    .issue_complete (issue.complete),
    .issue_job_end  (issue.job_end),
    .issue_width    (width[bank]),
    .issue_height   (height[bank]),
    .issue_stripes  (stripes[bank]),
    .column_pop     (column_pop),
    .fifo_data      (fifo_data)
);

// The plane slot has no clock of its own, so the checker takes the context stage's
bind fj_t1_plane fj_t1_plane_chk u_plane_chk (
    .clk        (fj_t1_context.clk),
    .rst_n      (fj_t1_context.rst_n),
    .advance    (fj_t1_context.advance),
    .valid      (valid),
    .spp_coded  (spp_coded),
    .run_start  (run_start),
    .cup_coded  (cup_coded),
    .run_sign   (run_sign),
    .spp_context(spp_zero.cx),
    .cup_context(cup_zero.cx)
);

bind fj_t1_stats fj_t1_stats_chk u_stats_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .restart_q     (restart_q),
    .restart_bank_q(restart_bank_q),
    .total_carry   (total_carry),
    .issue         (issue),
    .send_bank     (send_bank)
);
