// Checkers bound into fj_out

bind fj_out fj_out_chk u_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .chunk_valid     (chunk.valid),
    .chunk_ready     (chunk.ready),
    .chunk_data      (chunk.data),
    .req_valid       (ctx_rd.req_valid),
    .req_ready       (ctx_rd.req_ready),
    .req_channel     (ctx_rd.req_channel),
    .req_context     (ctx_rd.req_context),
    .req_word        (ctx_rd.req_word),
    .rsp_valid       (ctx_rd.rsp_valid),
    .aw_valid        (mem_wr.aw_valid),
    .aw_ready        (mem_wr.aw_ready),
    .aw_addr         (mem_wr.aw_addr),
    .aw_len          (mem_wr.aw_len),
    .aw_tag          (mem_wr.aw_tag),
    .w_valid         (mem_wr.w_valid),
    .w_ready         (mem_wr.w_ready),
    .w_data          (mem_wr.w_data),
    .w_strb          (mem_wr.w_strb),
    .w_last          (mem_wr.w_last),
    .b_ready         (mem_wr.b_ready),
    .completion_valid(completion.valid),
    .completion_ready(completion.ready),
    .completion_data (completion.data),
    .commit_valid    (ring.commit_valid),
    .done_valid      (frame_done.valid),
    .drop_valid      (ring_drop.valid),
    .written_valid   (tile_written.valid)
);

bind fj_out_intake fj_out_intake_chk u_intake_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .chunk_valid(chunk_valid),
    .chunk_ready(chunk_ready),
    .chunk      (chunk),
    .channel    (channel_q),
    .context_id (context_q),
    .reading    (reading_q)
);

bind fj_out_pack fj_out_pack_chk u_pack_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_valid    (item_valid),
    .item          (item),
    .data_push     (data_push),
    .data_ready    (data_ready),
    .burst_push    (burst_push),
    .burst_ready   (burst_ready),
    .burst         (burst),
    .drop_valid    (drop_valid),
    .dropped       (dropped_q),
    .here          (here_q),
    .next          (next_q),
    .size_less_beat(size_less_beat_q),
    .read_pointer  (read_pointer[channel_q])
);

bind fj_out_complete fj_out_complete_chk u_complete_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .record_valid    (record_valid),
    .record          (record),
    .held            (held_q),
    .outstanding     (outstanding_q),
    .burst_queued    (burst_queued),
    .burst_channel   (burst_channel),
    .response_valid  (response_valid),
    .response_channel(response_channel),
    .pick            (pick),
    .grant           (grant)
);
