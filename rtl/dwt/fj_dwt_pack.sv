// Packs one band's samples, one a cycle, into beats of two, and closes a
// row's last beat at the row end even when it holds one sample.
module fj_dwt_pack
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic                         sample_valid,
    input  sample_t                      sample,
    input  logic                         row_end,
    input  logic                         tile_end,
    input  logic       [ ComponentW-1:0] component,
    input  logic                         high_line,
    input  logic       [TileHeightW-1:0] y,
    input  logic                         band_last,
    input  filter_e                      filter,
    input  logic                         deepest,
    input  logic       [     LevelW-1:0] resolution,
    output logic                         out_valid,
    output pack_beat_t                   out_data
);

  logic                        held_valid_q;
  sample_t                     held_q;
  logic       [TileWidthW-1:0] x_q;
  logic                        emit;
  logic                        pair;
  pack_beat_t                  out_q;
  logic                        out_valid_q;

  // A beat leaves with two samples, at a row end, or as a tile-end token
  assign pair = held_valid_q && sample_valid;
  assign emit = in_valid && (tile_end || pair || row_end && (held_valid_q || sample_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      x_q          <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      out_valid_q <= emit;
      if (in_valid) begin
        if (tile_end || row_end) begin
          held_valid_q <= 1'b0;
          x_q          <= '0;
        end else if (pair) begin
          held_valid_q <= 1'b0;
          x_q          <= x_q + TileWidthW'(2);
        end else if (sample_valid) begin
          held_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && sample_valid && !held_valid_q) held_q <= sample;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_q.sample[0]    <= held_valid_q ? held_q : sample;
      out_q.sample[1]    <= pair ? sample : '0;
      out_q.second_valid <= pair;
      out_q.component    <= component;
      out_q.high_line    <= high_line;
      out_q.x            <= x_q;
      out_q.y            <= y;
      out_q.row_last     <= row_end;
      out_q.band_last    <= band_last && row_end;
      out_q.filter       <= filter;
      out_q.deepest      <= deepest;
      out_q.resolution   <= resolution;
      out_q.tile_end     <= tile_end;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

endmodule
