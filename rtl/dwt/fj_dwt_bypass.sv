// Zero-level path: the tile-component goes out as the LL band of
// resolution 0, tagged with its place, followed by a tile-end token. 9/7
// samples are rounded to the coefficient grid like any level output.
module fj_dwt_bypass
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         desc_valid,
    output logic         desc_ready,
    // Only the heights matter here, and the x count stands in for line_first
    /* verilator lint_off UNUSEDSIGNAL */
    input  level_desc_t  desc,
    input  logic         in_valid,
    output logic         in_ready,
    input  line_beat_t   in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         out_valid,
    input  logic         out_ready,
    output merge_entry_t out_data,
    output logic         clip
);

  logic                   end_pending_q;
  logic [ TileWidthW-1:0] x_q;
  logic [TileHeightW-1:0] y_q           [NumComponents];
  logic [TileHeightW-1:0] line_y;
  logic                   take;
  logic                   clip_sticky_q;

  assign in_ready = rst_n && desc_valid && !end_pending_q && out_ready;
  assign take = in_valid && in_ready;
  assign line_y = y_q[component_slot(in_data.component)];

  // Beat or token
  always_comb begin
    out_data = '0;
    out_data.beat.coef[0] = in_data.sample[0][CoefW-1:0];
    out_data.beat.coef[1] = in_data.second_valid ? in_data.sample[1][CoefW-1:0] : '0;
    if (desc.filter == FILTER_97) begin
      out_data.beat.coef[0] = round_coef(in_data.sample[0]);
      out_data.beat.coef[1] = in_data.second_valid ? round_coef(in_data.sample[1]) : '0;
    end
    out_data.beat.second_valid = in_data.second_valid;
    out_data.beat.component = in_data.component;
    out_data.beat.resolution = '0;
    out_data.beat.band = BAND_LL;
    out_data.beat.x = x_q;
    out_data.beat.y = line_y;
    out_data.beat.row_last = in_data.line_last;
    out_data.beat.band_last = in_data.line_last &&
        line_y == desc.comp[component_slot(in_data.component)].height - 1'b1;
    out_data.tile_end = end_pending_q;
    out_data.clip = end_pending_q && clip_sticky_q;
    out_valid = end_pending_q || in_valid && desc_valid && in_data.has_data;
  end

  assign desc_ready = end_pending_q && out_ready;

  assign clip = take && in_data.has_data && desc.filter == FILTER_97 && pair_clips(
      in_data.sample, in_data.second_valid
  );

  // The tile's token carries its saturation
  always_ff @(posedge clk) begin
    if (!rst_n) clip_sticky_q <= 1'b0;
    else if (end_pending_q && out_ready) clip_sticky_q <= 1'b0;
    else if (clip) clip_sticky_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending_q <= 1'b0;
      x_q           <= '0;
      for (int c = 0; c < NumComponents; c++) y_q[c] <= '0;
    end else if (end_pending_q) begin
      if (out_ready) begin
        end_pending_q <= 1'b0;
        for (int c = 0; c < NumComponents; c++) y_q[c] <= '0;
      end
    end else if (take) begin
      x_q <= in_data.line_last ? '0 : x_q + TileWidthW'(2);
      if (in_data.line_last) y_q[in_data.component] <= line_y + 1'b1;
      if (in_data.tile_end) end_pending_q <= 1'b1;
    end
  end

endmodule
