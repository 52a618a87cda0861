// Checkers bound into the coefficient spill

bind fj_cbuild_spill fj_cbuild_spill_chk u_spill_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tile_valid     (tile_in.valid),
    .tile_ready     (tile_in.ready),
    .tile_data      (tile_cmd),
    .coef_valid     (coef_valid),
    .coef_ready     (coef_ready),
    .coef_odd       (coef.x[0]),
    .geometry_done  (geometry_done),
    .coef_base      (coef_base_q),
    .block_32       (block_32_q),
    .total_blocks   (total_blocks),
    .total_columns  (total_columns),
    .aw_valid       (spill_wr.aw_valid),
    .aw_ready       (spill_wr.aw_ready),
    .aw_addr        (spill_wr.aw_addr),
    .aw_len         (spill_wr.aw_len),
    .aw_tag         (spill_wr.aw_tag),
    .aw_tile_end    (u_issue.aw_burst.meta.tile_end),
    .w_valid        (spill_wr.w_valid),
    .w_ready        (spill_wr.w_ready),
    .w_data         (spill_wr.w_data),
    .w_strb         (spill_wr.w_strb),
    .w_last         (spill_wr.w_last),
    .b_valid        (spill_wr.b_valid),
    .b_ready        (spill_wr.b_ready),
    .b_tag          (spill_wr.b_tag),
    .progress_valid (progress.valid),
    .progress_data  (progress_data),
    .spilled_valid  (tile_spilled.valid),
    .spilled_data   (tile_spilled_data),
    .poison_valid   (poison.valid),
    .merge_valid    (u_pack.m_valid_q),
    .merge_tile_end (u_pack.m_meta_q.tile_end),
    .merge_block_end(u_pack.m_block_end_q)
);

// Credits and output of the quantizer
bind fj_cbuild_spill_quant fj_cbuild_spill_quant_chk u_quant_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .in_ready  (in_ready),
    .push      (valid_q[Stages-1]),
    .fifo_ready(fifo_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_beat  (out_beat)
);

// Context reads of the step table
bind fj_cbuild_spill_steps fj_cbuild_spill_steps_chk u_steps_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tile_fire        (tile_fire),
    .tile_irreversible(tile_irreversible),
    .claimed          (claimed_q),
    .claim            (claim),
    .words_ready      (words_ready),
    .tile_first       (tile_first),
    .tile_channel     (tile_channel),
    .tile_context     (tile_context),
    .words_channel    (words_channel_q),
    .words_context    (words_context_q),
    .fetch_active     (fetch_active_q),
    .req_valid        (ctx_rd.req_valid),
    .req_ready        (ctx_rd.req_ready),
    .req_channel      (ctx_rd.req_channel),
    .req_context      (ctx_rd.req_context),
    .req_word         (ctx_rd.req_word),
    .rsp_valid        (ctx_rd.rsp_valid),
    .request_count    (request_count_q),
    .response_count   (response_count_q)
);

// Neither staging RAM is read at a word not yet written
bind fj_cbuild_spill_pack fj_ram_chk #(
    .DEPTH          (fj_cbuild_spill_pkg::StageColumns),
    .CHECK_UNWRITTEN(1'b1)
) u_state_ram_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (state_read),
    .read_addr (c_slot),
    .write_en  (w1_valid_q),
    .write_addr(w1_slot_q)
);

bind fj_cbuild_spill_stage fj_ram_chk #(
    .DEPTH          (fj_cbuild_spill_pkg::BeatRamDepth),
    .CHECK_UNWRITTEN(1'b1)
) u_beat_ram_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (ram_read),
    .read_addr ({head.slot, drain_beat_q[fj_cbuild_spill_pkg::StagedBeatW-1:0]}),
    .write_en  (ram_write),
    .write_addr({entry.slot, current_beat[fj_cbuild_spill_pkg::StagedBeatW-1:0]})
);

// Group queue occupancy and order
bind fj_cbuild_spill_queue fj_cbuild_spill_queue_chk #(
    .DEPTH(DEPTH)
) u_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .head_valid(head_valid),
    .pop       (pop),
    .head      (head)
);

// Read bursts, slot grants, fill reports and tile reports of the read-back
bind fj_cbuild_readback fj_cbuild_readback_chk u_readback_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ar_valid    (readback_rd.ar_valid),
    .ar_ready    (readback_rd.ar_ready),
    .ar_addr     (readback_rd.ar_addr),
    .ar_len      (readback_rd.ar_len),
    .ar_tag      (readback_rd.ar_tag),
    .r_valid     (readback_rd.r_valid),
    .r_ready     (readback_rd.r_ready),
    .r_last      (readback_rd.r_last),
    .r_tag       (readback_rd.r_tag),
    .slot_request(slot_request),
    .grant_valid (slot_grant.valid),
    .grant_ready (slot_grant.ready),
    .grant_data  (slot_grant.data),
    .write_valid (write_valid),
    .write_slot  (write_slot),
    .start_valid (start_valid),
    .start_data  (start_data),
    .fill_valid  (fill_valid),
    .fill_data   (fill_data),
    .done_valid  (done_valid),
    .done_data   (done_data)
);

// No slot is read in the cycle it is written
bind fj_cbuild_slots fj_cbuild_slots_chk u_slots_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(write_valid),
    .write_slot (write_slot),
    .read_valid (read_valid),
    .read_slot  (read_slot),
    .read_addr  (read_addr)
);

bind fj_cbuild_readback_fetch fj_cbuild_readback_fetch_chk u_fetch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .free      (free_q),
    .free_count(free_count_q),
    .held      (held)
);
