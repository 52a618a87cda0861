// Output stage. Chunks from fj_t2 become the codestream of each frame, packed
// into 16-byte beats and written to the channel's output ring at the running
// write position, with the main header when the first tile-part starts and
// Psot patched at each tile end. A frame is committed once every write of it
// has been answered without error, and dropped with status RING as soon as a
// beat would reach the read pointer. Every frame gets one completion entry.
module fj_out
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          fj_stream_if.dst    chunk,
          fj_ctx_rd_if.reader ctx_rd,
          fj_mem_wr_if.client mem_wr,
          fj_ring_if.out      ring,
          fj_stream_if.src    completion,
          fj_pulse_if.src     ring_drop,
          fj_pulse_if.src     tile_written,
          fj_pulse_if.src     frame_done
);

  // Boundary buffer
  logic                            chunk_valid;
  logic                            chunk_ready;
  out_chunk_t                      chunk_data;

  // Intake to packer
  logic                            item_valid;
  logic                            item_ready;
  item_t                           item;
  logic          [NumChannels-1:0] retire;

  // Packer to write path
  logic                            data_push;
  logic                            data_in_ready;
  beat_bytes_t                     data_beat;
  logic                            data_valid;
  logic                            data_ready;
  beat_bytes_t                     data_out;
  logic                            burst_push;
  logic                            burst_in_ready;
  burst_t                          burst_in;
  logic                            burst_valid;
  logic                            burst_ready;
  burst_t                          burst_out;

  // Reports
  logic                            record_valid;
  frame_record_t                   record;
  logic                            drop_valid;
  frame_ref_t                      drop_frame;
  logic                            tile_valid;
  tile_ref_t                       tile_done;
  logic                            drop_valid_q;
  frame_ref_t                      drop_frame_q;
  logic                            tile_valid_q;
  tile_ref_t                       tile_done_q;
  logic                            response_valid;
  channel_t                        response_channel;
  logic                            response_error;
  logic                            burst_queued_q;
  channel_t                        burst_channel_q;
  logic                            record_valid_q;
  frame_record_t                   record_q;

  fj_skid #(
      .WIDTH($bits(out_chunk_t))
  ) u_chunk_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chunk.valid),
      .in_ready (chunk.ready),
      .in_data  (chunk.data),
      .out_valid(chunk_valid),
      .out_ready(chunk_ready),
      .out_data (chunk_data)
  );

  fj_out_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .chunk_valid  (chunk_valid),
      .chunk_ready  (chunk_ready),
      .chunk        (chunk_data),
      .ctx_rd       (ctx_rd),
      .write_pointer(ring.write_pointer),
      .retire       (retire),
      .item_valid   (item_valid),
      .item_ready   (item_ready),
      .item         (item)
  );

  fj_out_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .read_pointer(ring.read_pointer),
      .data_push   (data_push),
      .data_ready  (data_in_ready),
      .data_beat   (data_beat),
      .burst_push  (burst_push),
      .burst_ready (burst_in_ready),
      .burst       (burst_in),
      .record_valid(record_valid),
      .record      (record),
      .drop_valid  (drop_valid),
      .drop_frame  (drop_frame),
      .tile_valid  (tile_valid),
      .tile_done   (tile_done)
  );

  // Beats and bursts waiting for the write path
  fj_fifo #(
      .WIDTH($bits(beat_bytes_t)),
      .DEPTH(DataDepth)
  ) u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (data_push),
      .in_ready   (data_in_ready),
      .in_data    (data_beat),
      .out_valid  (data_valid),
      .out_ready  (data_ready),
      .out_data   (data_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fj_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (burst_push),
      .in_ready   (burst_in_ready),
      .in_data    (burst_in),
      .out_valid  (burst_valid),
      .out_ready  (burst_ready),
      .out_data   (burst_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fj_out_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .burst_valid     (burst_valid),
      .burst_ready     (burst_ready),
      .burst           (burst_out),
      .data_valid      (data_valid),
      .data_ready      (data_ready),
      .data_beat       (data_out),
      .mem_wr          (mem_wr),
      .response_valid  (response_valid),
      .response_channel(response_channel),
      .response_error  (response_error)
  );

  // Queued bursts and frame records reach the retirement stage a cycle late,
  // which keeps the packer's beat logic off the burst counters. Both are
  // delayed alike, so a frame never settles before its last burst is counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_queued_q <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      burst_queued_q <= burst_push;
      record_valid_q <= record_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_push) burst_channel_q <= burst_in.channel;
    if (record_valid) record_q <= record;
  end

  fj_out_complete u_complete (
      .clk             (clk),
      .rst_n           (rst_n),
      .record_valid    (record_valid_q),
      .record          (record_q),
      .burst_queued    (burst_queued_q),
      .burst_channel   (burst_channel_q),
      .response_valid  (response_valid),
      .response_channel(response_channel),
      .response_error  (response_error),
      .ring            (ring),
      .completion      (completion),
      .frame_done      (frame_done),
      .retire          (retire)
  );

  // Pulses to fj_t2 and fj_sched, registered at the boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      tile_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_valid;
      tile_valid_q <= tile_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid) drop_frame_q <= drop_frame;
    if (tile_valid) tile_done_q <= tile_done;
  end

  assign ring_drop.valid    = drop_valid_q;
  assign ring_drop.data     = drop_frame_q;
  assign tile_written.valid = tile_valid_q;
  assign tile_written.data  = tile_done_q;

endmodule
