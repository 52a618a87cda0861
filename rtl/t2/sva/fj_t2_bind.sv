// Checkers bound into the packet builder

bind fj_t2 fj_t2_chk u_t2_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .chunk_valid   (chunk.valid),
    .chunk_ready   (chunk.ready),
    .chunk         (chunk.data),
    .decided_ready (frame_decided.ready),
    .keep_valid    (block_keep.valid),
    .keep_ready    (block_keep.ready),
    .keep_block    (block_keep.data.block_index),
    .keep_error_now(keep_error_now),
    .ar_valid      (mem_rd.ar_valid),
    .ar_ready      (mem_rd.ar_ready),
    .ar_addr       (mem_rd.ar_addr),
    .ar_len        (mem_rd.ar_len),
    .r_ready       (mem_rd.r_ready),
    .ctx_req_valid (ctx_rd.req_valid),
    .poison_valid  (poison.valid),
    .keep_full     (keep_full),
    .keep_release  (keep_release)
);

bind fj_t2_frame fj_t2_order_chk u_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .setup_done   (order_setup_done),
    .part_count   (part_count),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .request      (request),
    .stream       (u_order.pick_q.index),
    .finished     (order_finished),
    .grid_valid   (grid_valid),
    .grid_ready   (grid_ready),
    .grid         (grid)
);

bind fj_t2_tagtree fj_t2_tagtree_chk #(
    .NODE_WIDTH(NodeW)
) u_tagtree_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_valid(s1_valid_q && !(s1_scan_q && s1_first_touch_q)),
    .read_addr (s1_addr_q),
    .node      (node),
    .write_en  (s2_valid_q),
    .write_addr(s2_addr_q),
    .write_data(s2_word_q)
);
