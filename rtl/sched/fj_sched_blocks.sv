// Code-block count of one tile. We walk its components and subbands, one
// subband per cycle, and push each through a six-stage pipeline: the Annex B
// subband bounds as an add and a shift, the first and last block column and
// row of the grid anchored at zero, with the block size shrunk to the
// precinct, their spans, the product and running sums of blocks and of block
// columns. Both sums are ready five cycles after the last subband is issued.
module fj_sched_blocks
  import fj_pkg::*;
  import fj_sched_pkg::*;
#(
    parameter int unsigned BlockCountW  = 23,
    parameter int unsigned ColumnCountW = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic    [      CoordW-1:0]      x0,
    input  logic    [      CoordW-1:0]      y0,
    input  logic    [      CoordW-1:0]      x1,
    input  logic    [      CoordW-1:0]      y1,
    input  format_e                         format,
    input  logic    [      LevelW-1:0]      levels,
    input  logic                            block_32,
    input  logic    [     MaxLevels:0][7:0] precincts,
    output logic                            done,
    output logic    [ BlockCountW-1:0]      blocks,
    output logic    [ColumnCountW-1:0]      columns
);

  localparam int unsigned SpanW = GridW;
  localparam int unsigned ExponentW = 4;

  // Subband walk
  logic                         issue_q;
  logic [  ComponentW-1:0]      component_q;
  logic [      LevelW-1:0]      resolution_q;
  logic [             1:0]      orient_q;
  logic                         issue_last;
  logic [  ComponentW-1:0]      last_component;
  logic [      LevelW-1:0]      level;
  logic                         offset_x;
  logic                         offset_y;
  logic [       GridW-1:0]      comp_x0;
  logic [       GridW-1:0]      comp_x1;
  logic [       GridW-1:0]      add_x;
  logic [       GridW-1:0]      add_y;
  logic [   2**LevelW-1:0][7:0] precinct_table;
  logic [   ExponentW-1:0]      band_ppx;
  logic [   ExponentW-1:0]      band_ppy;
  logic [   ExponentW-1:0]      block_log2;
  logic [   ExponentW-1:0]      xcb;
  logic [   ExponentW-1:0]      ycb;

  // Pipeline
  logic                         valid1_q;
  logic                         last1_q;
  logic [      LevelW-1:0]      level1_q;
  logic [   ExponentW-1:0]      xcb1_q;
  logic [   ExponentW-1:0]      ycb1_q;
  logic [       GridW-1:0]      sx0_q;
  logic [       GridW-1:0]      sx1_q;
  logic [       GridW-1:0]      sy0_q;
  logic [       GridW-1:0]      sy1_q;
  logic                         valid2_q;
  logic                         last2_q;
  logic [   ExponentW-1:0]      xcb2_q;
  logic [   ExponentW-1:0]      ycb2_q;
  logic [       GridW-1:0]      bx0_q;
  logic [       GridW-1:0]      bx1_q;
  logic [       GridW-1:0]      by0_q;
  logic [       GridW-1:0]      by1_q;
  logic                         valid3_q;
  logic                         last3_q;
  logic                         nonempty3_q;
  logic [       SpanW-1:0]      first_column_q;
  logic [       SpanW-1:0]      last_column_q;
  logic [       SpanW-1:0]      first_row_q;
  logic [       SpanW-1:0]      last_row_q;
  logic                         valid4_q;
  logic                         last4_q;
  logic [       SpanW-1:0]      columns_q;
  logic [       SpanW-1:0]      rows_q;
  logic                         valid5_q;
  logic                         last5_q;
  logic [ BlockCountW-1:0]      product_q;
  logic [       SpanW-1:0]      columns5_q;
  logic [ BlockCountW-1:0]      block_sum_q;
  logic [ColumnCountW-1:0]      column_sum_q;
  logic                         done_q;

  assign last_component = (format == FORMAT_MONO) ? '0 : ComponentW'(2);

  // Resolution 0 is the LL band at the deepest level, resolution r > 0 holds
  // HL, LH and HH of level levels - r + 1
  assign level = (resolution_q == '0) ? levels : levels - resolution_q + 1'b1;
  assign offset_x = resolution_q != '0 && orient_q != 2'd1;
  assign offset_y = resolution_q != '0 && orient_q != 2'd0;
  assign issue_last = component_q == last_component && resolution_q == levels &&
      (levels == '0 || orient_q == 2'd2);

  // Chroma of 4:2:2 sits on a grid of half the width
  always_comb begin
    if (component_q != '0 && format == FORMAT_YUV422) begin
      comp_x0 = (GridW'(x0) + 1'b1) >> 1;
      comp_x1 = (GridW'(x1) + 1'b1) >> 1;
    end else begin
      comp_x0 = GridW'(x0);
      comp_x1 = GridW'(x1);
    end
  end

  // ceil((a - 2^(n-1) o) / 2^n) is (a + 2^n - 1) >> n without the offset and
  // (a + 2^(n-1) - 1) >> n with it
  always_comb begin
    add_x = offset_x ? (GridW'(1) << level) >> 1 : GridW'(1) << level;
    add_y = offset_y ? (GridW'(1) << level) >> 1 : GridW'(1) << level;
    add_x = add_x - 1'b1;
    add_y = add_y - 1'b1;
  end

  // Block size of the subband, min(xcb, PPx - 1) above resolution 0 and
  // min(xcb, PPx) at resolution 0 (Annex B.6)
  assign precinct_table = {{(2 ** LevelW - MaxLevels - 1) * 8{1'b1}}, precincts};
  assign band_ppx = resolution_q == '0 ? precinct_table[resolution_q][3:0] :
      precinct_table[resolution_q][3:0] - 1'b1;
  assign band_ppy = resolution_q == '0 ? precinct_table[resolution_q][7:4] :
      precinct_table[resolution_q][7:4] - 1'b1;
  assign block_log2 = block_32 ? ExponentW'(5) : ExponentW'(6);
  assign xcb = band_ppx < block_log2 ? band_ppx : block_log2;
  assign ycb = band_ppy < block_log2 ? band_ppy : block_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q      <= 1'b0;
      component_q  <= '0;
      resolution_q <= '0;
      orient_q     <= '0;
    end else if (start) begin
      issue_q      <= 1'b1;
      component_q  <= '0;
      resolution_q <= '0;
      orient_q     <= '0;
    end else if (issue_q) begin
      if (issue_last) begin
        issue_q <= 1'b0;
      end else if (resolution_q == levels && (levels == '0 || orient_q == 2'd2)) begin
        component_q  <= component_q + 1'b1;
        resolution_q <= '0;
        orient_q     <= '0;
      end else if (resolution_q == '0 || orient_q == 2'd2) begin
        resolution_q <= resolution_q + 1'b1;
        orient_q     <= '0;
      end else begin
        orient_q <= orient_q + 1'b1;
      end
    end
  end

  // Stage 1: offset bounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      last1_q  <= 1'b0;
    end else begin
      valid1_q <= issue_q && !start;
      last1_q  <= issue_q && !start && issue_last;
    end
  end

  always_ff @(posedge clk) begin
    level1_q <= level;
    xcb1_q   <= xcb;
    ycb1_q   <= ycb;
    sx0_q    <= comp_x0 + add_x;
    sx1_q    <= comp_x1 + add_x;
    sy0_q    <= GridW'(y0) + add_y;
    sy1_q    <= GridW'(y1) + add_y;
  end

  // Stage 2: subband bounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
      last2_q  <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
      last2_q  <= last1_q;
    end
  end

  always_ff @(posedge clk) begin
    xcb2_q <= xcb1_q;
    ycb2_q <= ycb1_q;
    bx0_q  <= sx0_q >> level1_q;
    bx1_q  <= sx1_q >> level1_q;
    by0_q  <= sy0_q >> level1_q;
    by1_q  <= sy1_q >> level1_q;
  end

  // Stage 3: first and last block column and row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
      last3_q  <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
      last3_q  <= last2_q;
    end
  end

  always_ff @(posedge clk) begin
    nonempty3_q    <= bx1_q > bx0_q && by1_q > by0_q;
    first_column_q <= bx0_q >> xcb2_q;
    last_column_q  <= (bx1_q - 1'b1) >> xcb2_q;
    first_row_q    <= by0_q >> ycb2_q;
    last_row_q     <= (by1_q - 1'b1) >> ycb2_q;
  end

  // Stage 4: spans
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
      last4_q  <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
      last4_q  <= last3_q;
    end
  end

  always_ff @(posedge clk) begin
    columns_q <= nonempty3_q ? last_column_q - first_column_q + 1'b1 : '0;
    rows_q    <= nonempty3_q ? last_row_q - first_row_q + 1'b1 : '0;
  end

  // Stage 5: blocks of the subband
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
      last5_q  <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
      last5_q  <= last4_q;
    end
  end

  always_ff @(posedge clk) begin
    product_q  <= BlockCountW'(columns_q * rows_q);
    columns5_q <= columns_q;
  end

  // Stage 6: running sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_sum_q  <= '0;
      column_sum_q <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= valid5_q && last5_q;
      if (start) begin
        block_sum_q  <= '0;
        column_sum_q <= '0;
      end else if (valid5_q) begin
        block_sum_q  <= block_sum_q + product_q;
        column_sum_q <= column_sum_q + ColumnCountW'(columns5_q);
      end
    end
  end

  assign done    = done_q;
  assign blocks  = block_sum_q;
  assign columns = column_sum_q;

endmodule
