// Subband rectangles of one resolution and their regions in one precinct
// cell. The rectangles are formed when the resolution starts, the cell
// moves with the precinct loop, and each precinct clips the three bands to
// its cell, so the walk reads the band's region and whether it holds blocks.
module fj_rate_geometry_bands
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,

    // Steps of the walk
    input logic level_step,
    input logic resolution_step,
    input logic shift_step,
    input logic carry_step,
    input logic precinct_step,
    input logic clip_step,
    input logic restart,
    input logic advance,
    input logic row_end,

    // Resolution and band of the walk
    input logic [   LevelW-1:0] resolution,
    input logic [          1:0] band,
    input logic [   LevelW-1:0] band_level,
    input logic [   LevelW-1:0] band_level_held,
    input logic [2**LevelW-1:0] band_mask,
    input logic [          3:0] band_ppx,
    input logic [          3:0] band_ppy,

    // Tile-component rectangle and the first precinct of the resolution
    input logic [GeoW-1:0] tcx0,
    input logic [GeoW-1:0] tcy0,
    input logic [GeoW-1:0] tcx1,
    input logic [GeoW-1:0] tcy1,
    input logic [GeoW-1:0] px0,
    input logic [GeoW-1:0] py0,

    // Region of the band in the cell
    output logic [GeoW-1:0] region_x0,
    output logic [GeoW-1:0] region_y0,
    output logic [GeoW-1:0] region_x1,
    output logic [GeoW-1:0] region_y1,
    output logic            band_filled,
    output logic            band_first
);

  localparam int unsigned RoundW = 2 ** LevelW;

  logic [     2:0][GeoW-1:0] sx0_q;
  logic [     2:0][GeoW-1:0] sy0_q;
  logic [     2:0][GeoW-1:0] sx1_q;
  logic [     2:0][GeoW-1:0] sy1_q;
  logic [     2:0][GeoW-1:0] rx0_q;
  logic [     2:0][GeoW-1:0] ry0_q;
  logic [     2:0][GeoW-1:0] rx1_q;
  logic [     2:0][GeoW-1:0] ry1_q;
  logic [     2:0]           filled;
  logic [GeoW-1:0]           cell_column_q;
  logic [GeoW-1:0]           cell_column_next_q;
  logic [GeoW-1:0]           cell_row_q;
  logic [GeoW-1:0]           cell_row_next_q;
  logic [GeoW-1:0]           cell_x0_q;
  logic [GeoW-1:0]           cell_y0_q;
  logic [GeoW-1:0]           cell_x1_q;
  logic [GeoW-1:0]           cell_y1_q;

  // Subband rectangles of the resolution (Annex B.5)
  // A subband edge is (t + 2^n - 1 - o) >> n for the tile-component edge t
  // and band level n, where the offset o is 2^(n-1) on the high-pass side and
  // zero on the low-pass side. That is t >> n plus one when the bits shifted
  // out exceed o, so it takes a shift and a test, then an increment in two
  // parts.
  for (genvar b = 0; b < 3; b++) begin : g_subband
    logic              offset_x;
    logic              offset_y;
    logic [RoundW-1:0] offset_x_q;
    logic [RoundW-1:0] offset_y_q;
    logic [       3:0] up_q;
    logic [       3:0] up_carry_q;

    // Above resolution 0, HL is band 0, LH band 1 and HH band 2
    assign offset_x = resolution != '0 && b != 1;
    assign offset_y = resolution != '0 && b != 0;

    always_ff @(posedge clk) begin
      if (level_step) begin
        offset_x_q <= offset_x ? RoundW'((RoundW'(1) << band_level) >> 1) : '0;
        offset_y_q <= offset_y ? RoundW'((RoundW'(1) << band_level) >> 1) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (resolution_step) begin
        sx0_q[b] <= tcx0 >> band_level_held;
        sy0_q[b] <= tcy0 >> band_level_held;
        sx1_q[b] <= tcx1 >> band_level_held;
        sy1_q[b] <= tcy1 >> band_level_held;
        up_q[0]  <= (tcx0[RoundW-1:0] & band_mask) > offset_x_q;
        up_q[1]  <= (tcy0[RoundW-1:0] & band_mask) > offset_y_q;
        up_q[2]  <= (tcx1[RoundW-1:0] & band_mask) > offset_x_q;
        up_q[3]  <= (tcy1[RoundW-1:0] & band_mask) > offset_y_q;
      end else if (shift_step) begin
        {up_carry_q[0], sx0_q[b][GeoLowW-1:0]} <= (GeoLowW + 1)'(sx0_q[b][GeoLowW-1:0]) +
            (GeoLowW + 1)'(up_q[0]);
        {up_carry_q[1], sy0_q[b][GeoLowW-1:0]} <= (GeoLowW + 1)'(sy0_q[b][GeoLowW-1:0]) +
            (GeoLowW + 1)'(up_q[1]);
        {up_carry_q[2], sx1_q[b][GeoLowW-1:0]} <= (GeoLowW + 1)'(sx1_q[b][GeoLowW-1:0]) +
            (GeoLowW + 1)'(up_q[2]);
        {up_carry_q[3], sy1_q[b][GeoLowW-1:0]} <= (GeoLowW + 1)'(sy1_q[b][GeoLowW-1:0]) +
            (GeoLowW + 1)'(up_q[3]);
      end else if (carry_step) begin
        sx0_q[b][GeoW-1:GeoLowW] <= sx0_q[b][GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(up_carry_q[0]);
        sy0_q[b][GeoW-1:GeoLowW] <= sy0_q[b][GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(up_carry_q[1]);
        sx1_q[b][GeoW-1:GeoLowW] <= sx1_q[b][GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(up_carry_q[2]);
        sy1_q[b][GeoW-1:GeoLowW] <= sy1_q[b][GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(up_carry_q[3]);
      end
    end

    // Band region of the precinct cell
    always_ff @(posedge clk) begin
      if (clip_step) begin
        rx0_q[b] <= sx0_q[b] > cell_x0_q ? sx0_q[b] : cell_x0_q;
        ry0_q[b] <= sy0_q[b] > cell_y0_q ? sy0_q[b] : cell_y0_q;
        rx1_q[b] <= sx1_q[b] < cell_x1_q ? sx1_q[b] : cell_x1_q;
        ry1_q[b] <= sy1_q[b] < cell_y1_q ? sy1_q[b] : cell_y1_q;
      end
    end

    assign filled[b] = rx0_q[b] < rx1_q[b] && ry0_q[b] < ry1_q[b];
  end

  // Precinct cell in subband coordinates. The cell's column and row in the
  // precinct grid, and the ones after them, move with the loop counters, so
  // the edges need only a shift, which the precinct step takes before the
  // clip.
  always_ff @(posedge clk) begin
    if (restart) begin
      cell_column_q      <= px0;
      cell_column_next_q <= px0 + 1'b1;
      cell_row_q         <= py0;
      cell_row_next_q    <= py0 + 1'b1;
    end else if (advance) begin
      if (row_end) begin
        cell_column_q      <= px0;
        cell_column_next_q <= px0 + 1'b1;
        cell_row_q         <= cell_row_next_q;
        cell_row_next_q    <= cell_row_next_q + 1'b1;
      end else begin
        cell_column_q      <= cell_column_next_q;
        cell_column_next_q <= cell_column_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (precinct_step) begin
      cell_x0_q <= cell_column_q << band_ppx;
      cell_y0_q <= cell_row_q << band_ppy;
      cell_x1_q <= cell_column_next_q << band_ppx;
      cell_y1_q <= cell_row_next_q << band_ppy;
    end
  end

  // Region of the walk's band. A case rather than an index, because band
  // could address a fourth band.
  always_comb begin
    case (band)
      2'd1: begin
        region_x0   = rx0_q[1];
        region_y0   = ry0_q[1];
        region_x1   = rx1_q[1];
        region_y1   = ry1_q[1];
        band_filled = filled[1];
      end
      2'd2: begin
        region_x0   = rx0_q[2];
        region_y0   = ry0_q[2];
        region_x1   = rx1_q[2];
        region_y1   = ry1_q[2];
        band_filled = filled[2];
      end
      default: begin
        region_x0   = rx0_q[0];
        region_y0   = ry0_q[0];
        region_x1   = rx1_q[0];
        region_y1   = ry1_q[0];
        band_filled = filled[0];
      end
    endcase
  end

  // The first band of the precinct that holds blocks
  assign band_first = band == 2'd0 || (band == 2'd1 && !filled[0]) ||
      (band == 2'd2 && !filled[0] && !filled[1]);

endmodule
