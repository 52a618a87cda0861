// Frame setup and tile walk of one channel. When its channel has a started
// frame, the walker reads the frame context, checks the configuration, and
// walks every tile of the frame once to count the frame's blocks and its
// largest tile, which the ring sizes are checked against, and checks every
// tile against the block's own limits. It then walks the tiles again in raster
// order and offers each, with its block count and its admission cost, until
// admission takes it. A setup costs about tiles x (components x (3 levels + 1)
// + 9) cycles plus 26 for the reads.
module fj_sched_walker
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Started frame waiting for setup
    input  logic     setup_valid,
    input  context_t setup_context,
    output logic     setup_take,

    // Frame-context reads, one session at a time
    output logic                        read_request,
    input  logic                        read_grant,
    output logic                        ctx_req_valid,
    input  logic                        ctx_req_ready,
    output context_t                    ctx_req_context,
    output logic     [ContextWordW-1:0] ctx_req_word,
    input  logic                        ctx_rsp_valid,
    input  logic     [ContextDataW-1:0] ctx_rsp_data,

    // Frame rejected with status CONFIG
    output logic            fail_valid,
    output context_t        fail_context,
    output logic     [31:0] fail_tag,
    input  logic            fail_taken,

    // Frame accepted, and its last tile admitted
    output logic                       frame_ready,
    output context_t                   frame_context,
    output logic     [FrameBlockW-1:0] frame_blocks,
    output logic     [ TileIndexW-1:0] frame_tiles,
    output logic                       frame_admitted,

    // Next tile
    output logic        offer_valid,
    output tile_offer_t offer,
    input  logic        offer_take,

    // Channel settings of the latest frame
    output logic      [WeightW-1:0] weight,
    output logic      [   CapW-1:0] common_cap,
    output ring_cfg_t               ring
);

  localparam int unsigned NumReadWords = 21;
  localparam int unsigned ReadIndexW = 5;

  // Smallest output ring, two beats once bits 3:0 of its size are dropped
  localparam int unsigned MinOutRingBytes = 32;

  // Limits of one tile. The packet builder keeps the kept pass counts of at
  // most 8192 blocks, and the spill stages at most 330 block columns across
  // every subband of the tile.
  localparam int unsigned MaxTileBlocks = 8192;
  localparam int unsigned MaxTileColumns = 330;
  localparam int unsigned TileBlockCountW = 23;
  localparam int unsigned TileColumnCountW = 16;

  typedef enum logic [3:0] {
    W_IDLE,
    W_READ,
    W_CHECK,
    W_DECIDE,
    W_TILE,
    W_START,
    W_BLOCKS,
    W_NEEDS,
    W_COMPARE,
    W_RINGS,
    W_AREA,
    W_COST,
    W_SUM,
    W_OFFER,
    W_FAIL
  } walker_state_e;

  walker_state_e                          state_q;
  context_t                               context_q;
  logic                                   admitting_q;

  // Frame context. The channel settings (weight, common cap and rings) are
  // held apart in a copy with a reset, and each copy keeps only the fields
  // that are read from it.
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                        geometry_q;
  frame_coding_t                          coding_q;
  frame_coding_t                          settings_q;
  // verilator lint_on UNUSEDSIGNAL
  logic            [    ContextWordW-1:0] response_word;
  logic            [         WeightW-1:0] weight_q;
  logic            [            CapW-1:0] cap_q;
  ring_cfg_t                              ring_q;

  // Reads
  logic            [      ReadIndexW-1:0] issue_q;
  logic            [      ReadIndexW-1:0] receive_q;
  logic                                   read_fire;

  // Decoded configuration
  format_e                                format;
  mct_e                                   mct;
  filter_e                                filter;
  logic            [          LevelW-1:0] levels;
  logic                                   block_32;
  logic            [                 3:0] depth;
  logic            [                 2:0] order;
  frame_cfg_t                             cfg;
  logic                                   config_ok;
  logic                                   config_ok_q;

  // Tile grid
  logic            [           GridW-1:0] image_x0;
  logic            [           GridW-1:0] image_y0;
  logic            [           GridW-1:0] image_x1;
  logic            [           GridW-1:0] image_y1;
  logic            [           GridW-1:0] column_q;
  logic            [           GridW-1:0] row_q;
  logic            [           GridW-1:0] column_end;
  logic            [           GridW-1:0] row_end;
  logic                                   column_last;
  logic                                   row_last;
  logic            [          CoordW-1:0] tx0_q;
  logic            [          CoordW-1:0] ty0_q;
  logic            [          CoordW-1:0] tx1_q;
  logic            [          CoordW-1:0] ty1_q;
  logic                                   column_last_q;
  logic                                   row_last_q;
  logic            [      TileIndexW-1:0] tile_index_q;
  logic            [      TileCountW-1:0] tile_count_q;

  // Block counts
  logic                                   blocks_start;
  logic                                   blocks_done;
  logic            [ TileBlockCountW-1:0] tile_blocks;
  logic            [TileColumnCountW-1:0] tile_columns;
  logic            [     BlockIndexW-1:0] tile_blocks_q;
  logic            [     FrameBlockW-1:0] total_blocks_q;
  logic            [ TileBlockCountW-1:0] largest_blocks_q;
  logic                                   tiles_ok_q;
  logic            [           NeedW-1:0] coef_largest_q;
  logic            [           NeedW-1:0] coded_frame_q;
  logic                                   rings_ok_q;

  // Admission cost
  logic            [           GridW-1:0] chroma_width;
  logic            [           GridW+1:0] width_sum_q;
  logic            [       TileHeightW:0] height_q;
  logic            [                25:0] area_q;
  logic            [                31:0] cost_high_q;
  logic            [                31:0] cost_low_q;
  vtime_t                                 cost_q;
  addr_t                                  coef_need_q;
  addr_t                                  coded_need_q;
  logic            [          RecipW-1:0] recip_q;

  assign read_fire = ctx_req_valid && ctx_req_ready;

  // Word list of the session
  function automatic logic [ContextWordW-1:0] read_word(input logic [ReadIndexW-1:0] index);
    case (index)
      5'd0:    read_word = FcFormat;
      5'd1:    read_word = FcFrameSize;
      5'd2:    read_word = FcTileSize;
      5'd3:    read_word = FcImageOffset;
      5'd4:    read_word = FcTileOffset;
      5'd5:    read_word = FcSched;
      5'd6:    read_word = FcCoefRingBase;
      5'd7:    read_word = FcCoefRingSize;
      5'd8:    read_word = FcCodedRingBase;
      5'd9:    read_word = FcCodedRingSize;
      5'd10:   read_word = FcPlane0;
      5'd11:   read_word = FcPlane1;
      5'd12:   read_word = FcPlane2;
      5'd13:   read_word = FcStride0;
      5'd14:   read_word = FcStride1;
      5'd15:   read_word = FcStride2;
      5'd16:   read_word = FcQuant;
      5'd17:   read_word = FcPrecinct0;
      5'd18:   read_word = FcPrecinct1;
      5'd19:   read_word = FcOutRingSize;
      default: read_word = FcTag;
    endcase
  endfunction

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= W_IDLE;
      context_q   <= '0;
      admitting_q <= 1'b0;
      issue_q     <= '0;
      receive_q   <= '0;
    end else begin
      case (state_q)
        W_IDLE: begin
          if (setup_valid) begin
            state_q     <= W_READ;
            context_q   <= setup_context;
            admitting_q <= 1'b0;
            issue_q     <= '0;
            receive_q   <= '0;
          end
        end
        W_READ: begin
          if (read_fire) issue_q <= issue_q + 1'b1;
          if (ctx_rsp_valid) begin
            receive_q <= receive_q + 1'b1;
            if (receive_q == ReadIndexW'(NumReadWords - 1)) state_q <= W_CHECK;
          end
        end
        W_CHECK:   state_q <= W_DECIDE;
        W_DECIDE:  state_q <= config_ok_q ? W_TILE : W_FAIL;
        W_TILE:    state_q <= W_START;
        W_START:   state_q <= W_BLOCKS;
        W_BLOCKS: begin
          if (blocks_done) begin
            if (admitting_q) state_q <= W_AREA;
            else if (column_last_q && row_last_q) state_q <= W_NEEDS;
            else state_q <= W_TILE;
          end
        end
        W_NEEDS:   state_q <= W_COMPARE;
        W_COMPARE: state_q <= W_RINGS;
        W_RINGS: begin
          if (rings_ok_q) begin
            state_q     <= W_TILE;
            admitting_q <= 1'b1;
          end else begin
            state_q <= W_FAIL;
          end
        end
        W_AREA:    state_q <= W_COST;
        W_COST:    state_q <= W_SUM;
        W_SUM:     state_q <= W_OFFER;
        W_OFFER: begin
          if (offer_take) state_q <= (column_last_q && row_last_q) ? W_IDLE : W_TILE;
        end
        W_FAIL: begin
          if (fail_taken) state_q <= W_IDLE;
        end
        default:   state_q <= W_IDLE;
      endcase
    end
  end

  assign setup_take = state_q == W_IDLE && setup_valid;
  assign read_request = state_q == W_READ;
  assign ctx_req_valid = state_q == W_READ && read_grant && issue_q < ReadIndexW'(NumReadWords);
  assign ctx_req_context = context_q;
  assign ctx_req_word = read_word(issue_q);

  // Frame context words. The channel settings are reset, because the other
  // parts read them before the channel's first frame.
  assign response_word = read_word(receive_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_q        <= '0;
      settings_q.weight <= RegCfgSchedWeightWidth'(1);
    end else if (state_q == W_READ && ctx_rsp_valid) begin
      settings_q <= coding_load(settings_q, response_word, ctx_rsp_data);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_READ && ctx_rsp_valid) begin
      geometry_q <= geometry_load(geometry_q, response_word, ctx_rsp_data);
      coding_q   <= coding_load(coding_q, response_word, ctx_rsp_data);
    end
  end

  assign weight_q = WeightW'(settings_q.weight);
  assign cap_q = CapW'(settings_q.common_cap);
  assign ring_q = '{
          coef_base: settings_q.coef_ring_base,
          coef_size: settings_q.coef_ring_size,
          coded_base: settings_q.coded_ring_base,
          coded_size: settings_q.coded_ring_size
      };

  // Configuration decode and checks
  assign format = geometry_q.format;
  assign depth = geometry_q.depth;
  assign mct = geometry_q.mct;
  assign filter = geometry_q.filter;
  assign levels = geometry_q.levels;
  assign block_32 = geometry_q.block_32;
  assign order = geometry_q.order;

  always_comb begin
    cfg          = '0;
    cfg.format   = format;
    cfg.mct      = mct;
    cfg.filter   = filter;
    cfg.levels   = levels;
    cfg.block_32 = block_32;
    cfg.depth    = depth;
  end

  always_comb begin
    config_ok = 1'b1;
    if (format > FORMAT_YUV422) config_ok = 1'b0;
    if (depth < 4'd8 || depth > 4'd12) config_ok = 1'b0;
    if (mct > MCT_ICT) config_ok = 1'b0;
    if (mct != MCT_NONE && format != FORMAT_YUV444) config_ok = 1'b0;
    if (mct == MCT_RCT && filter != FILTER_53) config_ok = 1'b0;
    if (mct == MCT_ICT && filter != FILTER_97) config_ok = 1'b0;
    if (levels > LevelW'(MaxLevels)) config_ok = 1'b0;
    // The reversible path needs two guard bits, so no block exceeds Mb planes
    if (filter == FILTER_53 && coding_q.guard < RegCfgQuantGuardWidth'(2)) config_ok = 1'b0;
    // A precinct exponent of zero is allowed at resolution 0 only
    for (int r = 1; r <= MaxLevels; r++) begin
      if (LevelW'(r) <= levels &&
          (geometry_q.precincts[r][3:0] == '0 || geometry_q.precincts[r][7:4] == '0)) begin
        config_ok = 1'b0;
      end
    end
    if (order > 3'd4) config_ok = 1'b0;
    if (geometry_q.frame_width == '0 || geometry_q.frame_width > CoordW'(4096)) config_ok = 1'b0;
    if (geometry_q.frame_height == '0 || geometry_q.frame_height > CoordW'(4096)) config_ok = 1'b0;
    if (geometry_q.tile_width == '0 || geometry_q.tile_width > TileWidthW'(1024)) config_ok = 1'b0;
    if (geometry_q.tile_height == '0 || geometry_q.tile_height > TileHeightW'(2048))
      config_ok = 1'b0;
    if (geometry_q.tile_x > geometry_q.image_x || geometry_q.tile_y > geometry_q.image_y)
      config_ok = 1'b0;
    if (GridW'(geometry_q.tile_x) + GridW'(geometry_q.tile_width) <= image_x0) config_ok = 1'b0;
    if (GridW'(geometry_q.tile_y) + GridW'(geometry_q.tile_height) <= image_y0) config_ok = 1'b0;
    if (weight_q == '0 || cap_q > CapW'(NumCommonSlots)) config_ok = 1'b0;
    if (ring_q.coef_base[3:0] != '0 || ring_q.coef_size[3:0] != '0) config_ok = 1'b0;
    if (ring_q.coded_base[3:0] != '0 || ring_q.coded_size[3:0] != '0) config_ok = 1'b0;
    if ({coding_q.out_ring_size[AxiAddrW-1:4], 4'd0} < AxiAddrW'(MinOutRingBytes)) config_ok = 1'b0;
  end

  always_ff @(posedge clk) begin
    config_ok_q <= config_ok;
  end

  // Tile grid walk, raster order
  assign image_x0 = GridW'(geometry_q.image_x);
  assign image_y0 = GridW'(geometry_q.image_y);
  assign image_x1 = image_x0 + GridW'(geometry_q.frame_width);
  assign image_y1 = image_y0 + GridW'(geometry_q.frame_height);
  assign column_end = column_q + GridW'(geometry_q.tile_width);
  assign row_end = row_q + GridW'(geometry_q.tile_height);
  assign column_last = column_end >= image_x1;
  assign row_last = row_end >= image_y1;

  always_ff @(posedge clk) begin
    if (state_q == W_DECIDE || (state_q == W_RINGS && rings_ok_q)) begin
      column_q     <= GridW'(geometry_q.tile_x);
      row_q        <= GridW'(geometry_q.tile_y);
      tile_index_q <= '0;
    end else if ((state_q == W_BLOCKS && blocks_done && !admitting_q &&
                  !(column_last_q && row_last_q)) || (state_q == W_OFFER && offer_take)) begin
      tile_index_q <= tile_index_q + 1'b1;
      if (column_last_q) begin
        column_q <= GridW'(geometry_q.tile_x);
        row_q    <= row_q + GridW'(geometry_q.tile_height);
      end else begin
        column_q <= column_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_TILE) begin
      tx0_q         <= CoordW'(column_q > image_x0 ? column_q : image_x0);
      ty0_q         <= CoordW'(row_q > image_y0 ? row_q : image_y0);
      tx1_q         <= CoordW'(column_last ? image_x1 : column_end);
      ty1_q         <= CoordW'(row_last ? image_y1 : row_end);
      column_last_q <= column_last;
      row_last_q    <= row_last;
    end
  end

  // Blocks of the tile
  assign blocks_start = state_q == W_START;

  fj_sched_blocks #(
      .BlockCountW (TileBlockCountW),
      .ColumnCountW(TileColumnCountW)
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (blocks_start),
      .x0       (tx0_q),
      .y0       (ty0_q),
      .x1       (tx1_q),
      .y1       (ty1_q),
      .format   (format),
      .levels   (levels),
      .block_32 (block_32),
      .precincts(geometry_q.precincts),
      .done     (blocks_done),
      .blocks   (tile_blocks),
      .columns  (tile_columns)
  );

  // Frame totals
  always_ff @(posedge clk) begin
    if (state_q == W_DECIDE) begin
      total_blocks_q   <= '0;
      largest_blocks_q <= '0;
      tile_count_q     <= '0;
      tiles_ok_q       <= 1'b1;
    end else if (state_q == W_BLOCKS && blocks_done && !admitting_q) begin
      total_blocks_q <= total_blocks_q + FrameBlockW'(tile_blocks);
      if (tile_blocks > largest_blocks_q) largest_blocks_q <= tile_blocks;
      if (tile_blocks > TileBlockCountW'(MaxTileBlocks) ||
          tile_columns > TileColumnCountW'(MaxTileColumns)) begin
        tiles_ok_q <= 1'b0;
      end
      if (tile_count_q[TileCountW-1] == 1'b0) tile_count_q <= tile_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_BLOCKS && blocks_done) tile_blocks_q <= BlockIndexW'(tile_blocks);
  end

  // Ring sizes against the largest tile and the whole frame. A frame of
  // 65536 tiles or more is rejected too, because its count does not fit the
  // tile index, and so is a frame with a tile beyond the tile limits.
  always_ff @(posedge clk) begin
    if (state_q == W_NEEDS) begin
      coef_largest_q <= coef_bytes(FrameBlockW'(largest_blocks_q), block_32);
      coded_frame_q  <= coded_bytes(total_blocks_q, block_32);
    end
  end

  always_ff @(posedge clk) begin
    rings_ok_q <= coef_largest_q <= NeedW'(ring_q.coef_size) &&
        coded_frame_q <= NeedW'(ring_q.coded_size) &&
        tile_count_q[TileCountW-1] == 1'b0 && tiles_ok_q;
  end

  // Admission cost: tile samples over all components times 32768 / weight,
  // shifted down by 12. The 23 x 16 product is split in two partial products.
  assign chroma_width = ((GridW'(tx1_q) + 1'b1) >> 1) - ((GridW'(tx0_q) + 1'b1) >> 1);
  // The reciprocal is registered ahead of the cost multiply, because the
  // weight is read long before the first tile is costed
  always_ff @(posedge clk) begin
    recip_q <= weight_recip(weight_q);
  end

  always_ff @(posedge clk) begin
    if (state_q == W_BLOCKS) begin
      case (format)
        FORMAT_YUV444: width_sum_q <= (GridW + 2)'(tx1_q - tx0_q) * 3;
        FORMAT_YUV422:
        width_sum_q <= (GridW + 2)'(tx1_q - tx0_q) + ((GridW + 2)'(chroma_width) << 1);
        default: width_sum_q <= (GridW + 2)'(tx1_q - tx0_q);
      endcase
      height_q <= (TileHeightW + 1)'(ty1_q - ty0_q);
    end
    if (state_q == W_AREA) area_q <= 26'(width_sum_q * height_q);
    if (state_q == W_COST) begin
      cost_high_q <= 32'(area_q[25:12] * recip_q);
      cost_low_q  <= 32'(area_q[11:0] * recip_q);
    end
    if (state_q == W_SUM) cost_q <= cost_high_q + (cost_low_q >> AdmitCostShift);
  end

  // Ring needs of the tile, registered because admission adds them to its
  // ring room in the cycle it reads them
  always_ff @(posedge clk) begin
    if (state_q == W_AREA) begin
      coef_need_q  <= AxiAddrW'(coef_bytes(FrameBlockW'(tile_blocks_q), block_32));
      coded_need_q <= AxiAddrW'(coded_bytes(FrameBlockW'(tile_blocks_q), block_32));
    end
  end

  // Outputs
  assign fail_valid = state_q == W_FAIL;
  assign fail_context = context_q;
  assign fail_tag = coding_q.tag;

  assign frame_ready = state_q == W_RINGS && rings_ok_q;
  assign frame_context = context_q;
  assign frame_blocks = total_blocks_q;
  assign frame_tiles = tile_count_q[TileIndexW-1:0];
  assign frame_admitted = state_q == W_OFFER && offer_take && column_last_q && row_last_q;

  assign offer_valid = state_q == W_OFFER;

  always_comb begin
    offer                  = '0;
    offer.context_id       = context_q;
    offer.tile_index       = tile_index_q;
    offer.first_tile       = tile_index_q == '0;
    offer.last_tile        = column_last_q && row_last_q;
    offer.cfg              = cfg;
    offer.x0               = tx0_q;
    offer.y0               = ty0_q;
    offer.x1               = tx1_q;
    offer.y1               = ty1_q;
    offer.image_x0         = CoordW'(geometry_q.image_x);
    offer.image_y0         = CoordW'(geometry_q.image_y);
    offer.plane_addr       = coding_q.planes;
    offer.plane_stride     = coding_q.strides;
    offer.blocks           = tile_blocks_q;
    offer.coef_need        = coef_need_q;
    offer.coded_need       = coded_need_q;
    offer.frame_coded_need = AxiAddrW'(coded_frame_q);
    offer.cost             = cost_q;
  end

  assign weight = weight_q;
  assign common_cap = cap_q;
  assign ring = ring_q;

endmodule
