// Block walker of one channel. It takes the channel's tiles in order and
// visits every code-block in geometric order, working out each subband's
// bounds (Annex B.5) in three steps as it enters the subband. Within a
// subband it walks the precincts in raster order and the blocks of each
// precinct in raster order, with the block size shrunk to the precinct
// (Annex B.6), so a block is clipped to its precinct and to the subband. A
// block is handed on once every row of its block row is in DRAM. The last
// block of a subband is held until the walk finds the next non-empty subband
// or the tile end, so that it can carry the tile's last-block flag.
module fj_cbuild_readback_walker
  import fj_pkg::*;
  import fj_cbuild_readback_pkg::*;
  import fj_cbuild_spill_pkg::resolution_grid;
  import fj_cbuild_spill_pkg::resolution_slot;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // tiles of this channel
    input  logic                              tile_push,
    // verilator lint_off UNUSEDSIGNAL
    // The walker keeps the tile's geometry and bases; the channel is decoded above
    input  tile_cmd_t                         tile_cmd,
    input  logic         [  MaxLevels:0][7:0] tile_precincts,
    input  logic                              spilled_valid,
    input  tile_ref_t                         spilled_tile,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              tile_room,
    // rows in DRAM
    output tile_ref_t                         query_tile,
    output subband_id_t                       query_subband,
    output logic         [RowCountW-1:0]      query_rows,
    input  logic                              rows_ok,
    // blocks found
    input  logic                              emit_ok,
    output logic                              found_valid,
    output found_block_t                      found
);

  localparam int unsigned SumW = CoordW + 1;
  localparam int unsigned TileCountW = 2;

  typedef enum logic [3:0] {
    WALK_IDLE     = 4'd0,
    WALK_SUM      = 4'd1,
    WALK_SHIFT    = 4'd2,
    WALK_GRID     = 4'd3,
    WALK_FLUSH    = 4'd4,
    WALK_SETTLE   = 4'd5,
    WALK_BLOCK    = 4'd6,
    WALK_END      = 4'd7,
    WALK_PRECINCT = 4'd8
  } walk_state_e;

  // Tile queue
  walker_tile_t                          queue_q           [TileQueueDepth];
  logic             [TileQueueDepth-1:0] queue_spilled_q;
  logic             [    TileCountW-1:0] queue_count_q;
  walker_tile_t                          push_tile;
  logic                                  pop;
  logic             [TileQueueDepth-1:0] spilled_now;
  logic             [    TileCountW-1:0] push_index;

  // Current tile
  walk_state_e                           state_q;
  walker_tile_t                          tile_q;
  logic                                  spilled_q;
  logic             [        CoordW-1:0] chroma_x0_q;
  logic             [        CoordW-1:0] chroma_x1_q;
  logic             [    ComponentW-1:0] component_q;
  logic             [        LevelW-1:0] resolution_q;
  band_e                                 band_q;
  logic             [ SubbandIndexW-1:0] index_q;
  logic             [   BlockIndexW-1:0] block_index_q;
  logic             [    ComponentW-1:0] last_component;
  logic                                  component_last;
  logic                                  walk_last;

  // Subband bounds
  logic             [        LevelW-1:0] level;
  logic             [        LevelW-1:0] level_q;
  logic                                  x_high;
  logic                                  y_high;
  logic             [        CoordW-1:0] comp_x0;
  logic             [        CoordW-1:0] comp_x1;
  logic             [          SumW-1:0] round_x;
  logic             [          SumW-1:0] round_y;
  logic             [          SumW-1:0] sum_x0_q;
  logic             [          SumW-1:0] sum_x1_q;
  logic             [          SumW-1:0] sum_y0_q;
  logic             [          SumW-1:0] sum_y1_q;
  logic             [        CoordW-1:0] band_x0_q;
  logic             [        CoordW-1:0] band_x1_q;
  logic             [        CoordW-1:0] band_y0_q;
  logic             [        CoordW-1:0] band_y1_q;
  resolution_grid_t                      grid_q;

  // Current precinct
  logic             [        CoordW-1:0] precinct_x0_q;
  logic             [        CoordW-1:0] precinct_x1_q;
  logic             [        CoordW-1:0] precinct_y0_q;
  logic             [        CoordW-1:0] precinct_y1_q;
  logic             [        CoordW-1:0] first_precinct_x1;
  logic             [        CoordW-1:0] first_precinct_y1;
  logic             [        CoordW-1:0] next_precinct_x1;
  logic             [        CoordW-1:0] next_precinct_y1;
  logic             [        CoordW-1:0] first_y1;
  logic                                  precinct_end;

  // Current block
  logic             [        CoordW-1:0] block_x0_q;
  logic             [        CoordW-1:0] block_x1_q;
  logic             [        CoordW-1:0] block_y0_q;
  logic             [        CoordW-1:0] block_y1_q;
  logic             [        CoordW-1:0] next_x1;
  logic             [        CoordW-1:0] next_y1;
  logic             [        CoordW-1:0] first_x1;
  logic                                  row_end;
  logic                                  band_end;
  logic                                  block_ready;
  found_block_t                          block;
  found_block_t                          pending_q;
  logic                                  pending_valid_q;
  logic                                  take_block;

  // Tile queue
  always_comb begin
    push_tile = '{
        context_id: tile_cmd.context_id,
        tile_index: tile_cmd.tile_index,
        format: tile_cmd.cfg.format,
        levels: tile_cmd.cfg.levels,
        block_32: tile_cmd.cfg.block_32,
        precincts: tile_precincts,
        x0: tile_cmd.x0,
        y0: tile_cmd.y0,
        x1: tile_cmd.x1,
        y1: tile_cmd.y1,
        coef_base: tile_cmd.coef_base,
        coded_base: tile_cmd.coded_base
    };
  end

  assign tile_room = queue_count_q != TileCountW'(TileQueueDepth);
  assign pop = state_q == WALK_IDLE && queue_count_q != '0;

  always_comb begin
    for (int i = 0; i < TileQueueDepth; i++) begin
      spilled_now[i] = queue_spilled_q[i] || (spilled_valid &&
          spilled_tile.context_id == queue_q[i].context_id &&
          spilled_tile.tile_index == queue_q[i].tile_index);
    end
  end

  assign push_index = queue_count_q - TileCountW'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q   <= '0;
      queue_spilled_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + TileCountW'(tile_push) - TileCountW'(pop);
      for (int i = 0; i < TileQueueDepth; i++) begin
        if (tile_push && TileCountW'(i) == push_index) begin
          queue_spilled_q[i] <= 1'b0;
        end else if (pop) begin
          queue_spilled_q[i] <= i + 1 < TileQueueDepth && spilled_now[(i+1)%TileQueueDepth];
        end else begin
          queue_spilled_q[i] <= spilled_now[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TileQueueDepth; i++) begin
      if (tile_push && TileCountW'(i) == push_index) begin
        queue_q[i] <= push_tile;
      end else if (pop) begin
        queue_q[i] <= queue_q[(i+1)%TileQueueDepth];
      end
    end
  end

  // Subband walk
  assign last_component = tile_q.format == FORMAT_MONO ? '0 : ComponentW'(NumComponents - 1);
  assign component_last = resolution_q == tile_q.levels && (resolution_q == '0 || band_q == BAND_HH);
  assign walk_last = component_last && component_q == last_component;

  // Step 1: bound sums. The band at level l starts at ceil((tc - 2^(l-1) o) / 2^l),
  // which is (tc + round) >> l with round 2^l - 1, or 2^(l-1) - 1 for the high side.
  assign level = resolution_q == '0 ? tile_q.levels : tile_q.levels + 1'b1 - resolution_q;
  assign x_high = band_q == BAND_HL || band_q == BAND_HH;
  assign y_high = band_q == BAND_LH || band_q == BAND_HH;
  assign comp_x0 = component_q == '0 ? tile_q.x0 : chroma_x0_q;
  assign comp_x1 = component_q == '0 ? tile_q.x1 : chroma_x1_q;

  always_comb begin
    round_x = (SumW'(1) << level) - 1'b1;
    round_y = (SumW'(1) << level) - 1'b1;
    if (x_high) round_x = (SumW'(1) << (level - 1'b1)) - 1'b1;
    if (y_high) round_y = (SumW'(1) << (level - 1'b1)) - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (state_q == WALK_SUM) begin
      grid_q <= resolution_grid(
          tile_q.precincts[resolution_slot(resolution_q)], resolution_q == '0, tile_q.block_32
      );
      level_q <= level;
      sum_x0_q <= SumW'(comp_x0) + round_x;
      sum_x1_q <= SumW'(comp_x1) + round_x;
      sum_y0_q <= SumW'(tile_q.y0) + round_y;
      sum_y1_q <= SumW'(tile_q.y1) + round_y;
    end
  end

  // Step 2: bounds
  always_ff @(posedge clk) begin
    if (state_q == WALK_SHIFT) begin
      band_x0_q <= CoordW'(sum_x0_q >> level_q);
      band_x1_q <= CoordW'(sum_x1_q >> level_q);
      band_y0_q <= CoordW'(sum_y0_q >> level_q);
      band_y1_q <= CoordW'(sum_y1_q >> level_q);
    end
  end

  // The next multiple of 2^size above a coordinate, cut at a limit. Precinct
  // sizes beyond the coordinate range never cut.
  function automatic logic [CoordW-1:0] next_edge(input logic [CoordW-1:0] coordinate,
                                                  input logic [ExponentW-1:0] size,
                                                  input logic [CoordW-1:0] limit);
    logic [SumW-1:0] edge_sum;
    edge_sum = (SumW'(coordinate) | ((SumW'(1) << size) - 1'b1)) + 1'b1;
    if (size >= ExponentW'(CoordW) || edge_sum > SumW'(limit)) begin
      next_edge = limit;
    end else begin
      next_edge = CoordW'(edge_sum);
    end
  endfunction

  // Precinct edges, cut at the band end
  assign first_precinct_x1 = next_edge(band_x0_q, grid_q.precinct_x, band_x1_q);
  assign first_precinct_y1 = next_edge(band_y0_q, grid_q.precinct_y, band_y1_q);
  assign next_precinct_x1 = next_edge(precinct_x1_q, grid_q.precinct_x, band_x1_q);
  assign next_precinct_y1 = next_edge(precinct_y1_q, grid_q.precinct_y, band_y1_q);

  // Block edges, cut at the precinct end
  assign first_y1 = next_edge(precinct_y0_q, grid_q.block_y, precinct_y1_q);
  assign first_x1 = next_edge(precinct_x0_q, grid_q.block_x, precinct_x1_q);
  assign next_x1 = next_edge(block_x1_q, grid_q.block_x, precinct_x1_q);
  assign next_y1 = next_edge(block_y1_q, grid_q.block_y, precinct_y1_q);

  assign row_end = block_x1_q == precinct_x1_q;
  assign precinct_end = row_end && block_y1_q == precinct_y1_q;
  assign band_end = precinct_end && precinct_x1_q == band_x1_q && precinct_y1_q == band_y1_q;

  // Rows needed in DRAM: every row of the block row, in subband rows
  assign query_tile = '{
          channel: '0,
          context_id: tile_q.context_id,
          tile_index: tile_q.tile_index
      };
  assign query_subband = {component_q, index_q};
  assign query_rows = RowCountW'(block_y1_q - band_y0_q);

  always_comb begin
    block = '{
        context_id: tile_q.context_id,
        tile_index: tile_q.tile_index,
        block_index: block_index_q,
        tile_last_block: 1'b0,
        component: component_q,
        resolution: resolution_q,
        band: band_q,
        width: BlockDimW'(block_x1_q - block_x0_q),
        height: BlockDimW'(block_y1_q - block_y0_q),
        block_32: tile_q.block_32,
        coef_base: tile_q.coef_base,
        coded_base: tile_q.coded_base
    };
  end

  assign block_ready = state_q == WALK_BLOCK && (rows_ok || spilled_q);
  // A subband's last block goes to the pending register, which is empty here
  assign take_block  = block_ready && (band_end || emit_ok);

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= WALK_IDLE;
      pending_valid_q <= 1'b0;
      spilled_q       <= 1'b0;
      component_q     <= '0;
      resolution_q    <= '0;
      band_q          <= BAND_LL;
      index_q         <= '0;
      block_index_q   <= '0;
    end else begin
      if (spilled_valid && spilled_tile.context_id == tile_q.context_id &&
          spilled_tile.tile_index == tile_q.tile_index && state_q != WALK_IDLE) begin
        spilled_q <= 1'b1;
      end

      case (state_q)
        WALK_IDLE: begin
          if (pop) begin
            state_q       <= WALK_SUM;
            spilled_q     <= spilled_now[0];
            component_q   <= '0;
            resolution_q  <= '0;
            band_q        <= BAND_LL;
            index_q       <= '0;
            block_index_q <= '0;
          end
        end
        WALK_SUM:      state_q <= WALK_SHIFT;
        WALK_SHIFT:    state_q <= WALK_GRID;
        WALK_GRID: begin
          if (band_x1_q > band_x0_q && band_y1_q > band_y0_q) begin
            state_q <= WALK_PRECINCT;
          end else if (walk_last) begin
            state_q <= WALK_END;
          end else begin
            state_q <= WALK_SUM;
          end
          if (!(band_x1_q > band_x0_q && band_y1_q > band_y0_q) && !walk_last) begin
            if (component_last) begin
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
        WALK_PRECINCT: state_q <= pending_valid_q ? WALK_FLUSH : WALK_SETTLE;
        WALK_FLUSH: begin
          if (emit_ok) begin
            pending_valid_q <= 1'b0;
            state_q         <= WALK_SETTLE;
          end
        end
        WALK_SETTLE:   state_q <= WALK_BLOCK;
        WALK_BLOCK: begin
          if (take_block) begin
            block_index_q <= block_index_q + 1'b1;
            if (band_end) begin
              pending_valid_q <= 1'b1;
              if (walk_last) begin
                state_q <= WALK_END;
              end else begin
                state_q <= WALK_SUM;
                if (component_last) begin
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
            end else if (precinct_end) begin
              state_q <= WALK_PRECINCT;
            end else if (row_end) begin
              state_q <= WALK_SETTLE;
            end
          end
        end
        WALK_END: begin
          if (emit_ok || !pending_valid_q) begin
            pending_valid_q <= 1'b0;
            state_q         <= WALK_IDLE;
          end
        end
        default:       state_q <= WALK_IDLE;
      endcase
    end
  end

  // Tile and block registers
  always_ff @(posedge clk) begin
    if (pop) begin
      tile_q <= queue_q[0];
      chroma_x0_q <= queue_q[0].format == FORMAT_YUV422 ?
          CoordW'((SumW'(queue_q[0].x0) + 1'b1) >> 1) : queue_q[0].x0;
      chroma_x1_q <= queue_q[0].format == FORMAT_YUV422 ?
          CoordW'((SumW'(queue_q[0].x1) + 1'b1) >> 1) : queue_q[0].x1;
    end

    // Precincts in raster order within the subband
    if (state_q == WALK_GRID) begin
      precinct_x0_q <= band_x0_q;
      precinct_x1_q <= first_precinct_x1;
      precinct_y0_q <= band_y0_q;
      precinct_y1_q <= first_precinct_y1;
    end else if (take_block && precinct_end && !band_end) begin
      if (precinct_x1_q == band_x1_q) begin
        precinct_x0_q <= band_x0_q;
        precinct_x1_q <= first_precinct_x1;
        precinct_y0_q <= precinct_y1_q;
        precinct_y1_q <= next_precinct_y1;
      end else begin
        precinct_x0_q <= precinct_x1_q;
        precinct_x1_q <= next_precinct_x1;
      end
    end

    // Blocks in raster order within the precinct
    if (state_q == WALK_PRECINCT) begin
      block_x0_q <= precinct_x0_q;
      block_x1_q <= first_x1;
      block_y0_q <= precinct_y0_q;
      block_y1_q <= first_y1;
    end else if (take_block && !precinct_end) begin
      if (row_end) begin
        block_x0_q <= precinct_x0_q;
        block_x1_q <= first_x1;
        block_y0_q <= block_y1_q;
        block_y1_q <= next_y1;
      end else begin
        block_x0_q <= block_x1_q;
        block_x1_q <= next_x1;
      end
    end

    if (take_block && band_end) pending_q <= block;
  end

  // Blocks out
  always_comb begin
    found_valid = 1'b0;
    found       = block;
    if (state_q == WALK_FLUSH || (state_q == WALK_END && pending_valid_q)) begin
      found_valid           = emit_ok;
      found                 = pending_q;
      found.tile_last_block = state_q == WALK_END;
    end else if (take_block && !band_end) begin
      found_valid = 1'b1;
    end
  end

endmodule
