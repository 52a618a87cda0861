// Region offset of the block that holds a piece. The geometric index counts
// the blocks of the earlier subbands, the precinct rows above, the precincts
// to the left in the piece's precinct row, the block rows above in its
// precinct and the blocks to its left. We form it in six stages: offsets on
// the block and precinct grids, the precinct's first block and end, its
// width and height in blocks, three small products, their sum, and the sum
// times the nominal region size.
module fj_cbuild_spill_index
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                                clk,
    input  logic                                block_32,
    input  logic             [  TileWidthW-1:0] x,
    input  logic             [ TileHeightW-1:0] y,
    input  logic             [  TileBlockW-1:0] first_block,
    input  logic             [ColumnCountW-1:0] columns,
    input  logic             [ TileHeightW-1:0] rows,
    input  logic             [ BandOffsetW-1:0] x_offset,
    input  logic             [ BandOffsetW-1:0] y_offset,
    input  resolution_grid_t                    grid,
    output addr_t                               region_offset
);

  localparam int unsigned PlaceW = CoordW + 2;
  localparam int unsigned SpanW = TileHeightW + 1;

  // Stage 1: positions on the block grid and on the precinct grid
  logic             [      PlaceW-1:0] block_x;
  logic             [      PlaceW-1:0] block_y;
  logic             [      PlaceW-1:0] block_mask_x;
  logic             [      PlaceW-1:0] block_mask_y;
  logic             [      PlaceW-1:0] block_place_x_q;
  logic             [      PlaceW-1:0] block_place_y_q;
  logic             [      PlaceW-1:0] precinct_place_x_q;
  logic             [      PlaceW-1:0] precinct_place_y_q;
  resolution_grid_t                    grid_1_q;
  logic             [ BandOffsetW-1:0] offset_x_1_q;
  logic             [ BandOffsetW-1:0] offset_y_1_q;
  logic             [ColumnCountW-1:0] columns_1_q;
  logic             [ TileHeightW-1:0] rows_1_q;
  logic             [  TileBlockW-1:0] first_block_1_q;

  // Stage 2: precinct's first block and end
  logic             [   ExponentW-1:0] span_x;
  logic             [   ExponentW-1:0] span_y;
  logic             [      PlaceW-1:0] precinct_x;
  logic             [      PlaceW-1:0] precinct_y;
  logic             [      PlaceW-1:0] lead_x;
  logic             [      PlaceW-1:0] lead_y;
  logic             [      PlaceW-1:0] start_x;
  logic             [      PlaceW-1:0] start_y;
  logic             [      PlaceW-1:0] column_2_q;
  logic             [      PlaceW-1:0] row_2_q;
  logic             [      PlaceW-1:0] first_column_2_q;
  logic             [      PlaceW-1:0] first_row_2_q;
  logic             [      PlaceW-1:0] end_column_2_q;
  logic             [      PlaceW-1:0] end_row_2_q;
  logic             [ColumnCountW-1:0] columns_2_q;
  logic             [ TileHeightW-1:0] rows_2_q;
  logic             [  TileBlockW-1:0] first_block_2_q;

  // Stage 3: precinct size in blocks
  logic             [      PlaceW-1:0] end_column;
  logic             [      PlaceW-1:0] end_row;
  logic             [       SpanW-1:0] precinct_columns_3_q;
  logic             [       SpanW-1:0] precinct_rows_3_q;
  logic             [       SpanW-1:0] first_column_3_q;
  logic             [       SpanW-1:0] first_row_3_q;
  logic             [       SpanW-1:0] inner_column_3_q;
  logic             [       SpanW-1:0] inner_row_3_q;
  logic             [ColumnCountW-1:0] columns_3_q;
  logic             [  TileBlockW-1:0] first_block_3_q;

  // Stage 4: products
  logic             [ BlockIndexW-1:0] above_4_q;
  logic             [ BlockIndexW-1:0] left_4_q;
  logic             [ BlockIndexW-1:0] inner_4_q;
  logic             [ BlockIndexW-1:0] base_4_q;

  // Stage 5 and 6: index and offset
  logic             [ BlockIndexW-1:0] index_5_q;
  logic                                block_32_5_q;
  logic                                block_32_1_q;
  logic                                block_32_2_q;
  logic                                block_32_3_q;
  logic                                block_32_4_q;
  addr_t                               offset_6_q;

  // Stage 1. The offset is the subband origin modulo the precinct, so
  // x plus the offset counts from the first precinct's left edge.
  assign block_mask_x = (PlaceW'(1) << grid.block_x) - 1'b1;
  assign block_mask_y = (PlaceW'(1) << grid.block_y) - 1'b1;
  assign block_x = PlaceW'(x) + (PlaceW'(x_offset) & block_mask_x);
  assign block_y = PlaceW'(y) + (PlaceW'(y_offset) & block_mask_y);

  always_ff @(posedge clk) begin
    block_place_x_q    <= block_x;
    block_place_y_q    <= block_y;
    precinct_place_x_q <= PlaceW'(x) + PlaceW'(x_offset);
    precinct_place_y_q <= PlaceW'(y) + PlaceW'(y_offset);
    grid_1_q           <= grid;
    offset_x_1_q       <= x_offset;
    offset_y_1_q       <= y_offset;
    columns_1_q        <= columns;
    rows_1_q           <= rows;
    first_block_1_q    <= first_block;
    block_32_1_q       <= block_32;
  end

  // Stage 2. Block columns are counted from the subband's first one, so the
  // first precinct starts at zero and precinct k > 0 at k 2^span minus the
  // blocks that the subband origin skips in the first precinct.
  assign span_x = grid_1_q.precinct_x - grid_1_q.block_x;
  assign span_y = grid_1_q.precinct_y - grid_1_q.block_y;
  assign precinct_x = grid_1_q.precinct_x >= ExponentW'(PlaceW) ? '0 :
      precinct_place_x_q >> grid_1_q.precinct_x;
  assign precinct_y = grid_1_q.precinct_y >= ExponentW'(PlaceW) ? '0 :
      precinct_place_y_q >> grid_1_q.precinct_y;
  assign lead_x = PlaceW'(offset_x_1_q) >> grid_1_q.block_x;
  assign lead_y = PlaceW'(offset_y_1_q) >> grid_1_q.block_y;
  assign start_x = (precinct_x << span_x) - lead_x;
  assign start_y = (precinct_y << span_y) - lead_y;

  always_ff @(posedge clk) begin
    column_2_q       <= block_place_x_q >> grid_1_q.block_x;
    row_2_q          <= block_place_y_q >> grid_1_q.block_y;
    first_column_2_q <= precinct_x == '0 ? '0 : start_x;
    first_row_2_q    <= precinct_y == '0 ? '0 : start_y;
    end_column_2_q   <= ((precinct_x + 1'b1) << span_x) - lead_x;
    end_row_2_q      <= ((precinct_y + 1'b1) << span_y) - lead_y;
    columns_2_q      <= columns_1_q;
    rows_2_q         <= rows_1_q;
    first_block_2_q  <= first_block_1_q;
    block_32_2_q     <= block_32_1_q;
  end

  // Stage 3
  assign end_column = end_column_2_q < PlaceW'(columns_2_q) ? end_column_2_q : PlaceW'(columns_2_q);
  assign end_row = end_row_2_q < PlaceW'(rows_2_q) ? end_row_2_q : PlaceW'(rows_2_q);

  always_ff @(posedge clk) begin
    precinct_columns_3_q <= SpanW'(end_column - first_column_2_q);
    precinct_rows_3_q    <= SpanW'(end_row - first_row_2_q);
    first_column_3_q     <= SpanW'(first_column_2_q);
    first_row_3_q        <= SpanW'(first_row_2_q);
    inner_column_3_q     <= SpanW'(column_2_q - first_column_2_q);
    inner_row_3_q        <= SpanW'(row_2_q - first_row_2_q);
    columns_3_q          <= columns_2_q;
    first_block_3_q      <= first_block_2_q;
    block_32_3_q         <= block_32_2_q;
  end

  // Stage 4. Every term is below the tile's block count, which the frame
  // check holds under 8192, so the products are kept to the index width.
  always_ff @(posedge clk) begin
    above_4_q    <= BlockIndexW'(first_row_3_q * columns_3_q);
    left_4_q     <= BlockIndexW'(first_column_3_q * precinct_rows_3_q);
    inner_4_q    <= BlockIndexW'(inner_row_3_q * precinct_columns_3_q);
    base_4_q     <= BlockIndexW'(first_block_3_q) + BlockIndexW'(inner_column_3_q);
    block_32_4_q <= block_32_3_q;
  end

  // Stage 5
  always_ff @(posedge clk) begin
    index_5_q    <= base_4_q + above_4_q + left_4_q + inner_4_q;
    block_32_5_q <= block_32_4_q;
  end

  // Stage 6: 9216 = 8192 + 1024 or 2304 = 2048 + 256 bytes per region
  always_ff @(posedge clk) begin
    offset_6_q <= block_32_5_q ?
        (addr_t'(index_5_q) << Region32HighShift) + (addr_t'(index_5_q) << Region32LowShift) :
        (addr_t'(index_5_q) << Region64HighShift) + (addr_t'(index_5_q) << Region64LowShift);
  end

  assign region_offset = offset_6_q;

endmodule
