// Chunk output. Header entries and items leave in order, and after each
// packet header the packet's body chunks follow up to their end marker. A
// frame that met a read error ends with status AXI.
module fj_t2_emit
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          read_error,
    // header entries and body chunks
    input  logic          header_valid,
    output logic          header_ready,
    input  header_entry_t header,
    input  logic          body_valid,
    output logic          body_ready,
    input  body_chunk_t   body,
    // chunks out
    output logic          chunk_valid,
    input  logic          chunk_ready,
    output out_chunk_t    chunk,
    output logic          frame_end
);

  logic       in_body_q;
  logic       out_valid_q;
  out_chunk_t out_q;
  logic       load;
  logic       header_visible;
  logic       body_visible;
  out_chunk_t next;
  out_chunk_t last_header_q;

  assign load = !out_valid_q || chunk_ready;
  // An entry with no bytes only switches to the body
  assign header_visible = header.chunk.chunk != CHUNK_DATA || header.chunk.count != '0;
  assign body_visible = !body.packet_end;
  assign header_ready = rst_n && !in_body_q && (load || !header_visible);
  assign body_ready = rst_n && in_body_q && (load || !body_visible);

  always_comb begin
    next = header.chunk;
    if (header.chunk.chunk == CHUNK_FRAME_END && read_error) next.status = STATUS_AXI;
    if (in_body_q) begin
      next = last_header_q;
      next.chunk = CHUNK_DATA;
      next.data = body.data;
      next.count = body.count;
    end
    // Bytes past the count are sent as zero
    for (int i = 0; i < BeatBytes; i++) begin
      if (ChunkCountW'(i) >= next.count) next.data[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_body_q   <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (header_valid && header_ready && header.body_follows) in_body_q <= 1'b1;
      if (body_valid && body_ready && body.packet_end) in_body_q <= 1'b0;
      if (load) begin
        out_valid_q <= in_body_q ? (body_valid && body_visible) : (header_valid && header_visible);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_q <= next;
    if (header_valid && header_ready) last_header_q <= header.chunk;
  end

  assign chunk_valid = out_valid_q;
  assign chunk = out_q;
  assign frame_end = chunk_valid && chunk_ready && out_q.chunk == CHUNK_FRAME_END;

endmodule
