// Checkers bound into the wavelet transform

bind fj_dwt fj_dwt_chk u_dwt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tile_in_valid  (tile_in.valid),
    .tile_in_ready  (tile_in.ready),
    .tile_in_data   (tile_in.data),
    .sample_in_valid(sample_in.valid),
    .sample_in_ready(sample_in.ready),
    .sample_in_data (sample_in.data),
    .tile_out_valid (tile_out.valid),
    .tile_out_ready (tile_out.ready),
    .tile_out_data  (tile_out.data),
    .coef_out_valid (coef_out.valid),
    .coef_out_ready (coef_out.ready),
    .coef_out_data  (coef_out.data),
    .clip           (clip)
);

bind fj_dwt_level fj_dwt_level_chk u_level_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_data        (in_data),
    .ll_valid       (ll_valid),
    .ll_ready       (ll_ready),
    .ll_data        (ll_data),
    .low_valid      (low_valid),
    .low_ready      (low_ready),
    .low_data       (low_data),
    .high_valid     (high_valid),
    .high_ready     (high_ready),
    .high_data      (high_data),
    .low_push       (low_push),
    .low_in_ready   (low_in_ready),
    .high_push      (high_push),
    .high_in_ready  (high_in_ready),
    .ll_push        (ll_push),
    .ll_in_ready    (ll_in_ready),
    .low_pack_valid (low_pack_valid),
    .low_pack       (low_pack),
    .high_pack_valid(high_pack_valid),
    .high_pack      (high_pack),
    .hout53_valid   (hout53_valid),
    .hout97_valid   (hout97_valid),
    .vert_token     (vert_token),
    .vert_clip      (vert_clip),
    .horz_token     (horz_token),
    .flag_in_ready  (flag_in_ready),
    .flag_valid     (flag_valid)
);

bind fj_dwt_horz97 fj_dwt_horz97_chk u_horz97_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .beat_valid (beat_valid),
    .beat_first (beat.first),
    .pass_beat  (pass_beat),
    .end_valid  (end_valid_q),
    .pending    (pending_q),
    .first_slot (first_slot_q),
    .drain_valid(drain_valid_q),
    .line_slot  (line_slot)
);

bind fj_dwt_vert fj_dwt_vert_chk u_vert_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(data_issue),
    .line_done(data_built.line_done),
    .word_index(word_index_q),
    .fill(input_fill),
    .word_line_first(word_first_q.line_first),
    .geom(data_geom),
    .tile_end_taken(tile_switch),
    .comp(data_comp),
    .desc(desc),
    .line_count(line_count_q),
    .temporal_read({temporal_ce[1] && !temporal_we[1], temporal_ce[0] && !temporal_we[0]}),
    .temporal_write(temporal_we),
    .data_read({data_ce[1] && !data_we[1], data_ce[0] && !data_we[0]}),
    .data_write(data_we),
    .write53(write53 && (v5_q.write_temporal || v5_q.write_data)),
    .write97(write97_valid && (write97.write_temporal || write97.write_data)),
    .desc_valid(desc_valid),
    .flush_issue(flush_issue),
    .flush_bank(flush_bank_q),
    .data_bank(bank_q),
    .flush_active(flush_active_q),
    .data_emit(data_issue && data_built.op.emit),
    .issue_phase(phase_q),
    .issue_bank(decided.bank),
    .issue_any(issue)
);

// Line buffers are never read where no tile has written since power-up, and
// the first tile on each bank sees every such read
bind fj_dwt_vert fj_ram_chk #(
    .DEPTH(Depth),
    .CHECK_UNWRITTEN(1'b1)
) u_temporal0_written_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (temporal_ce[0] && !temporal_we[0]),
    .read_addr (temporal_addr[0]),
    .write_en  (temporal_ce[0] && temporal_we[0]),
    .write_addr(temporal_addr[0])
);

bind fj_dwt_vert fj_ram_chk #(
    .DEPTH(Depth),
    .CHECK_UNWRITTEN(1'b1)
) u_temporal1_written_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (temporal_ce[1] && !temporal_we[1]),
    .read_addr (temporal_addr[1]),
    .write_en  (temporal_ce[1] && temporal_we[1]),
    .write_addr(temporal_addr[1])
);

bind fj_dwt_vert fj_ram_chk #(
    .DEPTH(Depth),
    .CHECK_UNWRITTEN(1'b1)
) u_data0_written_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (data_ce[0] && !data_we[0]),
    .read_addr (data_addr[0]),
    .write_en  (data_ce[0] && data_we[0]),
    .write_addr(data_addr[0])
);

bind fj_dwt_vert fj_ram_chk #(
    .DEPTH(Depth),
    .CHECK_UNWRITTEN(1'b1)
) u_data1_written_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_en   (data_ce[1] && !data_we[1]),
    .read_addr (data_addr[1]),
    .write_en  (data_ce[1] && data_we[1]),
    .write_addr(data_addr[1])
);
