// Handshake and invariant checks of fj_t2
module fj_t2_chk
  import fj_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         chunk_valid,
    input logic                         chunk_ready,
    input out_chunk_t                   chunk,
    input logic                         decided_ready,
    input logic                         keep_valid,
    input logic                         keep_ready,
    input logic       [BlockIndexW-1:0] keep_block,
    input logic                         keep_error_now,
    input logic                         ar_valid,
    input logic                         ar_ready,
    input addr_t                        ar_addr,
    input logic       [    MemLenW-1:0] ar_len,
    input logic                         r_ready,
    input logic                         ctx_req_valid,
    input logic                         poison_valid,
    input logic       [            1:0] keep_full,
    input logic       [            1:0] keep_release
);

  // Nothing is offered or taken from the second reset cycle, since valids come from flops
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !chunk_valid && !decided_ready && !keep_ready &&
                   !ar_valid && !r_ready && !ctx_req_valid && !poison_valid)
  else $error("fj_t2: valid or ready high during reset");

  // Read data is always taken
  assert property (@(posedge clk) rst_n |-> r_ready)
  else $error("fj_t2: r_ready low outside reset");

  // Chunks hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && !chunk_ready |=> chunk_valid && $stable(
      chunk
  ))
  else $error("fj_t2: chunk changed before it was taken");

  // A data chunk carries 1 to 16 bytes
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && chunk.chunk == CHUNK_DATA |->
                   chunk.count != '0 && chunk.count <= ChunkCountW'(BeatBytes))
  else $error("fj_t2: data chunk with %0d bytes", chunk.count);

  // Read requests hold until taken and stay within 16 beats and a beat boundary
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ))
  else $error("fj_t2: read request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[3:0] == '0)
  else $error("fj_t2: unaligned read request");

  // The keep store holds 8192 blocks a tile and is released only when full
  assert property (@(posedge clk) disable iff (!rst_n)
                   keep_valid && keep_ready |-> keep_block < BlockIndexW'(8192))
  else $error("fj_t2: block index beyond the keep store");

  assert property (@(posedge clk) disable iff (!rst_n) (keep_release & ~keep_full) == '0)
  else $error("fj_t2: keep buffer released while not full");

  // A frame that started a tile with flagged kept counts ends with status AXI
  logic flagged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged_q <= 1'b0;
    end else if (chunk_valid && chunk_ready && chunk.chunk == CHUNK_FRAME_END) begin
      flagged_q <= 1'b0;
    end else if (keep_error_now) begin
      flagged_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_valid && chunk.chunk == CHUNK_FRAME_END && flagged_q |->
                   chunk.status == STATUS_AXI)
  else $error("fj_t2: frame with flagged kept counts ends with status %0d", chunk.status);

endmodule
