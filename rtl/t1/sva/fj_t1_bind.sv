// Checkers bound into every block coder

bind fj_t1_coder fj_t1_coder_chk u_coder_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .handoff_valid(handoff_valid),
    .handoff_ready(handoff_ready),
    .job_q        (job_q),
    .stat_valid   (stat_valid),
    .stat_ready   (stat_ready),
    .stat_last    (stat_last),
    .stat         (stat),
    .start        (start),
    .wrap         (wrap),
    .stats_busy   (stats_busy),
    .stats_count  (u_stats.held_count),
    .advance      (scan_enable),
    .pass_count   (pass_count),
    .lane_active  (lane_active),
    .lane_group   (lane_group),
    .lane_room    (lane_room),
    .scanning     (scanning)
);

bind fj_t1_lane_fifo fj_t1_lane_fifo_chk #(
    .MaxWrite(MaxWrite)
) u_lane_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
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

bind fj_t1_fetch fj_t1_fetch_chk u_fetch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .read_valid     (read_valid),
    .read_addr      (read_addr),
    .width          (width),
    .height         (height),
    .response_valid (response_valid),
    .expect_response(response_due),
    .fifo_push      (fifo_push),
    .fifo_ready     (fifo_ready),
    .reserved       (reserved)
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
