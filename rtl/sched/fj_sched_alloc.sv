// Coded-area pointers of the tiles open for coding. Each channel has four
// entries per frame context, picked by the context and the low two bits of
// the tile index, so a channel's next frame can be admitted while its last
// one is still coding. Admission opens an entry only when it is free, and the
// entry closes when the tile's last block is done. An allocation request is
// answered with the tile's data pointer three cycles after its handshake, and
// the pointer moves on by the request's bytes rounded up to 16, one request
// per cycle.
module fj_sched_alloc
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile opened by admission
    input logic                       open_valid,
    input channel_t                   open_channel,
    input context_t                   open_context,
    // The low tile-index bits pick the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [ TileIndexW-1:0] open_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    input addr_t                      open_pointer,
    input logic     [BlockIndexW-1:0] open_blocks,

    // Block whose last job is done
    input logic        close_valid,
    // Only the frame and tile of a closing block are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input block_done_t close_block,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation requests from the coders
    input  logic                      req_valid,
    output logic                      req_ready,
    input  channel_t                  req_channel,
    input  context_t                  req_context,
    // The low tile-index bits pick the entry, and an open entry is unique
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [TileIndexW-1:0] req_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [          31:0] req_bytes,
    output logic                      rsp_valid,
    output addr_t                     rsp_addr,

    output logic [NumChannels-1:0][TileEntries-1:0] entry_busy
);

  localparam int unsigned EntryIndexW = ChannelW + TileEntryW;
  localparam int unsigned NumEntries = NumChannels * TileEntries;

  logic  [ NumEntries-1:0]                  valid_q;
  addr_t [ NumEntries-1:0]                  pointer_q;
  logic  [ NumEntries-1:0][BlockIndexW-1:0] left_q;

  logic  [EntryIndexW-1:0]                  open_entry;
  logic  [EntryIndexW-1:0]                  close_entry;

  // Request pipeline
  logic                                     req_ready_q;
  logic                                     stage1_q;
  logic  [EntryIndexW-1:0]                  entry1_q;
  addr_t                                    size1_q;
  addr_t                                    current;
  logic                                     stage2_q;
  addr_t                                    addr2_q;
  logic                                     rsp_valid_q;
  addr_t                                    rsp_addr_q;

  assign open_entry = {open_channel, tile_entry(open_context, open_tile)};
  assign close_entry = {
    close_block.channel, tile_entry(close_block.context_id, close_block.tile_index)
  };

  // Requests are taken from the second cycle after reset on
  always_ff @(posedge clk) begin
    if (!rst_n) req_ready_q <= 1'b0;
    else req_ready_q <= 1'b1;
  end

  assign req_ready = req_ready_q;

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      left_q  <= '0;
    end else begin
      if (open_valid) begin
        valid_q[open_entry] <= 1'b1;
        left_q[open_entry]  <= open_blocks;
      end
      if (close_valid) begin
        left_q[close_entry] <= left_q[close_entry] - 1'b1;
        if (left_q[close_entry] == BlockIndexW'(1)) valid_q[close_entry] <= 1'b0;
      end
    end
  end

  // Stage 1: request and rounded size
  always_ff @(posedge clk) begin
    if (!rst_n) stage1_q <= 1'b0;
    else stage1_q <= req_valid && req_ready;
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      entry1_q <= {req_channel, tile_entry(req_context, req_tile)};
      size1_q  <= (req_bytes + 32'd15) & ~32'd15;
    end
  end

  // Stage 2: read and move the pointer. The entry written by the previous
  // request is already updated, so no bypass is needed.
  assign current = pointer_q[entry1_q];

  always_ff @(posedge clk) begin
    if (open_valid) pointer_q[open_entry] <= open_pointer;
    if (stage1_q) pointer_q[entry1_q] <= current + size1_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      stage2_q    <= stage1_q;
      rsp_valid_q <= stage2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_q) addr2_q <= current;
    if (stage2_q) rsp_addr_q <= addr2_q;
  end

  // Stage 3: the response register
  assign rsp_valid = rsp_valid_q && rst_n;
  assign rsp_addr  = rsp_addr_q;

  for (genvar c = 0; c < NumChannels; c++) begin : g_busy
    for (genvar e = 0; e < TileEntries; e++) begin : g_entry
      assign entry_busy[c][e] = valid_q[c*TileEntries+e];
    end
  end

endmodule
