// Block grids of a packet's precinct bands. For each band we take the
// subband's bounds (Annex B.5) and the precinct cell in subband coordinates,
// clip one to the other, and count the code-blocks of the clipped region and
// those that precede it in the subband's geometric order, which are the block
// rows above the precinct across the whole subband and the blocks to its left
// in its own rows. A seven-stage pipeline takes one packet a cycle.
module fj_t2_cell
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile settings
    input logic           [       LevelW-1:0]      levels,
    input logic                                    block_32,
    input logic           [      MaxLevels:0][7:0] precincts,
    input component_box_t [NumComponents-1:0]      boxes,
    input block_t         [NumSubbandIds-1:0]      firsts,

    // Packets in
    input  logic              request_valid,
    output logic              request_ready,
    input  precinct_request_t request,

    // Packets out
    output logic           grid_valid,
    input  logic           grid_ready,
    output precinct_grid_t grid,
    output logic           busy
);

  localparam int unsigned Stages = 7;
  localparam int unsigned SumW = CoordW + 2;
  localparam int unsigned CellW = CoordW + 2;
  localparam int unsigned WideCellW = CoordW + 17;

  typedef logic [NumBands-1:0][CoordW-1:0] band_coord_t;

  logic                                               advance;
  logic           [       Stages-1:0]                 valid_q;

  // Packet fields carried along
  logic           [       Stages-1:0][    LayerW-1:0] layer_q;
  logic           [       Stages-1:0]                 part_start_q;
  logic           [       Stages-1:0][           1:0] band_count_q;
  logic           [       Stages-1:0][SubbandIdW-1:0] subband_q;
  logic           [       Stages-1:0][           3:0] xcb_q;
  logic           [       Stages-1:0][           3:0] ycb_q;

  // Stage 1: sums of the subband bounds, precinct cell indices
  logic           [    2**LevelW-1:0][           7:0] precinct_table;
  // The narrow flag matters only to the packet order
  // verilator lint_off UNUSEDSIGNAL
  component_box_t                                     box;
  // verilator lint_on UNUSEDSIGNAL
  logic           [       LevelW-1:0]                 band_level;
  logic           [              3:0]                 band_ppx;
  logic           [              3:0]                 band_ppy;
  logic           [              3:0]                 block_log2;
  logic           [     NumBands-1:0][      SumW-1:0] sum_x0_q;
  logic           [     NumBands-1:0][      SumW-1:0] sum_y0_q;
  logic           [     NumBands-1:0][      SumW-1:0] sum_x1_q;
  logic           [     NumBands-1:0][      SumW-1:0] sum_y1_q;
  logic           [       LevelW-1:0]                 level_q;
  logic           [              3:0]                 band_ppx_q;
  logic           [              3:0]                 band_ppy_q;
  logic           [       CoordW-1:0]                 px_q;
  logic           [       CoordW-1:0]                 py_q;

  // Stage 2: subband bounds and the cell
  band_coord_t                                        sx0_q;
  band_coord_t                                        sy0_q;
  band_coord_t                                        sx1_q;
  band_coord_t                                        sy1_q;
  logic           [        CellW-1:0]                 cx0_q;
  logic           [        CellW-1:0]                 cy0_q;
  logic           [        CellW-1:0]                 cx1_q;
  logic           [        CellW-1:0]                 cy1_q;

  // Stage 3: clipped region and the subband's block span
  band_coord_t                                        rx0_q;
  band_coord_t                                        ry0_q;
  band_coord_t                                        rx1_q;
  band_coord_t                                        ry1_q;
  band_coord_t                                        first_column_q;
  band_coord_t                                        first_row_q;
  band_coord_t                                        end_column_q;

  // Stage 4: the region's block span
  band_coord_t                                        column0_q;
  band_coord_t                                        row0_q;
  band_coord_t                                        column1_q;
  band_coord_t                                        row1_q;
  logic           [     NumBands-1:0]                 filled_q;
  band_coord_t                                        first_column_4_q;
  band_coord_t                                        first_row_4_q;
  band_coord_t                                        end_column_4_q;

  // Stage 5: counts
  band_coord_t                                        columns_q;
  band_coord_t                                        rows_q;
  band_coord_t                                        columns_left_q;
  band_coord_t                                        rows_above_q;
  band_coord_t                                        subband_columns_q;

  // Stage 6: blocks before the precinct
  logic           [     NumBands-1:0][TileBlockW-1:0] above_q;
  logic           [     NumBands-1:0][TileBlockW-1:0] left_q;
  band_coord_t                                        columns_6_q;
  band_coord_t                                        rows_6_q;

  // Stage 7: out
  precinct_grid_t                                     grid_q;
  block_t         [2**SubbandIdW-1:0]                 first_table;

  assign advance       = !valid_q[Stages-1] || grid_ready;
  assign request_ready = rst_n && advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], request_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 1; s < Stages; s++) begin
        layer_q[s]      <= layer_q[s-1];
        part_start_q[s] <= part_start_q[s-1];
        band_count_q[s] <= band_count_q[s-1];
        subband_q[s]    <= subband_q[s-1];
        xcb_q[s]        <= xcb_q[s-1];
        ycb_q[s]        <= ycb_q[s-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1

  assign precinct_table = {{(2 ** LevelW - MaxLevels - 1) * 8{1'b1}}, precincts};
  assign box = boxes[request.component > ComponentW'(NumComponents - 1) ?
      ComponentW'(NumComponents - 1) : request.component];
  assign band_level = request.resolution == '0 ? levels : levels - request.resolution + 1'b1;
  assign band_ppx = request.resolution == '0 ? precinct_table[request.resolution][3:0] :
      precinct_table[request.resolution][3:0] - 1'b1;
  assign band_ppy = request.resolution == '0 ? precinct_table[request.resolution][7:4] :
      precinct_table[request.resolution][7:4] - 1'b1;
  assign block_log2 = block_32 ? 4'd5 : 4'd6;

  // ceil((tc - 2^(n-1) o) / 2^n) is (tc + 2^n - 1 - 2^(n-1) o) >> n; HL is band 0
  for (genvar b = 0; b < NumBands; b++) begin : g_sum
    logic            offset_x;
    logic            offset_y;
    logic [SumW-1:0] add_x;
    logic [SumW-1:0] add_y;

    assign offset_x = request.resolution != '0 && b != 1;
    assign offset_y = request.resolution != '0 && b != 0;
    assign add_x = ((SumW'(1) << band_level) - 1'b1) -
        (offset_x ? (SumW'(1) << band_level) >> 1 : '0);
    assign add_y = ((SumW'(1) << band_level) - 1'b1) -
        (offset_y ? (SumW'(1) << band_level) >> 1 : '0);

    always_ff @(posedge clk) begin
      if (advance) begin
        sum_x0_q[b] <= SumW'(box.x0) + add_x;
        sum_y0_q[b] <= SumW'(box.y0) + add_y;
        sum_x1_q[b] <= SumW'(box.x1) + add_x;
        sum_y1_q[b] <= SumW'(box.y1) + add_y;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      level_q <= band_level;
      band_ppx_q <= band_ppx;
      band_ppy_q <= band_ppy;
      px_q <= request.px;
      py_q <= request.py;
      layer_q[0] <= request.layer;
      part_start_q[0] <= request.part_start;
      band_count_q[0] <= request.resolution == '0 ? 2'd1 : 2'd3;
      subband_q[0]    <= SubbandIdW'(request.component) * SubbandIdW'(SubbandsPerComponent) +
          (request.resolution == '0 ? '0 : SubbandIdW'(3) * SubbandIdW'(request.resolution - 1'b1) + 1'b1);
      xcb_q[0] <= band_ppx < block_log2 ? band_ppx : block_log2;
      ycb_q[0] <= band_ppy < block_log2 ? band_ppy : block_log2;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: a cell past the coordinate range is held at its top

  function automatic logic [CellW-1:0] cell_edge(input logic [CoordW:0] index,
                                                 input logic [3:0] shift);
    logic [WideCellW-1:0] wide;
    wide = WideCellW'(index) << shift;
    cell_edge = wide[WideCellW-1:CellW] != '0 ? '1 : CellW'(wide);
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < NumBands; b++) begin
        sx0_q[b] <= CoordW'(sum_x0_q[b] >> level_q);
        sy0_q[b] <= CoordW'(sum_y0_q[b] >> level_q);
        sx1_q[b] <= CoordW'(sum_x1_q[b] >> level_q);
        sy1_q[b] <= CoordW'(sum_y1_q[b] >> level_q);
      end
      cx0_q <= cell_edge({1'b0, px_q}, band_ppx_q);
      cy0_q <= cell_edge({1'b0, py_q}, band_ppy_q);
      cx1_q <= cell_edge({1'b0, px_q} + 1'b1, band_ppx_q);
      cy1_q <= cell_edge({1'b0, py_q} + 1'b1, band_ppy_q);
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < NumBands; b++) begin
        rx0_q[b] <= CellW'(sx0_q[b]) > cx0_q ? sx0_q[b] : CoordW'(cx0_q);
        ry0_q[b] <= CellW'(sy0_q[b]) > cy0_q ? sy0_q[b] : CoordW'(cy0_q);
        rx1_q[b] <= CellW'(sx1_q[b]) < cx1_q ? sx1_q[b] : CoordW'(cx1_q);
        ry1_q[b] <= CellW'(sy1_q[b]) < cy1_q ? sy1_q[b] : CoordW'(cy1_q);
        first_column_q[b] <= sx0_q[b] >> xcb_q[1];
        first_row_q[b]    <= sy0_q[b] >> ycb_q[1];
        end_column_q[b]   <= CoordW'((SumW'(sx1_q[b]) + (SumW'(1) << xcb_q[1]) - 1'b1) >> xcb_q[1]);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < NumBands; b++) begin
        column0_q[b] <= rx0_q[b] >> xcb_q[2];
        row0_q[b] <= ry0_q[b] >> ycb_q[2];
        column1_q[b] <= CoordW'((SumW'(rx1_q[b]) + (SumW'(1) << xcb_q[2]) - 1'b1) >> xcb_q[2]);
        row1_q[b] <= CoordW'((SumW'(ry1_q[b]) + (SumW'(1) << ycb_q[2]) - 1'b1) >> ycb_q[2]);
        filled_q[b] <= rx0_q[b] < rx1_q[b] && ry0_q[b] < ry1_q[b];
        first_column_4_q[b] <= first_column_q[b];
        first_row_4_q[b] <= first_row_q[b];
        end_column_4_q[b] <= end_column_q[b];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < NumBands; b++) begin
        columns_q[b]         <= filled_q[b] ? column1_q[b] - column0_q[b] : '0;
        rows_q[b]            <= filled_q[b] ? row1_q[b] - row0_q[b] : '0;
        columns_left_q[b]    <= column0_q[b] - first_column_4_q[b];
        rows_above_q[b]      <= row0_q[b] - first_row_4_q[b];
        subband_columns_q[b] <= end_column_4_q[b] - first_column_4_q[b];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 6

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < NumBands; b++) begin
        above_q[b]     <= TileBlockW'(rows_above_q[b] * subband_columns_q[b]);
        left_q[b]      <= TileBlockW'(rows_q[b] * columns_left_q[b]);
        columns_6_q[b] <= columns_q[b];
        rows_6_q[b]    <= rows_q[b];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 7

  // Table padded to the range of its index
  always_comb begin
    first_table = '0;
    for (int i = 0; i < NumSubbandIds; i++) first_table[i] = firsts[i];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      grid_q.layer      <= layer_q[5];
      grid_q.part_start <= part_start_q[5];
      grid_q.band_count <= band_count_q[5];
      for (int b = 0; b < NumBands; b++) begin
        grid_q.bands[b].first <= first_table[subband_q[5]+SubbandIdW'(b)] + above_q[b] + left_q[b];
        grid_q.bands[b].columns <= ColumnW'(columns_6_q[b]);
        grid_q.bands[b].rows <= RowW'(rows_6_q[b]);
      end
    end
  end

  assign grid_valid = rst_n && valid_q[Stages-1];
  assign grid       = grid_q;
  assign busy       = valid_q != '0;

endmodule
