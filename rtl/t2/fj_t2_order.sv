// Packet order of one tile. At tile start we walk the 18 (resolution,
// component) pairs and keep each one's precinct grid (Annex B.6). Packets are
// then taken phase by phase, a phase being a layer (LRCP), a resolution and
// layer (RLCP), a resolution (RPCL), a component (CPRL) or the whole tile
// (PCRL). Each pair gives its precincts in raster order, so a phase is a merge
// of those runs: the layer-first orders drain the pairs one after the other,
// and the position orders scan the pairs' next precincts for the lowest
// reference-grid position of Annex B.12, one pair per cycle.
module fj_t2_order
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile settings, held from start until the last request
    input logic                       start,
    input logic    [ CoordW-1:0]      x0,
    input logic    [ CoordW-1:0]      y0,
    input logic    [ CoordW-1:0]      x1,
    input logic    [ CoordW-1:0]      y1,
    input format_e                    format,
    input logic    [ LevelW-1:0]      levels,
    input logic    [ LayerW-1:0]      last_layer,
    input logic    [        2:0]      order,
    input logic                       tile_parts,
    input logic    [MaxLevels:0][7:0] precincts,

    // Grids of the tile, valid from setup_done
    output logic                               setup_done,
    output logic           [              7:0] part_count,
    output component_box_t [NumComponents-1:0] boxes,

    // Packets, once run is given
    input  logic              run,
    output logic              request_valid,
    input  logic              request_ready,
    output precinct_request_t request,
    output logic              finished
);

  localparam int unsigned NumStreams = NumComponents * (MaxLevels + 1);
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned GeoW = CoordW + 4;
  localparam int unsigned RawW = CoordW + 22;
  localparam int unsigned KeyW = 2 * VisitW + ComponentW;

  // A pair's index in the stream arrays, with its resolution and component
  typedef struct packed {
    logic [StreamW-1:0]    index;
    logic [LevelW-1:0]     resolution;
    logic [ComponentW-1:0] component;
  } stream_t;

  typedef enum logic [3:0] {
    S_IDLE    = 4'd0,
    S_SUM     = 4'd1,
    S_SHIFT   = 4'd2,
    S_GRID    = 4'd3,
    S_STORE   = 4'd4,
    S_COUNT   = 4'd5,
    S_READY   = 4'd6,
    S_PHASE   = 4'd7,
    S_SCAN    = 4'd8,
    S_LOAD    = 4'd9,
    S_EMIT    = 4'd10,
    S_ADVANCE = 4'd11,
    S_DONE    = 4'd12
  } order_state_e;

  order_state_e                                state_q;
  logic                                        positional;

  // Setup walk
  logic           [ComponentW-1:0]             component_q;
  logic           [    LevelW-1:0]             resolution_q;
  logic           [   StreamW-1:0]             stream_q;
  logic                                        walk_last;
  logic           [ComponentW-1:0]             last_component;
  logic           [    LevelW-1:0]             reduce;
  logic           [ 2**LevelW-1:0][       7:0] precinct_table;
  logic           [           3:0]             ppx;
  logic           [           3:0]             ppy;
  component_box_t                              box;
  logic           [      GeoW-1:0]             sum_x0_q;
  logic           [      GeoW-1:0]             sum_y0_q;
  logic           [      GeoW-1:0]             sum_x1_q;
  logic           [      GeoW-1:0]             sum_y1_q;
  logic           [    LevelW-1:0]             reduce_q;
  logic           [           3:0]             ppx_q;
  logic           [           3:0]             ppy_q;
  logic           [      GeoW-1:0]             trx0_q;
  logic           [      GeoW-1:0]             try0_q;
  logic           [      GeoW-1:0]             trx1_q;
  logic           [      GeoW-1:0]             try1_q;
  logic           [      GeoW-1:0]             grid_x1;
  logic           [      GeoW-1:0]             grid_y1;
  logic           [    CoordW-1:0]             px0_q;
  logic           [    CoordW-1:0]             py0_q;
  logic           [      GeoW-1:0]             px1_q;
  logic           [      GeoW-1:0]             py1_q;
  logic                                        filled_q;

  // Precinct grids of the pairs, index resolution * 3 + component
  logic           [NumStreams-1:0]             used_q;
  logic           [NumStreams-1:0][CoordW-1:0] grid_x0_q;
  logic           [NumStreams-1:0][CoordW-1:0] grid_y0_q;
  logic           [NumStreams-1:0][CoordW-1:0] wide_q;
  logic           [NumStreams-1:0][CoordW-1:0] high_q;
  logic           [NumStreams-1:0][       4:0] shift_x_q;
  logic           [NumStreams-1:0][       4:0] shift_y_q;
  logic           [NumStreams-1:0][CoordW-1:0] kx_q;
  logic           [NumStreams-1:0][CoordW-1:0] ky_q;

  // Phases
  logic           [    LevelW-1:0]             outer_q;
  logic           [    LayerW-1:0]             inner_q;
  logic           [    LevelW-1:0]             outer_limit;
  logic           [    LayerW-1:0]             inner_limit;
  logic                                        phase_last;
  logic           [NumStreams-1:0]             phase_mask;
  logic           [    LayerW-1:0]             phase_layer;
  logic           [NumStreams-1:0]             live_q;
  logic           [NumStreams-1:0]             remaining_q;

  // Scan: pick, position, compare
  stream_t                                     lowest_live;
  stream_t                                     lowest_remaining;
  logic                                        scan_a_q;
  stream_t                                     stream_a_q;
  logic           [      RawW-1:0]             raw_x_q;
  logic           [      RawW-1:0]             raw_y_q;
  logic                                        scan_b_q;
  stream_t                                     stream_b_q;
  logic           [      KeyW-1:0]             key_b_q;
  logic                                        best_valid_q;
  logic           [      KeyW-1:0]             best_key_q;
  stream_t                                     pick_q;
  logic                                        scan_over;

  // Requests
  logic           [ComponentW-1:0]             pick_component_q;
  logic           [    LevelW-1:0]             pick_resolution_q;
  logic           [    CoordW-1:0]             pick_x_q;
  logic           [    CoordW-1:0]             pick_y_q;
  logic           [    LayerW-1:0]             layer_q;
  logic                                        emitted_q;
  logic           [    LevelW-1:0]             last_key_q;
  logic           [    LevelW-1:0]             part_key;
  logic                                        request_fire;
  logic                                        stream_end;
  logic                                        row_end;
  logic           [NumStreams-1:0]             live_next;

  // Index clamp, so that an index the design never uses cannot read past the arrays
  function automatic logic [StreamW-1:0] stream_index(input logic [StreamW-1:0] stream);
    stream_index = stream > StreamW'(NumStreams - 1) ? StreamW'(NumStreams - 1) : stream;
  endfunction

  assign positional = order >= 3'd2;
  assign last_component = format == FORMAT_MONO ? '0 : ComponentW'(NumComponents - 1);
  assign request_fire = request_valid && request_ready;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else if (start) begin
      state_q <= S_SUM;
    end else begin
      case (state_q)
        S_SUM:          state_q <= S_SHIFT;
        S_SHIFT:        state_q <= S_GRID;
        S_GRID:         state_q <= S_STORE;
        S_STORE:        state_q <= walk_last ? S_COUNT : S_SUM;
        S_COUNT:        state_q <= S_READY;
        S_READY:        if (run) state_q <= S_PHASE;
        S_PHASE: begin
          if ((phase_mask & used_q) != '0) state_q <= S_SCAN;
          else if (phase_last) state_q <= S_DONE;
        end
        S_SCAN:         if (!positional || scan_over) state_q <= S_LOAD;
        S_LOAD:         state_q <= S_EMIT;
        S_EMIT: begin
          if (request_fire && (!positional || layer_q == last_layer)) state_q <= S_ADVANCE;
        end
        S_ADVANCE: begin
          if (live_next != '0) state_q <= S_SCAN;
          else if (phase_last) state_q <= S_DONE;
          else state_q <= S_PHASE;
        end
        S_IDLE, S_DONE: ;
        default:        state_q <= S_IDLE;
      endcase
    end
  end

  assign setup_done = state_q == S_COUNT;
  assign finished = state_q == S_DONE;

  // -------------------------------------------------------------------------
  // Setup walk over resolution, then component

  assign walk_last = resolution_q == LevelW'(MaxLevels) && component_q == ComponentW'(NumComponents - 1);
  assign stream_q = StreamW'(resolution_q) * StreamW'(NumComponents) + StreamW'(component_q);
  assign precinct_table = {{(2 ** LevelW - MaxLevels - 1) * 8{1'b1}}, precincts};
  assign ppx = precinct_table[resolution_q][3:0];
  assign ppy = precinct_table[resolution_q][7:4];
  assign reduce = levels - resolution_q;

  always_ff @(posedge clk) begin
    if (start) begin
      component_q  <= '0;
      resolution_q <= '0;
    end else if (state_q == S_STORE) begin
      if (component_q == ComponentW'(NumComponents - 1)) begin
        component_q  <= '0;
        resolution_q <= resolution_q + 1'b1;
      end else begin
        component_q <= component_q + 1'b1;
      end
    end
  end

  // Tile-component rectangle; 4:2:2 chroma sits on a grid of half the width
  always_comb begin
    box.narrow = component_q != '0 && format == FORMAT_YUV422;
    if (box.narrow) begin
      box.x0 = CoordW'((GeoW'(x0) + 1'b1) >> 1);
      box.x1 = CoordW'((GeoW'(x1) + 1'b1) >> 1);
    end else begin
      box.x0 = x0;
      box.x1 = x1;
    end
    box.y0 = y0;
    box.y1 = y1;
  end

  always_ff @(posedge clk) begin
    if (state_q == S_SUM && resolution_q == '0) boxes[component_q] <= box;
  end

  // Resolution rectangle ceil(tc / 2^(NL - r)), then the precinct grid
  always_ff @(posedge clk) begin
    if (state_q == S_SUM) begin
      reduce_q <= reduce;
      ppx_q    <= ppx;
      ppy_q    <= ppy;
      sum_x0_q <= GeoW'(box.x0) + (GeoW'(1) << reduce) - 1'b1;
      sum_y0_q <= GeoW'(box.y0) + (GeoW'(1) << reduce) - 1'b1;
      sum_x1_q <= GeoW'(box.x1) + (GeoW'(1) << reduce) - 1'b1;
      sum_y1_q <= GeoW'(box.y1) + (GeoW'(1) << reduce) - 1'b1;
    end
    if (state_q == S_SHIFT) begin
      trx0_q <= sum_x0_q >> reduce_q;
      try0_q <= sum_y0_q >> reduce_q;
      trx1_q <= sum_x1_q >> reduce_q;
      try1_q <= sum_y1_q >> reduce_q;
    end
  end

  assign grid_x1 = (trx1_q + (GeoW'(1) << ppx_q) - 1'b1) >> ppx_q;
  assign grid_y1 = (try1_q + (GeoW'(1) << ppy_q) - 1'b1) >> ppy_q;

  always_ff @(posedge clk) begin
    if (state_q == S_GRID) begin
      px0_q <= CoordW'(trx0_q >> ppx_q);
      py0_q <= CoordW'(try0_q >> ppy_q);
      px1_q <= grid_x1;
      py1_q <= grid_y1;
      filled_q <= trx0_q < trx1_q && try0_q < try1_q && component_q <= last_component &&
          resolution_q <= levels;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      used_q <= '0;
    end else if (state_q == S_STORE) begin
      used_q[stream_q] <= filled_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_STORE) begin
      grid_x0_q[stream_q] <= px0_q;
      grid_y0_q[stream_q] <= py0_q;
      wide_q[stream_q]    <= CoordW'(px1_q - GeoW'(px0_q));
      high_q[stream_q]    <= CoordW'(py1_q - GeoW'(py0_q));
      shift_x_q[stream_q] <= 5'(ppx_q) + 5'(reduce_q) + 5'(box.narrow);
      shift_y_q[stream_q] <= 5'(ppy_q) + 5'(reduce_q);
    end
  end

  // Tile-parts: one per value of the order's first index that has a packet
  logic [      MaxLevels:0] resolution_any;
  logic [NumComponents-1:0] component_any;
  logic [              3:0] resolution_parts;
  logic [              3:0] component_parts;

  always_comb begin
    resolution_any   = '0;
    component_any    = '0;
    resolution_parts = '0;
    component_parts  = '0;
    for (int r = 0; r <= MaxLevels; r++) begin
      for (int c = 0; c < NumComponents; c++) begin
        if (used_q[r*NumComponents+c]) begin
          resolution_any[r] = 1'b1;
          component_any[c]  = 1'b1;
        end
      end
    end
    for (int r = 0; r <= MaxLevels; r++) resolution_parts += 4'(resolution_any[r]);
    for (int c = 0; c < NumComponents; c++) component_parts += 4'(component_any[c]);
  end

  always_ff @(posedge clk) begin
    if (state_q == S_COUNT) begin
      if (!tile_parts || order == 3'd3) part_count <= 8'd1;
      else if (order == 3'd0) part_count <= 8'(last_layer) + 8'd1;
      else if (order == 3'd4) part_count <= 8'(component_parts);
      else part_count <= 8'(resolution_parts);
    end
  end

  // -------------------------------------------------------------------------
  // Phases

  always_comb begin
    case (order)
      3'd0: begin
        outer_limit = LevelW'(last_layer);
        inner_limit = '0;
      end
      3'd1: begin
        outer_limit = levels;
        inner_limit = last_layer;
      end
      3'd2: begin
        outer_limit = levels;
        inner_limit = '0;
      end
      3'd4: begin
        outer_limit = LevelW'(last_component);
        inner_limit = '0;
      end
      default: begin
        outer_limit = '0;
        inner_limit = '0;
      end
    endcase
    phase_last  = outer_q == outer_limit && inner_q == inner_limit;
    phase_layer = order == 3'd0 ? LayerW'(outer_q) : inner_q;
    for (int r = 0; r <= MaxLevels; r++) begin
      for (int c = 0; c < NumComponents; c++) begin
        case (order)
          3'd1, 3'd2: phase_mask[r*NumComponents+c] = LevelW'(r) == outer_q;
          3'd4:       phase_mask[r*NumComponents+c] = LevelW'(c) == outer_q;
          default:    phase_mask[r*NumComponents+c] = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_READY) begin
      outer_q <= '0;
      inner_q <= '0;
    end else if ((state_q == S_PHASE && (phase_mask & used_q) == '0) ||
                 (state_q == S_ADVANCE && live_next == '0)) begin
      if (inner_q != inner_limit) begin
        inner_q <= inner_q + 1'b1;
      end else begin
        inner_q <= '0;
        outer_q <= outer_q + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Streams: every phase starts each pair at its first precinct

  assign stream_end = kx_q[stream_index(pick_q.index)] == wide_q[stream_index(pick_q.index)] - 1'b1;
  assign row_end = ky_q[stream_index(pick_q.index)] == high_q[stream_index(pick_q.index)] - 1'b1;

  always_comb begin
    live_next = live_q;
    if (stream_end && row_end) live_next[stream_index(pick_q.index)] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (state_q == S_PHASE) begin
      live_q <= phase_mask & used_q;
      kx_q   <= '0;
      ky_q   <= '0;
    end else if (state_q == S_ADVANCE) begin
      live_q <= live_next;
      if (!stream_end) begin
        kx_q[stream_index(pick_q.index)] <= kx_q[stream_index(pick_q.index)] + 1'b1;
      end else begin
        kx_q[stream_index(pick_q.index)] <= '0;
        ky_q[stream_index(pick_q.index)] <= ky_q[stream_index(pick_q.index)] + 1'b1;
      end
    end
  end

  // Lowest set bits
  always_comb begin
    lowest_live      = '0;
    lowest_remaining = '0;
    for (int r = MaxLevels; r >= 0; r--) begin
      for (int c = NumComponents - 1; c >= 0; c--) begin
        if (live_q[r*NumComponents+c]) begin
          lowest_live = '{StreamW'(r * NumComponents + c), LevelW'(r), ComponentW'(c)};
        end
        if (remaining_q[r*NumComponents+c]) begin
          lowest_remaining = '{StreamW'(r * NumComponents + c), LevelW'(r), ComponentW'(c)};
        end
      end
    end
  end

  // Scan, three stages: the pair's next precinct on the reference grid, its
  // clamp to the tile origin, and the compare with the best so far. Equal
  // positions go to the lower component, then to the earlier pair.
  assign scan_over = remaining_q == '0 && !scan_a_q && !scan_b_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q  <= '0;
      scan_a_q     <= 1'b0;
      scan_b_q     <= 1'b0;
      best_valid_q <= 1'b0;
    end else begin
      scan_a_q <= state_q == S_SCAN && positional && remaining_q != '0;
      scan_b_q <= scan_a_q;
      if (state_q == S_PHASE) begin
        remaining_q <= phase_mask & used_q;
      end else if (state_q == S_ADVANCE) begin
        remaining_q <= live_next;
      end else if (state_q == S_SCAN && remaining_q != '0) begin
        remaining_q[lowest_remaining.index] <= 1'b0;
      end
      if (state_q == S_EMIT) begin
        best_valid_q <= 1'b0;
      end else if (scan_b_q && (!best_valid_q || key_b_q < best_key_q)) begin
        best_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    stream_a_q <= lowest_remaining;
    raw_x_q <= (RawW'(grid_x0_q[stream_index(
        lowest_remaining.index
    )]) + RawW'(kx_q[stream_index(
        lowest_remaining.index
    )])) << shift_x_q[stream_index(
        lowest_remaining.index
    )];
    raw_y_q <= (RawW'(grid_y0_q[stream_index(
        lowest_remaining.index
    )]) + RawW'(ky_q[stream_index(
        lowest_remaining.index
    )])) << shift_y_q[stream_index(
        lowest_remaining.index
    )];
  end

  always_ff @(posedge clk) begin
    logic [VisitW-1:0] visit_x;
    logic [VisitW-1:0] visit_y;
    visit_x = raw_x_q[RawW-1:VisitW] != '0 ? '1 : VisitW'(raw_x_q);
    visit_y = raw_y_q[RawW-1:VisitW] != '0 ? '1 : VisitW'(raw_y_q);
    if (visit_x < VisitW'(x0)) visit_x = VisitW'(x0);
    if (visit_y < VisitW'(y0)) visit_y = VisitW'(y0);
    stream_b_q <= stream_a_q;
    key_b_q    <= {visit_y, visit_x, stream_a_q.component};
  end

  always_ff @(posedge clk) begin
    if (state_q == S_SCAN && !positional) begin
      pick_q <= lowest_live;
    end else if (scan_b_q && (!best_valid_q || key_b_q < best_key_q)) begin
      pick_q     <= stream_b_q;
      best_key_q <= key_b_q;
    end
  end

  // -------------------------------------------------------------------------
  // Requests: one layer in the layer-first orders, every layer otherwise

  always_ff @(posedge clk) begin
    if (state_q == S_SCAN) begin
      layer_q <= '0;
    end else if (request_fire) begin
      layer_q <= layer_q + 1'b1;
    end
  end

  // The picked precinct is registered before its requests go out
  always_ff @(posedge clk) begin
    if (state_q == S_LOAD) begin
      pick_component_q  <= pick_q.component;
      pick_resolution_q <= pick_q.resolution;
      pick_x_q          <= grid_x0_q[stream_index(pick_q.index)] + kx_q[stream_index(pick_q.index)];
      pick_y_q          <= grid_y0_q[stream_index(pick_q.index)] + ky_q[stream_index(pick_q.index)];
    end
  end

  always_comb begin
    case (order)
      3'd0:       part_key = LevelW'(phase_layer);
      3'd1, 3'd2: part_key = pick_resolution_q;
      3'd4:       part_key = LevelW'(pick_component_q);
      default:    part_key = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      emitted_q <= 1'b0;
    end else if (request_fire) begin
      emitted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) last_key_q <= part_key;
  end

  assign request_valid = rst_n && state_q == S_EMIT;

  always_comb begin
    request            = '0;
    request.component  = pick_component_q;
    request.resolution = pick_resolution_q;
    request.px         = pick_x_q;
    request.py         = pick_y_q;
    request.layer      = positional ? layer_q : phase_layer;
    request.part_start = tile_parts && emitted_q && part_key != last_key_q;
  end

endmodule
