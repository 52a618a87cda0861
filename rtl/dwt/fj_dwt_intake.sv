// Tile intake of the wavelet transform. We take one tile command, work out
// the bounds of every tile-component at the input of every level over three
// register stages, and then hand one descriptor to each level the tile uses
// (or to the zero-level path), a route bit to the sample router and the
// command itself to the output merge, all in the same cycle.
module fj_dwt_intake
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  tile_cmd_t                   cmd,
    output logic        [MaxLevels-1:0] level_valid,
    input  logic        [MaxLevels-1:0] level_ready,
    output level_desc_t                 level_desc  [MaxLevels],
    output logic                        bypass_valid,
    input  logic                        bypass_ready,
    output level_desc_t                 bypass_desc,
    output logic                        route_valid,
    input  logic                        route_ready,
    output logic                        route_bypass,
    output logic                        merge_valid,
    input  logic                        merge_ready,
    output merge_tile_t                 merge_tile
);

  localparam int unsigned NumShifts = MaxLevels + 1;
  localparam int unsigned BoundW = CoordW + 1;

  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_BOUNDS,
    INTAKE_SIZES,
    INTAKE_DERIVE,
    INTAKE_PUSH
  } intake_state_e;

  typedef logic [BoundW-1:0] bound_t;

  intake_state_e                 state_q;
  tile_cmd_t                     cmd_q;
  logic          [   LevelW-1:0] levels_q;
  bound_t                        x0_q       [NumShifts];
  bound_t                        x1_q       [NumShifts];
  bound_t                        y0_q       [NumShifts];
  bound_t                        y1_q       [NumShifts];
  comp_geom_t                    geom_q     [MaxLevels] [NumComponents];
  logic          [MaxLevels-1:0] level_used;
  logic                          push_ready;
  logic                          push;

  // Command register
  assign cmd_ready = rst_n && state_q == INTAKE_IDLE;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_q    <= cmd;
      levels_q <= cmd.cfg.levels > LevelW'(MaxLevels) ? LevelW'(MaxLevels) : cmd.cfg.levels;
    end
  end

  // Bounds at every shift, ceil(a / 2^k)
  always_ff @(posedge clk) begin
    if (state_q == INTAKE_BOUNDS) begin
      for (int k = 0; k < NumShifts; k++) begin
        x0_q[k] <= (BoundW'(cmd_q.x0) + BoundW'((1 << k) - 1)) >> k;
        x1_q[k] <= (BoundW'(cmd_q.x1) + BoundW'((1 << k) - 1)) >> k;
        y0_q[k] <= (BoundW'(cmd_q.y0) + BoundW'((1 << k) - 1)) >> k;
        y1_q[k] <= (BoundW'(cmd_q.y1) + BoundW'((1 << k) - 1)) >> k;
      end
    end
  end

  // Sizes per level and component. Chroma of 4:2:2 sits one shift further
  // along x because of its XRsiz of 2.
  always_ff @(posedge clk) begin
    if (state_q == INTAKE_SIZES) begin
      for (int l = 0; l < MaxLevels; l++) begin
        for (int c = 0; c < NumComponents; c++) begin
          automatic logic   chroma = cmd_q.cfg.format == FORMAT_YUV422 && c > 0;
          automatic logic   present = cmd_q.cfg.format != FORMAT_MONO || c == 0;
          automatic bound_t x0 = chroma ? x0_q[l+1] : x0_q[l];
          automatic bound_t x1 = chroma ? x1_q[l+1] : x1_q[l];
          geom_q[l][c].width          <= present ? TileWidthW'(x1 - x0) : '0;
          geom_q[l][c].height         <= present ? TileHeightW'(y1_q[l] - y0_q[l]) : '0;
          geom_q[l][c].x_odd          <= x0[0];
          geom_q[l][c].y_odd          <= y0_q[l][0];
          geom_q[l][c].low_rows       <= present ? TileHeightW'(y1_q[l+1] - y0_q[l+1]) : '0;
          geom_q[l][c].high_rows      <= '0;
          geom_q[l][c].last_word      <= '0;
          geom_q[l][c].last_word_fill <= '0;
        end
      end
    end else if (state_q == INTAKE_DERIVE) begin
      for (int l = 0; l < MaxLevels; l++) begin
        for (int c = 0; c < NumComponents; c++) begin
          automatic logic [TileWidthW-1:0] width_less = geom_q[l][c].width - 1'b1;
          geom_q[l][c].high_rows      <= geom_q[l][c].height - geom_q[l][c].low_rows;
          geom_q[l][c].last_word      <= WordIndexW'(width_less >> 2);
          geom_q[l][c].last_word_fill <= width_less[1:0];
        end
      end
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= INTAKE_IDLE;
    end else begin
      case (state_q)
        INTAKE_IDLE:   if (cmd_valid) state_q <= INTAKE_BOUNDS;
        INTAKE_BOUNDS: state_q <= INTAKE_SIZES;
        INTAKE_SIZES:  state_q <= INTAKE_DERIVE;
        INTAKE_DERIVE: state_q <= INTAKE_PUSH;
        INTAKE_PUSH:   if (push) state_q <= INTAKE_IDLE;
        default:       state_q <= INTAKE_IDLE;
      endcase
    end
  end

  // Descriptors
  always_comb begin
    for (int l = 0; l < MaxLevels; l++) begin
      level_used[l] = LevelW'(l) < levels_q;
      for (int c = 0; c < NumComponents; c++) level_desc[l].comp[c] = geom_q[l][c];
      level_desc[l].last_component = cmd_q.cfg.format == FORMAT_MONO ? ComponentW'(0) :
          ComponentW'(NumComponents - 1);
      level_desc[l].filter = cmd_q.cfg.filter;
      level_desc[l].deepest = LevelW'(l + 1) == levels_q;
      level_desc[l].resolution = levels_q - LevelW'(l);
    end
    bypass_desc            = level_desc[0];
    bypass_desc.deepest    = 1'b1;
    bypass_desc.resolution = '0;
  end

  // Push to every user at once
  assign push_ready = &(level_ready | ~level_used) && (bypass_ready || levels_q != '0) &&
      route_ready && merge_ready;
  assign push = state_q == INTAKE_PUSH && push_ready;

  assign level_valid = push ? level_used : '0;
  assign bypass_valid = push && levels_q == '0;
  assign route_valid = push;
  assign route_bypass = levels_q == '0;
  assign merge_valid = push;
  assign merge_tile.cmd = cmd_q;
  assign merge_tile.levels = levels_q;

endmodule
