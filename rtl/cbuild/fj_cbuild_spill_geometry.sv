// Subband table of the current tile. At tile start we walk the subbands in
// geometric order, one per cycle through a short pipeline, compute each
// subband's bounds (Annex B.5), its block columns and rows on the block grid
// shrunk to the precinct (Annex B.6), and keep running sums that give its
// first block index and its first staging column. The table is held in flops
// and read combinationally by the spill pipeline, together with the block and
// precinct exponents of each resolution.
module fj_cbuild_spill_geometry
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic             [     CoordW-1:0]      x0,
    input  logic             [     CoordW-1:0]      y0,
    input  logic             [     CoordW-1:0]      x1,
    input  logic             [     CoordW-1:0]      y1,
    input  format_e                                 format,
    input  logic             [     LevelW-1:0]      levels,
    input  logic                                    block_32,
    input  logic             [    MaxLevels:0][7:0] precincts,
    output resolution_grid_t [    MaxLevels:0]      grids,
    output logic                                    busy,
    output logic                                    done,
    output logic             [BlockIndexW-1:0]      total_blocks,
    output logic             [ StageColumnW:0]      total_columns,
    input  subband_id_t                             lookup_id,
    output subband_entry_t                          lookup_entry
);

  localparam int unsigned GeometryStages = 6;
  localparam int unsigned SumW = CoordW + 1;

  logic                                  walking_q;
  logic             [    ComponentW-1:0] component_q;
  logic             [        LevelW-1:0] resolution_q;
  band_e                                 band_q;
  logic             [ SubbandIndexW-1:0] index_q;
  logic                                  walk_last;
  logic             [GeometryStages-1:0] stage_valid_q;
  logic             [GeometryStages-1:0] stage_last_q;
  logic             [    ComponentW-1:0] last_component;

  // Component bounds on the component's own grid
  logic             [        CoordW-1:0] luma_x0_q;
  logic             [        CoordW-1:0] luma_x1_q;
  logic             [        CoordW-1:0] chroma_x0_q;
  logic             [        CoordW-1:0] chroma_x1_q;
  logic             [        CoordW-1:0] tile_y0_q;
  logic             [        CoordW-1:0] tile_y1_q;
  logic             [        LevelW-1:0] levels_q;
  format_e                               format_q;
  resolution_grid_t [       MaxLevels:0] grid_q;
  resolution_grid_t                      grid;

  // Stage 0: bound sums
  logic             [        LevelW-1:0] level;
  logic                                  x_high;
  logic                                  y_high;
  logic             [        CoordW-1:0] comp_x0;
  logic             [        CoordW-1:0] comp_x1;
  logic             [          SumW-1:0] round_x;
  logic             [          SumW-1:0] round_y;
  subband_id_t                           id_s0_q;
  logic             [        LevelW-1:0] level_s0_q;
  resolution_grid_t                      grid_s0_q;
  logic             [          SumW-1:0] sum_x0_q;
  logic             [          SumW-1:0] sum_x1_q;
  logic             [          SumW-1:0] sum_y0_q;
  logic             [          SumW-1:0] sum_y1_q;

  // Stage 1: subband bounds
  subband_id_t                           id_s1_q;
  resolution_grid_t                      grid_s1_q;
  logic             [        CoordW-1:0] band_x0_q;
  logic             [        CoordW-1:0] band_x1_q;
  logic             [        CoordW-1:0] band_y0_q;
  logic             [        CoordW-1:0] band_y1_q;

  // Stage 2: block grid ends
  logic             [          SumW-1:0] grid_x1;
  logic             [          SumW-1:0] grid_y1;
  logic             [          SumW-1:0] precinct_mask_x;
  logic             [          SumW-1:0] precinct_mask_y;
  subband_id_t                           id_s2_q;
  logic             [        CoordW-1:0] end_column_q;
  logic             [        CoordW-1:0] first_column_q;
  logic             [        CoordW-1:0] end_row_q;
  logic             [        CoordW-1:0] first_row_q;
  logic                                  nonempty_q;
  logic             [   BandOffsetW-1:0] x_offset_s2_q;
  logic             [   BandOffsetW-1:0] y_offset_s2_q;
  logic             [   TileHeightW-1:0] last_row_s2_q;

  // Stage 3: columns and rows
  subband_id_t                           id_s3_q;
  logic             [  ColumnCountW-1:0] columns_s3_q;
  logic             [   TileHeightW-1:0] rows_s3_q;
  logic             [   BandOffsetW-1:0] x_offset_s3_q;
  logic             [   BandOffsetW-1:0] y_offset_s3_q;
  logic             [   TileHeightW-1:0] last_row_s3_q;

  // Stage 4: block count
  subband_id_t                           id_s4_q;
  logic             [  ColumnCountW-1:0] columns_s4_q;
  logic             [   TileHeightW-1:0] rows_s4_q;
  logic             [   BlockIndexW-1:0] blocks_s4_q;
  logic             [   BandOffsetW-1:0] x_offset_s4_q;
  logic             [   BandOffsetW-1:0] y_offset_s4_q;
  logic             [   TileHeightW-1:0] last_row_s4_q;

  // Stage 5: running sums and table write
  logic             [   BlockIndexW-1:0] block_sum_q;
  logic             [    StageColumnW:0] column_sum_q;
  subband_entry_t                        table_q         [SubbandEntries];

  // Walk over components, resolutions and bands
  assign last_component = format_q == FORMAT_MONO ? '0 : ComponentW'(NumComponents - 1);
  assign walk_last = component_q == last_component && resolution_q == levels_q &&
      (resolution_q == '0 || band_q == BAND_HH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q    <= 1'b0;
      component_q  <= '0;
      resolution_q <= '0;
      band_q       <= BAND_LL;
      index_q      <= '0;
    end else if (start) begin
      walking_q    <= 1'b1;
      component_q  <= '0;
      resolution_q <= '0;
      band_q       <= BAND_LL;
      index_q      <= '0;
    end else if (walking_q) begin
      if (walk_last) begin
        walking_q <= 1'b0;
      end else if (resolution_q == levels_q && (resolution_q == '0 || band_q == BAND_HH)) begin
        component_q  <= component_q + 1'b1;
        resolution_q <= '0;
        band_q       <= BAND_LL;
        index_q      <= '0;
      end else if (resolution_q == '0 || band_q == BAND_HH) begin
        resolution_q <= resolution_q + 1'b1;
        band_q       <= BAND_HL;
        index_q      <= index_q + 1'b1;
      end else begin
        band_q  <= band_e'(band_q + 2'd1);
        index_q <= index_q + 1'b1;
      end
    end
  end

  // Tile settings
  always_ff @(posedge clk) begin
    if (start) begin
      luma_x0_q   <= x0;
      luma_x1_q   <= x1;
      chroma_x0_q <= format == FORMAT_YUV422 ? CoordW'((SumW'(x0) + 1'b1) >> 1) : x0;
      chroma_x1_q <= format == FORMAT_YUV422 ? CoordW'((SumW'(x1) + 1'b1) >> 1) : x1;
      tile_y0_q   <= y0;
      tile_y1_q   <= y1;
      levels_q    <= levels;
      format_q    <= format;
      for (int r = 0; r <= MaxLevels; r++) begin
        grid_q[r] <= resolution_grid(precincts[r], r == 0, block_32);
      end
    end
  end

  assign grid = grid_q[resolution_slot(resolution_q)];
  assign grids = grid_q;

  // Stage 0. The band at level l starts at ceil((tc - 2^(l-1) * o) / 2^l),
  // which is (tc + round) >> l with round 2^l - 1, or 2^(l-1) - 1 for the high side.
  assign level = resolution_q == '0 ? levels_q : levels_q + 1'b1 - resolution_q;
  assign x_high = band_q == BAND_HL || band_q == BAND_HH;
  assign y_high = band_q == BAND_LH || band_q == BAND_HH;
  assign comp_x0 = component_q == '0 ? luma_x0_q : chroma_x0_q;
  assign comp_x1 = component_q == '0 ? luma_x1_q : chroma_x1_q;

  always_comb begin
    round_x = (SumW'(1) << level) - 1'b1;
    round_y = (SumW'(1) << level) - 1'b1;
    if (x_high) round_x = (SumW'(1) << (level - 1'b1)) - 1'b1;
    if (y_high) round_y = (SumW'(1) << (level - 1'b1)) - 1'b1;
  end

  always_ff @(posedge clk) begin
    id_s0_q    <= {component_q, index_q};
    level_s0_q <= level;
    grid_s0_q  <= grid;
    sum_x0_q   <= SumW'(comp_x0) + round_x;
    sum_x1_q   <= SumW'(comp_x1) + round_x;
    sum_y0_q   <= SumW'(tile_y0_q) + round_y;
    sum_y1_q   <= SumW'(tile_y1_q) + round_y;
  end

  // Stage 1
  always_ff @(posedge clk) begin
    id_s1_q   <= id_s0_q;
    grid_s1_q <= grid_s0_q;
    band_x0_q <= CoordW'(sum_x0_q >> level_s0_q);
    band_x1_q <= CoordW'(sum_x1_q >> level_s0_q);
    band_y0_q <= CoordW'(sum_y0_q >> level_s0_q);
    band_y1_q <= CoordW'(sum_y1_q >> level_s0_q);
  end

  // Stage 2. The grid is anchored at zero, and the offsets keep the subband
  // origin modulo the precinct, which is wider than the subband when the
  // precinct exponent exceeds the coordinate width.
  assign grid_x1 = SumW'(band_x1_q) + ((SumW'(1) << grid_s1_q.block_x) - 1'b1);
  assign grid_y1 = SumW'(band_y1_q) + ((SumW'(1) << grid_s1_q.block_y) - 1'b1);
  assign precinct_mask_x = grid_s1_q.precinct_x >= ExponentW'(SumW) ? '1 :
      (SumW'(1) << grid_s1_q.precinct_x) - 1'b1;
  assign precinct_mask_y = grid_s1_q.precinct_y >= ExponentW'(SumW) ? '1 :
      (SumW'(1) << grid_s1_q.precinct_y) - 1'b1;

  always_ff @(posedge clk) begin
    id_s2_q        <= id_s1_q;
    end_column_q   <= CoordW'(grid_x1 >> grid_s1_q.block_x);
    first_column_q <= band_x0_q >> grid_s1_q.block_x;
    end_row_q      <= CoordW'(grid_y1 >> grid_s1_q.block_y);
    first_row_q    <= band_y0_q >> grid_s1_q.block_y;
    nonempty_q     <= band_x1_q > band_x0_q && band_y1_q > band_y0_q;
    x_offset_s2_q  <= BandOffsetW'(SumW'(band_x0_q) & precinct_mask_x);
    y_offset_s2_q  <= BandOffsetW'(SumW'(band_y0_q) & precinct_mask_y);
    last_row_s2_q  <= TileHeightW'(band_y1_q - band_y0_q - 1'b1);
  end

  // Stage 3
  always_ff @(posedge clk) begin
    id_s3_q       <= id_s2_q;
    columns_s3_q  <= nonempty_q ? ColumnCountW'(end_column_q - first_column_q) : '0;
    rows_s3_q     <= nonempty_q ? TileHeightW'(end_row_q - first_row_q) : '0;
    x_offset_s3_q <= x_offset_s2_q;
    y_offset_s3_q <= y_offset_s2_q;
    last_row_s3_q <= last_row_s2_q;
  end

  // Stage 4
  always_ff @(posedge clk) begin
    id_s4_q       <= id_s3_q;
    columns_s4_q  <= columns_s3_q;
    rows_s4_q     <= rows_s3_q;
    blocks_s4_q   <= BlockIndexW'(columns_s3_q * rows_s3_q);
    x_offset_s4_q <= x_offset_s3_q;
    y_offset_s4_q <= y_offset_s3_q;
    last_row_s4_q <= last_row_s3_q;
  end

  // Stage valid and last markers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_last_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[GeometryStages-2:0], walking_q && !start};
      stage_last_q  <= {stage_last_q[GeometryStages-2:0], walking_q && !start && walk_last};
    end
  end

  // Stage 5: running sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_sum_q  <= '0;
      column_sum_q <= '0;
    end else if (start) begin
      block_sum_q  <= '0;
      column_sum_q <= '0;
    end else if (stage_valid_q[GeometryStages-2]) begin
      block_sum_q  <= block_sum_q + blocks_s4_q;
      column_sum_q <= column_sum_q + (StageColumnW + 1)'(columns_s4_q);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[GeometryStages-2]) begin
      table_q[id_s4_q] <= '{
          first_block: TileBlockW'(block_sum_q),
          slot_base: StageColumnW'(column_sum_q),
          columns: columns_s4_q,
          rows: rows_s4_q,
          x_offset: x_offset_s4_q,
          y_offset: y_offset_s4_q,
          last_row: last_row_s4_q
      };
    end
  end

  assign busy          = walking_q || stage_valid_q != '0;
  assign done          = stage_last_q[GeometryStages-1];
  assign total_blocks  = block_sum_q;
  assign total_columns = column_sum_q;
  assign lookup_entry  = table_q[subband_slot(lookup_id)];

endmodule
