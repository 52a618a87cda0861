// Code-block walk of one frame for the rate unit. We walk the tile grid in
// raster order and, in each tile, the components, resolutions, subbands and
// precincts of the geometric block order, and give out every block with its
// record address, the levels of its precinct band's tag trees and whether it
// is the first block of its precinct. One block leaves per cycle inside a
// precinct band, and a few cycles go to each precinct and resolution. The
// walk also sums the frame's empty-block header units, precincts and
// tile-parts.
module fj_rate_geometry
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame settings, held while the walk runs
    input logic                           start,
    input format_e                        format,
    input logic    [     LevelW-1:0]      levels,
    input logic                           block_32,
    input logic    [     LayerW-1:0]      layers_m1,
    input order_e                         order,
    input logic                           tile_parts,
    input logic    [    MaxLevels:0][7:0] precincts,
    input logic    [     CoordW-1:0]      frame_width,
    input logic    [     CoordW-1:0]      frame_height,
    input logic    [ TileWidthW-1:0]      tile_width,
    input logic    [TileHeightW-1:0]      tile_height,
    input logic    [           11:0]      image_x,
    input logic    [           11:0]      image_y,
    input logic    [           11:0]      tile_x,
    input logic    [           11:0]      tile_y,
    input addr_t                          coded_base,

    // Blocks in frame order
    output logic        block_valid,
    input  logic        block_ready,
    output rate_block_t block,

    // Totals, valid once the walk has given out its last block
    output logic [     CostW-1:0] empty_units,
    output logic [          31:0] precinct_count,
    output logic [PartCountW-1:0] part_count
);

  localparam int unsigned CountW = 13;
  localparam int unsigned BaseLowW = 21;
  localparam int unsigned RoundW = 2 ** LevelW;

  typedef enum logic [4:0] {
    G_IDLE,
    G_TILE,
    G_COMPONENT,
    G_LEVEL,
    G_RESOLUTION,
    G_SHIFT,
    G_CARRY,
    G_GRID,
    G_SPAN,
    G_CHECK,
    G_PRECINCT,
    G_CLIP,
    G_BAND,
    G_COUNT,
    G_TREE,
    G_BLOCKS,
    G_TILE_END,
    G_DONE
  } geometry_state_e;

  geometry_state_e                   state_q;

  // Tile grid
  logic            [       GeoW-1:0] image_x1_q;
  logic            [       GeoW-1:0] image_y1_q;
  logic            [       GeoW-1:0] column_q;
  logic            [       GeoW-1:0] row_q;
  logic            [       GeoW-1:0] first_column_end_q;
  logic            [       GeoW-1:0] column_end_q;
  logic            [       GeoW-1:0] row_end_q;
  logic                              column_last_q;
  logic                              row_last_q;
  logic            [       GeoW-1:0] tx0_q;
  logic            [       GeoW-1:0] ty0_q;
  logic            [       GeoW-1:0] tx1_q;
  logic            [       GeoW-1:0] ty1_q;
  logic            [ TileIndexW-1:0] tile_index_q;

  // Loop counters
  logic            [ ComponentW-1:0] component_q;
  logic            [     LevelW-1:0] resolution_q;
  logic            [            1:0] band_q;
  logic            [     CountW-1:0] kx_q;
  logic            [     CountW-1:0] ky_q;
  logic            [     CountW-1:0] bx_q;
  logic            [     CountW-1:0] by_q;
  logic                              component_last;
  logic                              resolution_last;
  logic                              band_last;
  logic                              precinct_last;
  logic                              block_last;
  logic            [     CountW-1:0] wide_last_q;
  logic            [     CountW-1:0] high_last_q;
  logic            [     CountW-1:0] columns_last_q;
  logic            [     CountW-1:0] rows_last_q;

  // Tile-component and resolution
  logic            [       GeoW-1:0] tcx0_q;
  logic            [       GeoW-1:0] tcy0_q;
  logic            [       GeoW-1:0] tcx1_q;
  logic            [       GeoW-1:0] tcy1_q;
  logic            [       GeoW-1:0] trx0_q;
  logic            [       GeoW-1:0] try0_q;
  logic            [       GeoW-1:0] trx1_q;
  logic            [       GeoW-1:0] try1_q;
  logic            [            3:0] ppx;
  logic            [            3:0] ppy;
  logic            [            3:0] band_ppx;
  logic            [            3:0] band_ppy;
  logic            [            3:0] xcb;
  logic            [            3:0] ycb;
  logic            [            3:0] ppx_q;
  logic            [            3:0] ppy_q;
  logic            [            3:0] band_ppx_q;
  logic            [            3:0] band_ppy_q;
  logic            [            3:0] xcb_q;
  logic            [            3:0] ycb_q;
  logic            [     RoundW-1:0] x_block_mask_q;
  logic            [     RoundW-1:0] y_block_mask_q;
  logic            [            3:0] block_log2;
  logic            [     LevelW-1:0] reduce;
  logic            [     LevelW-1:0] band_level;
  logic            [     LevelW-1:0] reduce_q;
  logic            [     LevelW-1:0] band_level_q;
  logic            [     RoundW-1:0] band_mask_q;
  logic            [     RoundW-1:0] round_q;
  logic            [            3:0] round_up_q;

  // Precinct grid and subbands of the resolution
  logic            [       GeoW-1:0] px0_q;
  logic            [       GeoW-1:0] py0_q;
  logic            [     CountW-1:0] px1_q;
  logic            [     CountW-1:0] py1_q;
  logic                              spill_x_q;
  logic                              spill_y_q;
  logic                              resolution_filled_q;
  logic            [     CountW-1:0] wide_q;
  logic            [     CountW-1:0] high_q;

  // Block grid of the band in the precinct
  logic            [     CountW-1:0] band_x0_q;
  logic            [     CountW-1:0] band_y0_q;
  logic            [     CountW-1:0] band_x1_q;
  logic            [     CountW-1:0] band_y1_q;
  logic                              band_x_up_q;
  logic                              band_y_up_q;
  logic            [     CountW-1:0] columns_q;
  logic            [     CountW-1:0] rows_q;
  logic            [      TreeW-1:0] tree_q;
  logic            [   SubbandW-1:0] subband_q;
  logic                              first_band_q;
  logic            [       GeoW-1:0] region_x0;
  logic            [       GeoW-1:0] region_y0;
  logic            [       GeoW-1:0] region_x1;
  logic            [       GeoW-1:0] region_y1;
  logic                              band_filled;
  logic                              band_first;
  logic                              first_of_precinct;

  // Output holding
  logic                              hold_valid_q;
  rate_block_t                       hold_q;
  logic                              out_valid_q;
  rate_block_t                       out_q;
  logic                              out_free;
  logic                              emit;
  logic            [BlockIndexW-1:0] block_index_q;
  addr_t                             tile_base_q;
  addr_t                             next_base_q;
  logic            [   BaseLowW-1:0] per_block;
  logic                              base_carry_q;

  assign out_free        = !out_valid_q || block_ready;
  assign emit            = state_q == G_BLOCKS && (!hold_valid_q || out_free);

  // Loop ends
  assign component_last  = format == FORMAT_MONO || component_q == ComponentW'(2);
  assign resolution_last = resolution_q == levels;
  assign band_last       = resolution_q == '0 || band_q == 2'd2;
  assign precinct_last   = kx_q == wide_last_q && ky_q == high_last_q;
  assign block_last      = bx_q == columns_last_q && by_q == rows_last_q;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= G_IDLE;
    end else begin
      case (state_q)
        G_IDLE:       if (start) state_q <= G_TILE;
        G_TILE:       state_q <= G_COMPONENT;
        G_COMPONENT:  state_q <= G_LEVEL;
        G_LEVEL:      state_q <= G_RESOLUTION;
        G_RESOLUTION: state_q <= G_SHIFT;
        G_SHIFT:      state_q <= G_CARRY;
        G_CARRY:      state_q <= G_GRID;
        G_GRID:       state_q <= G_SPAN;
        G_SPAN:       state_q <= G_CHECK;
        G_CHECK: begin
          if (wide_q != '0 && high_q != '0) state_q <= G_PRECINCT;
          else if (!resolution_last) state_q <= G_LEVEL;
          else if (!component_last) state_q <= G_COMPONENT;
          else state_q <= G_TILE_END;
        end
        G_PRECINCT:   state_q <= G_CLIP;
        G_CLIP:       state_q <= G_BAND;
        G_BAND: begin
          if (band_filled) state_q <= G_COUNT;
          else if (!precinct_last || !band_last) state_q <= G_PRECINCT;
          else if (!resolution_last) state_q <= G_LEVEL;
          else if (!component_last) state_q <= G_COMPONENT;
          else state_q <= G_TILE_END;
        end
        G_COUNT:      state_q <= G_TREE;
        G_TREE:       state_q <= G_BLOCKS;
        G_BLOCKS: begin
          if (emit && block_last) begin
            if (!precinct_last || !band_last) state_q <= G_PRECINCT;
            else if (!resolution_last) state_q <= G_LEVEL;
            else if (!component_last) state_q <= G_COMPONENT;
            else state_q <= G_TILE_END;
          end
        end
        G_TILE_END: begin
          if (!hold_valid_q || out_free) state_q <= (column_last_q && row_last_q) ? G_DONE : G_TILE;
        end
        G_DONE:       if (start) state_q <= G_TILE;
        default:      state_q <= G_IDLE;
      endcase
    end
  end


  // Tile position. The image end and each tile's end are kept in registers,
  // so a tile takes one add and the clip takes none.
  always_ff @(posedge clk) begin
    if (start) begin
      image_x1_q         <= GeoW'(image_x) + GeoW'(frame_width);
      image_y1_q         <= GeoW'(image_y) + GeoW'(frame_height);
      column_q           <= GeoW'(tile_x);
      row_q              <= GeoW'(tile_y);
      first_column_end_q <= GeoW'(tile_x) + GeoW'(tile_width);
      column_end_q       <= GeoW'(tile_x) + GeoW'(tile_width);
      row_end_q          <= GeoW'(tile_y) + GeoW'(tile_height);
      tile_index_q       <= '0;
    end else if (state_q == G_TILE) begin
      tx0_q         <= column_q > GeoW'(image_x) ? column_q : GeoW'(image_x);
      ty0_q         <= row_q > GeoW'(image_y) ? row_q : GeoW'(image_y);
      tx1_q         <= column_end_q < image_x1_q ? column_end_q : image_x1_q;
      ty1_q         <= row_end_q < image_y1_q ? row_end_q : image_y1_q;
      column_last_q <= column_end_q >= image_x1_q;
      row_last_q    <= row_end_q >= image_y1_q;
    end else if (state_q == G_TILE_END && (!hold_valid_q || out_free)) begin
      tile_index_q <= tile_index_q + 1'b1;
      if (column_last_q) begin
        column_q     <= GeoW'(tile_x);
        column_end_q <= first_column_end_q;
        row_q        <= row_end_q;
        row_end_q    <= row_end_q + GeoW'(tile_height);
      end else begin
        column_q     <= column_end_q;
        column_end_q <= column_end_q + GeoW'(tile_width);
      end
    end
  end

  // Loop counters
  logic advance;
  logic move_on;

  assign advance = (state_q == G_BAND && !band_filled) || (emit && block_last);
  assign move_on = state_q == G_CHECK && (wide_q == '0 || high_q == '0);

  always_ff @(posedge clk) begin
    if (state_q == G_TILE) begin
      component_q <= '0;
    end else if (state_q == G_COMPONENT) begin
      resolution_q <= '0;
    end else if (state_q == G_GRID) begin
      kx_q   <= '0;
      ky_q   <= '0;
      band_q <= '0;
    end else if (move_on) begin
      if (!resolution_last) resolution_q <= resolution_q + 1'b1;
      else component_q <= component_q + 1'b1;
    end else if (advance) begin
      if (!precinct_last) begin
        if (kx_q == wide_last_q) begin
          kx_q <= '0;
          ky_q <= ky_q + 1'b1;
        end else begin
          kx_q <= kx_q + 1'b1;
        end
      end else begin
        kx_q <= '0;
        ky_q <= '0;
        if (!band_last) band_q <= band_q + 1'b1;
        else if (!resolution_last) resolution_q <= resolution_q + 1'b1;
        else component_q <= component_q + 1'b1;
      end
    end
  end

  // Tile-component rectangle; 4:2:2 chroma sits on a grid of half the width
  always_ff @(posedge clk) begin
    if (state_q == G_COMPONENT) begin
      if (component_q != '0 && format == FORMAT_YUV422) begin
        tcx0_q <= (tx0_q + 1'b1) >> 1;
        tcx1_q <= (tx1_q + 1'b1) >> 1;
      end else begin
        tcx0_q <= tx0_q;
        tcx1_q <= tx1_q;
      end
      tcy0_q <= ty0_q;
      tcy1_q <= ty1_q;
    end
  end

  // Resolution rectangle and the precinct exponents of the resolution. The
  // table is padded to the range of the resolution counter.
  logic [2**LevelW-1:0][7:0] precinct_table;

  assign precinct_table = {{(2 ** LevelW - MaxLevels - 1) * 8{1'b1}}, precincts};
  assign reduce         = levels - resolution_q;
  assign band_level     = resolution_q == '0 ? levels : levels - resolution_q + 1'b1;
  assign ppx            = precinct_table[resolution_q][3:0];
  assign ppy            = precinct_table[resolution_q][7:4];
  assign band_ppx       = resolution_q == '0 ? ppx : ppx - 1'b1;
  assign band_ppy       = resolution_q == '0 ? ppy : ppy - 1'b1;
  assign block_log2     = block_32 ? 4'd5 : 4'd6;
  assign xcb            = band_ppx < block_log2 ? band_ppx : block_log2;
  assign ycb            = band_ppy < block_log2 ? band_ppy : block_log2;

  always_ff @(posedge clk) begin
    if (state_q == G_LEVEL) begin
      reduce_q     <= reduce;
      band_level_q <= band_level;
      band_mask_q  <= RoundW'((RoundW'(1) << band_level) - 1'b1);
      round_q      <= RoundW'((RoundW'(1) << reduce) - 1'b1);
    end
    if (state_q == G_RESOLUTION) begin
      ppx_q          <= ppx;
      ppy_q          <= ppy;
      band_ppx_q     <= band_ppx;
      band_ppy_q     <= band_ppy;
      xcb_q          <= xcb;
      ycb_q          <= ycb;
      x_block_mask_q <= RoundW'((RoundW'(1) << xcb) - 1'b1);
      y_block_mask_q <= RoundW'((RoundW'(1) << ycb) - 1'b1);
    end
  end

  // A corner rounded up is the shifted corner, plus one when bits are
  // shifted out. The shift and the test take one cycle, and the increment
  // the next two, the low part with its carry and then the high part.
  // Synthesis builds an increment as a chain of small cells, so a whole one
  // would not fit in a cycle.
  logic [3:0] round_carry_q;

  always_ff @(posedge clk) begin
    if (state_q == G_RESOLUTION) begin
      trx0_q        <= tcx0_q >> reduce_q;
      try0_q        <= tcy0_q >> reduce_q;
      trx1_q        <= tcx1_q >> reduce_q;
      try1_q        <= tcy1_q >> reduce_q;
      round_up_q[0] <= (tcx0_q[RoundW-1:0] & round_q) != '0;
      round_up_q[1] <= (tcy0_q[RoundW-1:0] & round_q) != '0;
      round_up_q[2] <= (tcx1_q[RoundW-1:0] & round_q) != '0;
      round_up_q[3] <= (tcy1_q[RoundW-1:0] & round_q) != '0;
    end else if (state_q == G_SHIFT) begin
      {round_carry_q[0], trx0_q[GeoLowW-1:0]} <= (GeoLowW + 1)'(trx0_q[GeoLowW-1:0]) +
          (GeoLowW + 1)'(round_up_q[0]);
      {round_carry_q[1], try0_q[GeoLowW-1:0]} <= (GeoLowW + 1)'(try0_q[GeoLowW-1:0]) +
          (GeoLowW + 1)'(round_up_q[1]);
      {round_carry_q[2], trx1_q[GeoLowW-1:0]} <= (GeoLowW + 1)'(trx1_q[GeoLowW-1:0]) +
          (GeoLowW + 1)'(round_up_q[2]);
      {round_carry_q[3], try1_q[GeoLowW-1:0]} <= (GeoLowW + 1)'(try1_q[GeoLowW-1:0]) +
          (GeoLowW + 1)'(round_up_q[3]);
    end else if (state_q == G_CARRY) begin
      trx0_q[GeoW-1:GeoLowW] <= trx0_q[GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(round_carry_q[0]);
      try0_q[GeoW-1:GeoLowW] <= try0_q[GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(round_carry_q[1]);
      trx1_q[GeoW-1:GeoLowW] <= trx1_q[GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(round_carry_q[2]);
      try1_q[GeoW-1:GeoLowW] <= try1_q[GeoW-1:GeoLowW] + (GeoW - GeoLowW)'(round_carry_q[3]);
    end
  end

  // Precinct grid of the resolution (Annex B.6). The rounded-up end is the
  // shifted end plus one when bits are shifted out, which keeps one carry
  // chain in the cycle.
  logic [GeoW-1:0] low_mask_x;
  logic [GeoW-1:0] low_mask_y;
  logic            spill_x;
  logic            spill_y;
  logic            resolution_filled;

  assign low_mask_x = (GeoW'(1) << ppx_q) - 1'b1;
  assign low_mask_y = (GeoW'(1) << ppy_q) - 1'b1;
  assign spill_x = (trx1_q & low_mask_x) != '0;
  assign spill_y = (try1_q & low_mask_y) != '0;
  assign resolution_filled = trx0_q < trx1_q && try0_q < try1_q;

  always_ff @(posedge clk) begin
    if (state_q == G_GRID) begin
      px0_q               <= trx0_q >> ppx_q;
      py0_q               <= try0_q >> ppy_q;
      px1_q               <= CountW'(trx1_q >> ppx_q);
      py1_q               <= CountW'(try1_q >> ppy_q);
      spill_x_q           <= spill_x;
      spill_y_q           <= spill_y;
      resolution_filled_q <= resolution_filled;
    end
    if (state_q == G_SPAN) begin
      wide_q <= resolution_filled_q ? px1_q - CountW'(px0_q) + CountW'(spill_x_q) : '0;
      high_q <= resolution_filled_q ? py1_q - CountW'(py0_q) + CountW'(spill_y_q) : '0;
    end
    if (state_q == G_CHECK) begin
      wide_last_q <= wide_q - 1'b1;
      high_last_q <= high_q - 1'b1;
    end
  end

  // Subbands of the resolution and their regions in the precinct cell
  fj_rate_geometry_bands u_bands (
      .clk            (clk),
      .level_step     (state_q == G_LEVEL),
      .resolution_step(state_q == G_RESOLUTION),
      .shift_step     (state_q == G_SHIFT),
      .carry_step     (state_q == G_CARRY),
      .precinct_step  (state_q == G_PRECINCT),
      .clip_step      (state_q == G_CLIP),
      .restart        (state_q == G_CHECK || (advance && precinct_last)),
      .advance        (advance),
      .row_end        (kx_q == wide_last_q),
      .resolution     (resolution_q),
      .band           (band_q),
      .band_level     (band_level),
      .band_level_held(band_level_q),
      .band_mask      (band_mask_q),
      .band_ppx       (band_ppx_q),
      .band_ppy       (band_ppy_q),
      .tcx0           (tcx0_q),
      .tcy0           (tcy0_q),
      .tcx1           (tcx1_q),
      .tcy1           (tcy1_q),
      .px0            (px0_q),
      .py0            (py0_q),
      .region_x0      (region_x0),
      .region_y0      (region_y0),
      .region_x1      (region_x1),
      .region_y1      (region_y1),
      .band_filled    (band_filled),
      .band_first     (band_first)
  );

  // Block grid of the band in the precinct (Annex B.7)
  assign first_of_precinct = first_band_q && bx_q == '0 && by_q == '0;

  logic [TreeW-1:0] column_levels;
  logic [TreeW-1:0] row_levels;

  // The band region's ends are shifted to the block grid in G_BAND, the end
  // rounded up by the same test as above, and the block counts follow in
  // G_COUNT. The tag-tree levels of the larger side are the larger
  // of the two sides' levels, so they need no compare of the counts.
  assign column_levels = tree_levels(columns_q);
  assign row_levels    = tree_levels(rows_q);

  logic [SubbandW-1:0] resolution_less_one;

  assign resolution_less_one = SubbandW'(resolution_q - 1'b1);

  always_ff @(posedge clk) begin
    if (state_q == G_COUNT) begin
      columns_q <= band_x1_q - band_x0_q + CountW'(band_x_up_q);
      rows_q    <= band_y1_q - band_y0_q + CountW'(band_y_up_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == G_TREE) begin
      columns_last_q <= columns_q - 1'b1;
      rows_last_q    <= rows_q - 1'b1;
      tree_q         <= column_levels > row_levels ? column_levels : row_levels;
      if (resolution_q == '0) subband_q <= '0;
      else subband_q <= (resolution_less_one << 1) + resolution_less_one + SubbandW'(band_q) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == G_BAND) begin
      band_x0_q <= CountW'(region_x0 >> xcb_q);
      band_y0_q <= CountW'(region_y0 >> ycb_q);
      band_x1_q <= CountW'(region_x1 >> xcb_q);
      band_y1_q <= CountW'(region_y1 >> ycb_q);
      band_x_up_q <= (region_x1[RoundW-1:0] & x_block_mask_q) != '0;
      band_y_up_q <= (region_y1[RoundW-1:0] & y_block_mask_q) != '0;
      first_band_q <= band_first;
      bx_q <= '0;
      by_q <= '0;
    end else if (emit) begin
      if (bx_q == columns_last_q) begin
        bx_q <= '0;
        by_q <= by_q + 1'b1;
      end else begin
        bx_q <= bx_q + 1'b1;
      end
    end
  end


  // Blocks
  assign per_block = block_32 ? BaseLowW'(3584) : BaseLowW'(12800);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (block_ready) out_valid_q <= 1'b0;
      if (emit) begin
        hold_valid_q <= 1'b1;
        if (hold_valid_q) out_valid_q <= 1'b1;
      end else if (state_q == G_TILE_END && hold_valid_q && out_free) begin
        hold_valid_q <= 1'b0;
        out_valid_q  <= 1'b1;
      end
      if (start) begin
        hold_valid_q <= 1'b0;
        out_valid_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      hold_q.tile_index        <= tile_index_q;
      hold_q.block_index       <= block_index_q;
      hold_q.record_addr       <= tile_base_q + (addr_t'(block_index_q) << 9);
      hold_q.subband           <= subband_q;
      hold_q.tree_levels       <= tree_q;
      hold_q.first_of_precinct <= first_of_precinct;
      hold_q.tile_last         <= 1'b0;
      hold_q.frame_last        <= 1'b0;
      if (hold_valid_q) out_q <= hold_q;
    end else if (state_q == G_TILE_END && hold_valid_q && out_free) begin
      out_q            <= hold_q;
      out_q.tile_last  <= 1'b1;
      out_q.frame_last <= column_last_q && row_last_q;
    end
  end

  assign block_valid = out_valid_q;
  assign block       = out_q;

  // Record bases. The next base takes its low part on each block and the
  // carry into the high part a cycle later, which is before the next tile
  // can read it.
  always_ff @(posedge clk) begin
    if (start) begin
      next_base_q  <= coded_base;
      base_carry_q <= 1'b0;
    end else begin
      base_carry_q <= 1'b0;
      if (emit) begin
        {base_carry_q, next_base_q[BaseLowW-1:0]} <= (BaseLowW + 1)'(next_base_q[BaseLowW-1:0]) +
            (BaseLowW + 1)'(per_block);
      end
      next_base_q[AxiAddrW-1:BaseLowW] <= next_base_q[AxiAddrW-1:BaseLowW] +
          (AxiAddrW - BaseLowW)'(base_carry_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == G_TILE) begin
      tile_base_q   <= next_base_q;
      block_index_q <= '0;
    end else if (emit) begin
      block_index_q <= block_index_q + 1'b1;
    end
  end

  // Totals
  fj_rate_geometry_totals u_totals (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .layers_m1        (layers_m1),
      .order            (order),
      .tile_parts       (tile_parts),
      .tile_start       (state_q == G_TILE),
      .has_packets      (state_q == G_CHECK && wide_q != '0 && high_q != '0),
      .component        (component_q),
      .resolution       (resolution_q),
      .precinct_start   (state_q == G_PRECINCT && band_q == '0),
      .emit             (emit),
      .tree_depth       (tree_q),
      .first_of_precinct(first_of_precinct),
      .empty_units      (empty_units),
      .precinct_count   (precinct_count),
      .part_count       (part_count)
  );

endmodule
