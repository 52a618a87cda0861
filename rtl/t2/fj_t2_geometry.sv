// Block counts of one tile. We walk the tile's subbands in geometric order, one
// every four cycles: the Annex B.5 bounds as an add and a shift, the block
// columns and rows of the grid anchored at zero (Annex B.7), with the block
// size shrunk to the precinct, then their product added to the running block
// count, which gives each subband's first index.
module fj_t2_geometry
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic    [       CoordW-1:0]      x0,
    input  logic    [       CoordW-1:0]      y0,
    input  logic    [       CoordW-1:0]      x1,
    input  logic    [       CoordW-1:0]      y1,
    input  format_e                          format,
    input  logic    [       LevelW-1:0]      levels,
    input  logic                             block_32,
    input  logic    [      MaxLevels:0][7:0] precincts,
    output logic                             done,
    output block_t  [NumSubbandIds-1:0]      firsts,
    output logic    [     TileBlockW:0]      blocks
);

  localparam int unsigned SumW = CoordW + 2;

  typedef enum logic [2:0] {
    G_IDLE  = 3'd0,
    G_SUM   = 3'd1,
    G_SHIFT = 3'd2,
    G_GRID    = 3'd3,
    G_PRODUCT = 3'd4,
    G_COUNT   = 3'd5
  } geometry_state_e;

  geometry_state_e                       state_q;
  logic            [ComponentW-1:0]      component_q;
  logic            [    LevelW-1:0]      resolution_q;
  logic            [           1:0]      orient_q;
  logic            [    LevelW-1:0]      level;
  logic                                  high_x;
  logic                                  high_y;
  logic            [      SumW-1:0]      comp_x0;
  logic            [      SumW-1:0]      comp_x1;
  logic            [      SumW-1:0]      add_x;
  logic            [      SumW-1:0]      add_y;
  logic            [      SumW-1:0]      sum_x0_q;
  logic            [      SumW-1:0]      sum_x1_q;
  logic            [      SumW-1:0]      sum_y0_q;
  logic            [      SumW-1:0]      sum_y1_q;
  logic            [    LevelW-1:0]      level_q;
  logic            [    CoordW-1:0]      band_x0_q;
  logic            [    CoordW-1:0]      band_x1_q;
  logic            [    CoordW-1:0]      band_y0_q;
  logic            [    CoordW-1:0]      band_y1_q;
  logic            [    CoordW-1:0]      round_x;
  logic            [    CoordW-1:0]      round_y;
  logic            [    CoordW-1:0]      columns_q;
  logic            [    CoordW-1:0]      rows_q;
  logic            [  TileBlockW:0]      product_q;
  logic                                  wide_q;
  logic                                  high_q;
  logic            [  TileBlockW:0]      count_q;
  logic            [ComponentW-1:0]      last_component;
  logic                                  band_last;
  logic            [SubbandIdW-1:0]      subband_id;
  logic            [ 2**LevelW-1:0][7:0] precinct_table;
  logic            [           3:0]      band_ppx;
  logic            [           3:0]      band_ppy;
  logic            [           3:0]      block_log2;
  logic            [           3:0]      xcb;
  logic            [           3:0]      ycb;
  logic            [           3:0]      xcb_q;
  logic            [           3:0]      ycb_q;

  assign last_component = format == FORMAT_MONO ? '0 : ComponentW'(NumComponents - 1);
  assign band_last = resolution_q == levels && (levels == '0 || orient_q == 2'd2);

  // Subband walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= G_IDLE;
      component_q  <= '0;
      resolution_q <= '0;
      orient_q     <= '0;
    end else begin
      case (state_q)
        G_IDLE: begin
          if (start) begin
            state_q      <= G_SUM;
            component_q  <= '0;
            resolution_q <= '0;
            orient_q     <= '0;
          end
        end
        G_SUM:     state_q <= G_SHIFT;
        G_SHIFT:   state_q <= G_GRID;
        G_GRID:    state_q <= G_PRODUCT;
        G_PRODUCT: state_q <= G_COUNT;
        G_COUNT: begin
          if (band_last && component_q == last_component) begin
            state_q <= G_IDLE;
          end else begin
            state_q <= G_SUM;
            if (band_last) begin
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
        default:   state_q <= G_IDLE;
      endcase
    end
  end

  // The table and count settle in the cycle after the last subband
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= state_q == G_COUNT && band_last && component_q == last_component;
    end
  end

  // Bounds: ceil((tc - 2^(n-1) o) / 2^n) is (tc + 2^n - 1) >> n, or (tc + 2^(n-1) - 1) >> n
  assign level  = resolution_q == '0 ? levels : levels - resolution_q + 1'b1;
  assign high_x = resolution_q != '0 && orient_q != 2'd1;
  assign high_y = resolution_q != '0 && orient_q != 2'd0;

  always_comb begin
    if (component_q != '0 && format == FORMAT_YUV422) begin
      comp_x0 = (SumW'(x0) + 1'b1) >> 1;
      comp_x1 = (SumW'(x1) + 1'b1) >> 1;
    end else begin
      comp_x0 = SumW'(x0);
      comp_x1 = SumW'(x1);
    end
    add_x = high_x ? (SumW'(1) << level) >> 1 : SumW'(1) << level;
    add_y = high_y ? (SumW'(1) << level) >> 1 : SumW'(1) << level;
    add_x = add_x - 1'b1;
    add_y = add_y - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (state_q == G_SUM) begin
      level_q  <= level;
      sum_x0_q <= comp_x0 + add_x;
      sum_x1_q <= comp_x1 + add_x;
      sum_y0_q <= SumW'(y0) + add_y;
      sum_y1_q <= SumW'(y1) + add_y;
    end
    if (state_q == G_SHIFT) begin
      band_x0_q <= CoordW'(sum_x0_q >> level_q);
      band_x1_q <= CoordW'(sum_x1_q >> level_q);
      band_y0_q <= CoordW'(sum_y0_q >> level_q);
      band_y1_q <= CoordW'(sum_y1_q >> level_q);
    end
  end

  // Code-block size of the subband, min(xcb, PPx - 1) above resolution 0 (Annex B.6)
  assign precinct_table = {{(2 ** LevelW - MaxLevels - 1) * 8{1'b1}}, precincts};
  assign band_ppx = resolution_q == '0 ? precinct_table[resolution_q][3:0] :
      precinct_table[resolution_q][3:0] - 1'b1;
  assign band_ppy = resolution_q == '0 ? precinct_table[resolution_q][7:4] :
      precinct_table[resolution_q][7:4] - 1'b1;
  assign block_log2 = block_32 ? 4'd5 : 4'd6;
  assign xcb = band_ppx < block_log2 ? band_ppx : block_log2;
  assign ycb = band_ppy < block_log2 ? band_ppy : block_log2;

  always_ff @(posedge clk) begin
    if (state_q == G_SUM) begin
      xcb_q <= xcb;
      ycb_q <= ycb;
    end
  end

  // Block grid anchored at zero
  assign round_x = (CoordW'(1) << xcb_q) - 1'b1;
  assign round_y = (CoordW'(1) << ycb_q) - 1'b1;

  always_ff @(posedge clk) begin
    if (state_q == G_GRID) begin
      wide_q <= band_x1_q > band_x0_q;
      high_q <= band_y1_q > band_y0_q;
      columns_q <= CoordW'(((SumW'(band_x1_q) + SumW'(round_x)) >> xcb_q) - SumW'(band_x0_q >> xcb_q));
      rows_q <= CoordW'(((SumW'(band_y1_q) + SumW'(round_y)) >> ycb_q) - SumW'(band_y0_q >> ycb_q));
    end
    if (state_q == G_PRODUCT) begin
      product_q <= (wide_q && high_q) ? (TileBlockW + 1)'(columns_q * rows_q) : '0;
    end
  end

  // Table and running count
  assign subband_id = SubbandIdW'(component_q) * SubbandIdW'(SubbandsPerComponent) +
      (resolution_q == '0 ? '0 : SubbandIdW'(3) * SubbandIdW'(resolution_q - 1'b1) +
       SubbandIdW'(orient_q) + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start && state_q == G_IDLE) begin
      count_q <= '0;
    end else if (state_q == G_COUNT) begin
      count_q <= count_q + product_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == G_COUNT) firsts[subband_id] <= count_q[TileBlockW-1:0];
  end

  assign blocks = count_q;

endmodule
