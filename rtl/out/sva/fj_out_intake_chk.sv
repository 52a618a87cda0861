// Chunk order of fj_t2 as fj_out relies on it: FRAME_START, then tiles of
// TILE_START, DATA, PART_START and TILE_END, then FRAME_END, all of the started
// frame, with exactly the tile-parts that TILE_START announced
module fj_out_intake_chk
  import fj_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       chunk_valid,
    input logic       chunk_ready,
    input out_chunk_t chunk,
    input channel_t   channel,
    input context_t   context_id,
    input logic       reading
);

  logic       in_frame_q;
  logic       in_tile_q;
  logic       take;
  logic [7:0] part_q;
  logic [7:0] parts_q;

  assign take = chunk_valid && chunk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      in_tile_q  <= 1'b0;
      part_q     <= '0;
      parts_q    <= '0;
    end else if (take) begin
      unique case (chunk.chunk)
        CHUNK_FRAME_START: in_frame_q <= 1'b1;
        CHUNK_TILE_START: begin
          in_tile_q <= 1'b1;
          part_q    <= '0;
          parts_q   <= chunk.data[0];
        end
        CHUNK_PART_START:  part_q <= part_q + 1'b1;
        CHUNK_TILE_END:    in_tile_q <= 1'b0;
        CHUNK_FRAME_END:   in_frame_q <= 1'b0;
        default: begin
        end
      endcase
    end
  end

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk == CHUNK_FRAME_START |-> !in_frame_q && !reading)
  else $error("%m: FRAME_START inside a frame");

  a_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk != CHUNK_FRAME_START |->
      in_frame_q && chunk.channel == channel && chunk.context_id == context_id)
  else $error("%m: chunk outside its frame or of another frame");

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && (chunk.chunk == CHUNK_DATA || chunk.chunk == CHUNK_TILE_END ||
               chunk.chunk == CHUNK_PART_START) |-> in_tile_q)
  else $error("%m: DATA, PART_START or TILE_END outside a tile");

  // Tile-parts as announced
  a_part_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk == CHUNK_TILE_START |-> chunk.data[0] != '0)
  else $error("%m: TILE_START announces no tile-part");

  a_part_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk == CHUNK_PART_START |-> part_q + 8'd1 < parts_q)
  else $error("%m: PART_START past the announced tile-parts");

  a_part_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk == CHUNK_TILE_END |-> part_q + 8'd1 == parts_q)
  else $error("%m: TILE_END before the last announced tile-part");

  a_tile_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && (chunk.chunk == CHUNK_TILE_START || chunk.chunk == CHUNK_FRAME_END) |-> !in_tile_q)
  else $error("%m: TILE_START or FRAME_END inside a tile");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && chunk.chunk == CHUNK_DATA |-> chunk.count >= 1 && 32'(chunk.count) <= BeatBytes)
  else $error("%m: DATA chunk with a count outside 1 to 16");

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> chunk.chunk <= CHUNK_PART_START)
  else $error("%m: unknown chunk kind");

endmodule
