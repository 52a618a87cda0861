// Packet builder. A frame decided by fj_rate is walked tile by tile and packet
// by packet in the progression order. The header path reads the block records
// of each packet twice, once to fill the tag trees and once to code the
// header, while the body path reads the same records again to find the coded
// bytes and copies them. Both paths run ahead of the output as far as their
// buffers allow, so the next packet's records are read while this one's data
// is copied. A read error, or a kept count that fj_rate flags because its own
// record read failed, stops the copy and ends the frame with status AXI.
module fj_t2
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          fj_stream_if.dst    frame_decided,
          fj_stream_if.dst    block_keep,
          fj_ctx_rd_if.reader ctx_rd,
          fj_mem_rd_if.client mem_rd,
          fj_pulse_if.dst     ring_drop,
          fj_stream_if.src    chunk,
          fj_pulse_if.src     poison
);

  localparam int unsigned NumFetches = 3;
  localparam int unsigned MetaDepth = 32;

  // Frame state
  logic                                                           frame_active;
  frame_ref_t                                                     frame;
  logic                                                           frame_end;
  logic                                                           read_error_q;
  logic                                                           failed_q;
  logic                                                           poison_q;
  logic                                                           skip_q;
  logic                                                           read_error_now;
  logic                                                           keep_error_now;
  logic                                                           frame_first;

  // Items
  logic                                                           item_valid;
  logic                                                           item_to_body;
  logic                                                           item_ready;
  item_t                                                          item;
  logic                                                           header_item_in_ready;
  logic                                                           body_item_in_ready;
  logic                                                           header_item_valid;
  logic                                                           header_item_ready;
  item_t                                                          header_item;
  logic                                                           body_item_valid;
  logic                                                           body_item_ready;
  item_t                                                          body_item;

  // Keep store
  logic          [                           1:0]                 keep_full;
  logic          [                           1:0]                 keep_error;
  logic          [                           1:0]                 keep_release;
  logic          [                           1:0]                 keep_request;
  logic          [                           1:0]                 keep_buffer;
  block_t        [                           1:0]                 keep_block;
  logic          [                           1:0]                 keep_grant;
  logic          [                     PassW-1:0]                 keep_kept;
  logic          [                           1:0]                 header_done_q;
  logic          [                           1:0]                 body_done_q;
  logic                                                           header_tile_done;
  logic                                                           body_tile_done;
  logic                                                           body_tile_buffer;

  // Fetches: header records, body records, coded data
  logic          [                NumFetches-1:0]                 command_valid;
  logic          [                NumFetches-1:0]                 command_ready;
  addr_t         [                NumFetches-1:0]                 command_addr;
  logic          [                NumFetches-1:0][BeatCountW-1:0] command_beats;
  logic          [                NumFetches-1:0]                 ar_valid;
  logic          [                NumFetches-1:0]                 ar_ready;
  addr_t         [                NumFetches-1:0]                 ar_addr;
  logic          [                NumFetches-1:0][   MemLenW-1:0] ar_len;
  logic          [                NumFetches-1:0][   MemTagW-1:0] ar_tag;
  logic          [                NumFetches-1:0]                 beat_in_valid;
  logic          [                NumFetches-1:0]                 beat_valid;
  logic          [                NumFetches-1:0]                 beat_ready;
  logic          [                NumFetches-1:0][  AxiDataW-1:0] beat_data;
  logic                                                           grant_valid;
  logic          [                NumFetches-1:0]                 grant;
  // The one-hot grant selects the request; the index is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic          [                           1:0]                 grant_index;
  // verilator lint_on UNUSEDSIGNAL

  // Header path
  logic                                                           meta_in_valid;
  logic                                                           meta_in_ready;
  meta_t                                                          meta_in;
  logic                                                           meta_valid;
  logic                                                           meta_ready;
  meta_t                                                          meta;
  logic                                                           header_in_valid;
  logic                                                           header_in_ready;
  header_entry_t                                                  header_in;
  logic                                                           header_valid;
  logic                                                           header_ready;
  header_entry_t                                                  header;

  // Body path
  logic                                                           segment_in_valid;
  logic                                                           segment_in_ready;
  segment_t                                                       segment_in;
  logic                                                           segment_valid;
  logic                                                           segment_ready;
  segment_t                                                       segment;
  logic                                                           body_valid;
  logic                                                           body_ready;
  body_chunk_t                                                    body;

  // Only the handshakes of the queues are used
  // verilator lint_off UNUSEDSIGNAL
  logic          [   $clog2(ItemFifoDepth+1)-1:0]                 header_items_count;
  logic                                                           header_items_full;
  logic                                                           header_items_empty;
  logic                                                           header_items_almost_full;
  logic          [   $clog2(ItemFifoDepth+1)-1:0]                 body_items_count;
  logic                                                           body_items_full;
  logic                                                           body_items_empty;
  logic                                                           body_items_almost_full;
  logic          [       $clog2(MetaDepth+1)-1:0]                 meta_count;
  logic                                                           meta_full;
  logic                                                           meta_empty;
  logic                                                           meta_almost_full;
  logic          [ $clog2(HeaderFifoDepth+1)-1:0]                 headers_count;
  logic                                                           headers_full;
  logic                                                           headers_empty;
  logic                                                           headers_almost_full;
  logic          [$clog2(SegmentFifoDepth+1)-1:0]                 segments_count;
  logic                                                           segments_full;
  logic                                                           segments_empty;
  logic                                                           segments_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  // Frames and items
  fj_t2_frame u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .decided_valid  (frame_decided.valid),
      .decided_ready  (frame_decided.ready),
      .decided        (frame_decided.data),
      .ctx_req_valid  (ctx_rd.req_valid),
      .ctx_req_ready  (ctx_rd.req_ready),
      .ctx_req_channel(ctx_rd.req_channel),
      .ctx_req_context(ctx_rd.req_context),
      .ctx_req_word   (ctx_rd.req_word),
      .ctx_rsp_valid  (ctx_rd.rsp_valid),
      .ctx_rsp_data   (ctx_rd.rsp_data),
      .keep_full      (keep_full),
      .keep_release   (keep_release),
      .item_valid     (item_valid),
      .item_to_body   (item_to_body),
      .item_ready     (item_ready),
      .item           (item),
      .frame_end      (frame_end),
      .frame_active   (frame_active),
      .frame          (frame)
  );

  assign item_ready = header_item_in_ready && (!item_to_body || body_item_in_ready);

  fj_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemFifoDepth)
  ) u_header_items (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (item_valid && item_ready),
      .in_ready   (header_item_in_ready),
      .in_data    (item),
      .out_valid  (header_item_valid),
      .out_ready  (header_item_ready),
      .out_data   (header_item),
      .count      (header_items_count),
      .full       (header_items_full),
      .empty      (header_items_empty),
      .almost_full(header_items_almost_full)
  );

  fj_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemFifoDepth)
  ) u_body_items (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (item_valid && item_ready && item_to_body),
      .in_ready   (body_item_in_ready),
      .in_data    (item),
      .out_valid  (body_item_valid),
      .out_ready  (body_item_ready),
      .out_data   (body_item),
      .count      (body_items_count),
      .full       (body_items_full),
      .empty      (body_items_empty),
      .almost_full(body_items_almost_full)
  );

  // Kept counts, released once both paths have finished the tile
  fj_t2_keep u_keep (
      .clk           (clk),
      .rst_n         (rst_n),
      .keep_valid    (block_keep.valid),
      .keep_ready    (block_keep.ready),
      .keep_data     (block_keep.data),
      .buffer_full   (keep_full),
      .buffer_error  (keep_error),
      .buffer_release(keep_release),
      .read_request  (keep_request),
      .read_buffer   (keep_buffer),
      .read_block    (keep_block),
      .read_grant    (keep_grant),
      .read_kept     (keep_kept)
  );

  assign header_tile_done = header_item_valid && header_item_ready &&
      header_item.kind == ITEM_TILE_END;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_done_q <= '0;
      body_done_q   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (keep_release[b]) begin
          header_done_q[b] <= 1'b0;
          body_done_q[b]   <= 1'b0;
        end else begin
          if (header_tile_done && header_item.keep_buffer == 1'(b)) header_done_q[b] <= 1'b1;
          if (body_tile_done && body_tile_buffer == 1'(b)) body_done_q[b] <= 1'b1;
        end
      end
    end
  end

  assign keep_release = header_done_q & body_done_q;

  // Frame errors and drops
  assign read_error_now = mem_rd.r_valid && mem_rd.r_error;
  assign frame_first = frame_decided.valid && frame_decided.ready;

  // A tile's flagged kept counts count from the tile's start, which always
  // comes before the frame's FRAME_END
  assign keep_error_now = item_valid && item_ready && item.kind == ITEM_TILE_START &&
      keep_error[item.keep_buffer];

  // Only the packet builder's own first read error of a frame is reported as
  // poison, because fj_rate already knows of its own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
      failed_q     <= 1'b0;
      skip_q       <= 1'b0;
      poison_q     <= 1'b0;
    end else begin
      poison_q <= read_error_now && !read_error_q && frame_active;
      if (frame_first) begin
        read_error_q <= 1'b0;
        failed_q     <= 1'b0;
        skip_q       <= 1'b0;
      end else begin
        if (read_error_now && frame_active) read_error_q <= 1'b1;
        if ((read_error_now && frame_active) || keep_error_now) begin
          failed_q <= 1'b1;
          skip_q   <= 1'b1;
        end
        if (ring_drop.valid && frame_active && ring_drop.data == frame) skip_q <= 1'b1;
      end
    end
  end

  assign poison.valid = poison_q;
  assign poison.data  = frame;

  // Header path
  fj_t2_header_issue u_header_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .item_valid   (header_item_valid),
      .item_ready   (header_item_ready),
      .item         (header_item),
      .skip         (skip_q),
      .keep_request (keep_request[0]),
      .keep_buffer  (keep_buffer[0]),
      .keep_block   (keep_block[0]),
      .keep_grant   (keep_grant[0]),
      .keep_kept    (keep_kept),
      .command_valid(command_valid[0]),
      .command_ready(command_ready[0]),
      .command_addr (command_addr[0]),
      .command_beats(command_beats[0]),
      .meta_valid   (meta_in_valid),
      .meta_ready   (meta_in_ready),
      .meta         (meta_in)
  );

  fj_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(MetaDepth)
  ) u_meta (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (meta_in_valid),
      .in_ready   (meta_in_ready),
      .in_data    (meta_in),
      .out_valid  (meta_valid),
      .out_ready  (meta_ready),
      .out_data   (meta),
      .count      (meta_count),
      .full       (meta_full),
      .empty      (meta_empty),
      .almost_full(meta_almost_full)
  );

  fj_t2_header_build u_header_build (
      .clk         (clk),
      .rst_n       (rst_n),
      .meta_valid  (meta_valid),
      .meta_ready  (meta_ready),
      .meta        (meta),
      .beat_valid  (beat_valid[0]),
      .beat_ready  (beat_ready[0]),
      .beat_data   (beat_data[0]),
      .header_valid(header_in_valid),
      .header_ready(header_in_ready),
      .header      (header_in)
  );

  fj_fifo #(
      .WIDTH($bits(header_entry_t)),
      .DEPTH(HeaderFifoDepth)
  ) u_headers (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (header_in_valid),
      .in_ready   (header_in_ready),
      .in_data    (header_in),
      .out_valid  (header_valid),
      .out_ready  (header_ready),
      .out_data   (header),
      .count      (headers_count),
      .full       (headers_full),
      .empty      (headers_empty),
      .almost_full(headers_almost_full)
  );

  // Body path
  fj_t2_body u_body (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid      (body_item_valid),
      .item_ready      (body_item_ready),
      .item            (body_item),
      .skip            (skip_q),
      .tile_done       (body_tile_done),
      .tile_done_buffer(body_tile_buffer),
      .keep_request    (keep_request[1]),
      .keep_buffer     (keep_buffer[1]),
      .keep_block      (keep_block[1]),
      .keep_grant      (keep_grant[1]),
      .keep_kept       (keep_kept),
      .command_valid   (command_valid[1]),
      .command_ready   (command_ready[1]),
      .command_addr    (command_addr[1]),
      .command_beats   (command_beats[1]),
      .beat_valid      (beat_valid[1]),
      .beat_ready      (beat_ready[1]),
      .beat_data       (beat_data[1]),
      .segment_valid   (segment_in_valid),
      .segment_ready   (segment_in_ready),
      .segment         (segment_in)
  );

  fj_fifo #(
      .WIDTH($bits(segment_t)),
      .DEPTH(SegmentFifoDepth)
  ) u_segments (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (segment_in_valid),
      .in_ready   (segment_in_ready),
      .in_data    (segment_in),
      .out_valid  (segment_valid),
      .out_ready  (segment_ready),
      .out_data   (segment),
      .count      (segments_count),
      .full       (segments_full),
      .empty      (segments_empty),
      .almost_full(segments_almost_full)
  );

  fj_t2_copy u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .skip         (skip_q),
      .segment_valid(segment_valid),
      .segment_ready(segment_ready),
      .segment      (segment),
      .command_valid(command_valid[2]),
      .command_ready(command_ready[2]),
      .command_addr (command_addr[2]),
      .command_beats(command_beats[2]),
      .beat_valid   (beat_valid[2]),
      .beat_ready   (beat_ready[2]),
      .beat_data    (beat_data[2]),
      .chunk_valid  (body_valid),
      .chunk_ready  (body_ready),
      .chunk        (body)
  );

  // Reads
  for (genvar f = 0; f < NumFetches; f++) begin : g_fetch
    localparam int unsigned Depth = f == 2 ? DataFifoDepth : RecordFifoDepth;
    localparam logic [MemTagW-1:0] Tag = f == 0 ? TagHeader : (f == 1 ? TagRecord : TagData);

    fj_t2_fetch #(
        .DEPTH(Depth),
        .TAG  (Tag)
    ) u_fetch (
        .clk          (clk),
        .rst_n        (rst_n),
        .command_valid(command_valid[f]),
        .command_ready(command_ready[f]),
        .command_addr (command_addr[f]),
        .command_beats(command_beats[f]),
        .ar_valid     (ar_valid[f]),
        .ar_ready     (ar_ready[f]),
        .ar_addr      (ar_addr[f]),
        .ar_len       (ar_len[f]),
        .ar_tag       (ar_tag[f]),
        .beat_in_valid(beat_in_valid[f]),
        .beat_in_data (mem_rd.r_data),
        .beat_valid   (beat_valid[f]),
        .beat_ready   (beat_ready[f]),
        .beat_data    (beat_data[f])
    );

    assign beat_in_valid[f] = mem_rd.r_valid && mem_rd.r_tag == Tag;
    assign ar_ready[f] = grant[f] && mem_rd.ar_ready;
  end

  fj_rr_arb #(
      .N(NumFetches)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_valid),
      .hold       (1'b0),
      .ready      (mem_rd.ar_ready),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign mem_rd.ar_valid = grant_valid;
  // Request of the granted fetch, selected by the one-hot grant
  always_comb begin
    mem_rd.ar_addr = '0;
    mem_rd.ar_len  = '0;
    mem_rd.ar_tag  = '0;
    for (int f = 0; f < NumFetches; f++) begin
      if (grant[f]) begin
        mem_rd.ar_addr = mem_rd.ar_addr | ar_addr[f];
        mem_rd.ar_len  = mem_rd.ar_len | ar_len[f];
        mem_rd.ar_tag  = mem_rd.ar_tag | ar_tag[f];
      end
    end
  end
  assign mem_rd.r_ready = rst_n;

  // Chunks out
  fj_t2_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_error  (failed_q),
      .header_valid(header_valid),
      .header_ready(header_ready),
      .header      (header),
      .body_valid  (body_valid),
      .body_ready  (body_ready),
      .body        (body),
      .chunk_valid (chunk.valid),
      .chunk_ready (chunk.ready),
      .chunk       (chunk.data),
      .frame_end   (frame_end)
  );

endmodule
