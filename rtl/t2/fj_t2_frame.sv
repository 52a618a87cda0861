// Frame and tile sequencing. A decided frame is announced, its geometry read
// from the frame context, and its tiles walked in raster order. For each tile
// we count the subbands' blocks and lay out the precinct grids, wait until the
// tile's kept counts are all in, and then list its packets in the progression
// order with the block grids of their precinct bands, opening a tile-part
// wherever the order asks for one.
module fj_t2_frame
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // decided frames
    input  logic                               decided_valid,
    output logic                               decided_ready,
    input  frame_decision_t                    decided,
    // frame context
    output logic                               ctx_req_valid,
    input  logic                               ctx_req_ready,
    output channel_t                           ctx_req_channel,
    output context_t                           ctx_req_context,
    output logic            [ContextWordW-1:0] ctx_req_word,
    input  logic                               ctx_rsp_valid,
    input  logic            [ContextDataW-1:0] ctx_rsp_data,
    // kept counts of the next tile
    input  logic            [             1:0] keep_full,
    input  logic            [             1:0] keep_release,
    // work, to the header path and, for packets and tile ends, the body path
    output logic                               item_valid,
    output logic                               item_to_body,
    input  logic                               item_ready,
    output item_t                              item,
    // frame state
    input  logic                               frame_end,
    output logic                               frame_active,
    output frame_ref_t                         frame
);

  localparam int unsigned GridW = CoordW + 1;

  typedef enum logic [3:0] {
    F_IDLE       = 4'd0,
    F_START      = 4'd1,
    F_READ       = 4'd2,
    F_GRID       = 4'd3,
    F_TILE       = 4'd4,
    F_GEOMETRY   = 4'd5,
    F_KEEP       = 4'd6,
    F_TILE_START = 4'd7,
    F_PACKETS    = 4'd8,
    F_TILE_END   = 4'd9,
    F_END        = 4'd10,
    F_WAIT       = 4'd11
  } frame_state_e;

  frame_state_e                          state_q;
  // The tile count follows from the geometry
  // verilator lint_off UNUSEDSIGNAL
  frame_decision_t                       decided_q;
  // verilator lint_on UNUSEDSIGNAL
  logic              [              2:0] issue_q;
  logic              [              2:0] receive_q;
  // Depth, colour transform and filter are not used here
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                       geometry_q;
  // verilator lint_on UNUSEDSIGNAL

  // Tile walk
  logic              [        GridW-1:0] image_x0;
  logic              [        GridW-1:0] image_y0;
  logic              [        GridW-1:0] image_x1;
  logic              [        GridW-1:0] image_y1;
  logic              [        GridW-1:0] column_q;
  logic              [        GridW-1:0] row_q;
  logic              [        GridW-1:0] column_end;
  logic              [        GridW-1:0] row_end;
  logic              [       CoordW-1:0] tx0_q;
  logic              [       CoordW-1:0] ty0_q;
  logic              [       CoordW-1:0] tx1_q;
  logic              [       CoordW-1:0] ty1_q;
  logic                                  column_last_q;
  logic                                  row_last_q;
  logic              [   TileIndexW-1:0] tile_index_q;
  addr_t                                 tile_base_q;
  logic                                  keep_select_q;
  logic              [              1:0] keep_busy_q;
  addr_t                                 tile_area_q;

  // Tile geometry and packet order
  logic                                  geometry_start;
  logic                                  geometry_done;
  logic                                  geometry_done_q;
  logic                                  order_done_q;
  block_t            [NumSubbandIds-1:0] firsts;
  logic              [     TileBlockW:0] tile_blocks;
  logic              [     TileBlockW:0] tile_blocks_q;
  logic                                  order_setup_done;
  logic              [              7:0] part_count;
  component_box_t    [NumComponents-1:0] boxes;
  logic                                  order_run;
  logic                                  request_valid;
  logic                                  request_ready;
  precinct_request_t                     request;
  logic                                  order_finished;
  logic                                  grid_valid;
  logic                                  grid_ready;
  precinct_grid_t                        grid;
  logic                                  cell_busy;
  logic                                  part_sent_q;
  logic                                  packets_done;
  logic                                  item_fire;

  assign item_fire = item_valid && item_ready;

  // Frame control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= F_IDLE;
      issue_q   <= '0;
      receive_q <= '0;
    end else begin
      case (state_q)
        F_IDLE: if (decided_valid) state_q <= F_START;
        F_START: begin
          if (item_fire) begin
            state_q   <= decided_q.status == STATUS_OK ? F_READ : F_END;
            issue_q   <= '0;
            receive_q <= '0;
          end
        end
        F_READ: begin
          if (ctx_req_valid && ctx_req_ready) issue_q <= issue_q + 1'b1;
          if (ctx_rsp_valid) begin
            receive_q <= receive_q + 1'b1;
            if (receive_q == 3'(GeometryWords - 1)) state_q <= F_GRID;
          end
        end
        F_GRID: state_q <= F_TILE;
        F_TILE: state_q <= F_GEOMETRY;
        F_GEOMETRY: if (geometry_done_q && order_done_q) state_q <= F_KEEP;
        F_KEEP:
        if (keep_full[keep_select_q] && !keep_busy_q[keep_select_q]) state_q <= F_TILE_START;
        F_TILE_START: if (item_fire) state_q <= F_PACKETS;
        F_PACKETS: if (packets_done) state_q <= F_TILE_END;
        F_TILE_END: begin
          if (item_fire) state_q <= (column_last_q && row_last_q) ? F_END : F_TILE;
        end
        F_END: if (item_fire) state_q <= F_WAIT;
        F_WAIT: if (frame_end) state_q <= F_IDLE;
        default: state_q <= F_IDLE;
      endcase
    end
  end

  assign decided_ready = rst_n && state_q == F_IDLE;
  assign frame_active = state_q != F_IDLE;
  assign frame = '{channel: decided_q.channel, context_id: decided_q.context_id};

  always_ff @(posedge clk) begin
    if (decided_valid && decided_ready) decided_q <= decided;
  end

  // Frame geometry
  assign ctx_req_valid = state_q == F_READ && issue_q < 3'(GeometryWords);
  assign ctx_req_channel = decided_q.channel;
  assign ctx_req_context = decided_q.context_id;
  assign ctx_req_word = FcFormat + ContextWordW'(issue_q);

  always_ff @(posedge clk) begin
    if (state_q == F_READ && ctx_rsp_valid) begin
      geometry_q <= geometry_load(geometry_q, FcFormat + ContextWordW'(receive_q), ctx_rsp_data);
    end
  end

  // Tile grid, raster order
  assign image_x0 = GridW'(geometry_q.image_x);
  assign image_y0 = GridW'(geometry_q.image_y);
  assign image_x1 = image_x0 + GridW'(geometry_q.frame_width);
  assign image_y1 = image_y0 + GridW'(geometry_q.frame_height);
  assign column_end = column_q + GridW'(geometry_q.tile_width);
  assign row_end = row_q + GridW'(geometry_q.tile_height);

  always_ff @(posedge clk) begin
    if (state_q == F_GRID) begin
      column_q     <= GridW'(geometry_q.tile_x);
      row_q        <= GridW'(geometry_q.tile_y);
      tile_index_q <= '0;
      tile_base_q  <= decided_q.coded_base;
    end else if (state_q == F_TILE_END && item_fire) begin
      tile_index_q <= tile_index_q + 1'b1;
      tile_base_q  <= tile_base_q + tile_area_q;
      if (column_last_q) begin
        column_q <= GridW'(geometry_q.tile_x);
        row_q    <= row_end;
      end else begin
        column_q <= column_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == F_TILE) begin
      tx0_q         <= CoordW'(column_q > image_x0 ? column_q : image_x0);
      ty0_q         <= CoordW'(row_q > image_y0 ? row_q : image_y0);
      tx1_q         <= CoordW'(column_end >= image_x1 ? image_x1 : column_end);
      ty1_q         <= CoordW'(row_end >= image_y1 ? image_y1 : row_end);
      column_last_q <= column_end >= image_x1;
      row_last_q    <= row_end >= image_y1;
    end
  end

  // The kept counts of a tile sit in the buffer after the previous tile's.
  // A buffer stays busy from its tile's start until both paths release it,
  // because until then it is full with that tile and not yet with the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_select_q <= 1'b0;
      keep_busy_q   <= '0;
    end else begin
      if (state_q == F_TILE_END && item_fire) keep_select_q <= !keep_select_q;
      for (int b = 0; b < 2; b++) begin
        if (keep_release[b]) begin
          keep_busy_q[b] <= 1'b0;
        end else if (state_q == F_TILE_START && item_fire && keep_select_q == 1'(b)) begin
          keep_busy_q[b] <= 1'b1;
        end
      end
    end
  end

  // The tile's area is ready long before the tile ends, and keeps the base update to one add.
  // The block count is copied first, so the area's adders do not hang on the geometry's count.
  always_ff @(posedge clk) begin
    if (state_q == F_GEOMETRY) tile_blocks_q <= tile_blocks;
    if (state_q == F_KEEP) tile_area_q <= tile_bytes(tile_blocks_q, geometry_q.block_32);
  end

  assign geometry_start = state_q == F_TILE;

  always_ff @(posedge clk) begin
    if (!rst_n || geometry_start) begin
      geometry_done_q <= 1'b0;
      order_done_q    <= 1'b0;
    end else begin
      if (geometry_done) geometry_done_q <= 1'b1;
      if (order_setup_done) order_done_q <= 1'b1;
    end
  end

  fj_t2_geometry u_geometry (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (geometry_start),
      .x0       (tx0_q),
      .y0       (ty0_q),
      .x1       (tx1_q),
      .y1       (ty1_q),
      .format   (geometry_q.format),
      .levels   (geometry_q.levels),
      .block_32 (geometry_q.block_32),
      .precincts(geometry_q.precincts),
      .done     (geometry_done),
      .firsts   (firsts),
      .blocks   (tile_blocks)
  );

  // Packets
  assign order_run = state_q == F_TILE_START && item_fire;

  fj_t2_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (geometry_start),
      .x0           (tx0_q),
      .y0           (ty0_q),
      .x1           (tx1_q),
      .y1           (ty1_q),
      .format       (geometry_q.format),
      .levels       (geometry_q.levels),
      .last_layer   (geometry_q.last_layer),
      .order        (geometry_q.order),
      .tile_parts   (geometry_q.tile_parts),
      .precincts    (geometry_q.precincts),
      .setup_done   (order_setup_done),
      .part_count   (part_count),
      .boxes        (boxes),
      .run          (order_run),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .request      (request),
      .finished     (order_finished)
  );

  fj_t2_cell u_cell (
      .clk          (clk),
      .rst_n        (rst_n),
      .levels       (geometry_q.levels),
      .block_32     (geometry_q.block_32),
      .precincts    (geometry_q.precincts),
      .boxes        (boxes),
      .firsts       (firsts),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .request      (request),
      .grid_valid   (grid_valid),
      .grid_ready   (grid_ready),
      .grid         (grid),
      .busy         (cell_busy)
  );

  assign packets_done = order_finished && !cell_busy;

  // A packet that opens a tile-part goes out after its own PART_START item
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_sent_q <= 1'b0;
    end else if (state_q == F_PACKETS && item_fire) begin
      part_sent_q <= item.kind == ITEM_PART_START;
    end
  end

  assign grid_ready = state_q == F_PACKETS && item_ready && (!grid.part_start || part_sent_q);

  // Items
  always_comb begin
    item_valid = 1'b0;
    item_to_body = 1'b0;
    item = '0;
    item.channel = decided_q.channel;
    item.context_id = decided_q.context_id;
    item.tile_index = tile_index_q;
    item.status = decided_q.status;
    item.coder_overflow = decided_q.coder_overflow;
    item.clip = decided_q.clip;
    item.layer = grid.layer;
    item.last_layer = geometry_q.last_layer;
    item.keep_buffer = keep_select_q;
    item.tile_base = tile_base_q;
    item.band_count = grid.band_count;
    item.bands = grid.bands;
    item.part_count = part_count;
    case (state_q)
      F_START: begin
        item_valid      = 1'b1;
        item.kind       = ITEM_FRAME_START;
        item.tile_index = '0;
      end
      F_TILE_START: begin
        item_valid = 1'b1;
        item.kind  = ITEM_TILE_START;
      end
      F_PACKETS: begin
        item_valid = grid_valid;
        if (grid.part_start && !part_sent_q) begin
          item.kind = ITEM_PART_START;
        end else begin
          item_to_body = 1'b1;
          item.kind    = ITEM_PACKET;
        end
      end
      F_TILE_END: begin
        item_valid   = 1'b1;
        item_to_body = 1'b1;
        item.kind    = ITEM_TILE_END;
      end
      F_END: begin
        item_valid      = 1'b1;
        item.kind       = ITEM_FRAME_END;
        item.tile_index = '0;
      end
      default: ;
    endcase
  end

endmodule
