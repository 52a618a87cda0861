// Output merge. For each tile we first pass its command on, then take beats
// round robin from the streams of the levels it uses, and end the tile once
// every one of them shows its tile-end token. One beat is always held back,
// so that the tile's last beat can carry tile_last. No beat leaves while the
// tile command still waits at the unit's output, so the consumer always has
// the command before the first beat. A tile whose tokens report a saturated
// 9/7 value raises CLIP for its channel when it ends.
module fj_dwt_merge
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          tile_valid,
    output logic                          tile_ready,
    input  merge_tile_t                   tile,
    input  logic         [NumSources-1:0] source_valid,
    output logic         [NumSources-1:0] source_ready,
    input  merge_entry_t                  source_data   [NumSources],
    output logic                          tile_out_valid,
    input  logic                          tile_out_ready,
    output tile_cmd_t                     tile_out_data,
    input  logic                          tile_out_busy,
    output logic                          coef_valid,
    input  logic                          coef_ready,
    output coef_beat_t                    coef_data,
    output logic                          clip_valid,
    output channel_t                      clip_channel,
    output context_t                      clip_context
);

  localparam int unsigned SourceW = $clog2(NumSources);

  logic                        active_q;
  logic       [NumSources-1:0] mask_q;
  logic       [NumSources-1:0] mask;
  logic                        held_valid_q;
  // tile_last is set on the way out
  /* verilator lint_off UNUSEDSIGNAL */
  coef_beat_t                  held_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumSources-1:0] at_end;
  logic       [NumSources-1:0] request;
  logic                        all_end;
  logic                        grant_valid;
  logic       [NumSources-1:0] grant;
  logic       [   SourceW-1:0] grant_index;
  coef_beat_t                  granted;
  logic                        can_send;
  logic                        take;
  logic                        finish;
  logic       [NumSources-1:0] token_clip;
  channel_t                    channel_q;
  context_t                    context_q;

  // Sources of a tile
  always_comb begin
    mask = '0;
    if (tile.levels == '0) begin
      mask[BypassSource] = 1'b1;
    end else begin
      for (int l = 0; l < MaxLevels; l++) begin
        if (LevelW'(l) < tile.levels) begin
          mask[2*l]   = 1'b1;
          mask[2*l+1] = 1'b1;
        end
      end
    end
  end

  // Tile command goes out first
  assign tile_out_valid = tile_valid && !active_q;
  assign tile_out_data = tile.cmd;
  assign tile_ready = tile_out_valid && tile_out_ready;

  // Beats
  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      at_end[i]     = source_valid[i] && source_data[i].tile_end;
      token_clip[i] = at_end[i] && mask_q[i] && source_data[i].clip;
      request[i]    = active_q && mask_q[i] && source_valid[i] && !source_data[i].tile_end;
    end
  end

  assign all_end = active_q && (&(at_end | ~mask_q));
  assign can_send = !held_valid_q || coef_ready && !tile_out_busy;
  assign take = grant_valid && can_send;
  assign finish = all_end && held_valid_q && coef_ready && !tile_out_busy;

  fj_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .hold       (1'b0),
      .ready      (can_send),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  always_comb begin
    source_ready = '0;
    if (take) source_ready = grant;
    else if (finish) source_ready = mask_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      mask_q       <= '0;
      held_valid_q <= 1'b0;
    end else begin
      if (tile_ready) begin
        active_q <= 1'b1;
        mask_q   <= mask;
      end else if (finish) begin
        active_q <= 1'b0;
      end
      if (take) held_valid_q <= 1'b1;
      else if (finish) held_valid_q <= 1'b0;
    end
  end

  // Eleven sources on a 4-bit index, so the index is decoded rather than
  // used to read past the end of the array
  always_comb begin
    granted = '0;
    for (int i = 0; i < NumSources; i++) begin
      if (grant_index == SourceW'(i)) granted = source_data[i].beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take) held_q <= granted;
  end

  // Saturation report of the tile
  always_ff @(posedge clk) begin
    if (tile_ready) begin
      channel_q <= tile.cmd.channel;
      context_q <= tile.cmd.context_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) clip_valid <= 1'b0;
    else clip_valid <= finish && token_clip != '0;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      clip_channel <= channel_q;
      clip_context <= context_q;
    end
  end

  assign coef_valid = held_valid_q && (take || finish);
  assign coef_data = '{
          coef: held_q.coef,
          second_valid: held_q.second_valid,
          component: held_q.component,
          resolution: held_q.resolution,
          band: held_q.band,
          x: held_q.x,
          y: held_q.y,
          row_last: held_q.row_last,
          band_last: held_q.band_last,
          tile_last: finish
      };

endmodule
