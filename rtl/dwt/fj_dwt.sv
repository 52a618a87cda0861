// Line-based 2-D wavelet transform. Five cascaded level engines each filter
// columns on the incoming lines and then rows of the result, at two samples a
// cycle, and hand their LL band to the next level. Each tile's descriptors
// are worked out once on intake and queued per level, and a tile-end token
// follows each tile down the cascade, so level 1 can go on to the next tile
// while the deeper levels drain. The merge puts the subbands of all levels
// onto one coefficient stream, one tile at a time. The filter and the level
// count come with each tile, so they can change from one tile to the next.
// A saturated 9/7 value travels to the merge with its tile's tokens and
// raises the sticky CLIP event of the tile's channel when the tile ends.
module fj_dwt
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          fj_stream_if.dst tile_in,
          fj_stream_if.dst sample_in,
          fj_stream_if.src tile_out,
          fj_stream_if.src coef_out,
          fj_event_if.src  event_out
);

  localparam int unsigned RouteDepth = 4;
  localparam int unsigned BypassDepth = 4;

  // Boundary registers
  logic                          cmd_valid;
  logic                          cmd_ready;
  tile_cmd_t                     cmd;
  logic                          beat_valid;
  logic                          beat_ready;
  sample_beat_t                  beat;
  logic                          merge_tile_out_valid;
  logic                          merge_tile_out_ready;
  tile_cmd_t                     merge_tile_out;
  logic                          merge_coef_valid;
  logic                          merge_coef_ready;
  coef_beat_t                    merge_coef;

  // Intake to its queues
  logic         [ MaxLevels-1:0] intake_level_valid;
  logic         [ MaxLevels-1:0] intake_level_ready;
  level_desc_t                   intake_level_desc    [ MaxLevels];
  logic                          intake_bypass_valid;
  logic                          intake_bypass_ready;
  level_desc_t                   intake_bypass_desc;
  logic                          intake_route_valid;
  logic                          intake_route_ready;
  logic                          intake_route_bypass;
  logic                          intake_merge_valid;
  logic                          intake_merge_ready;
  merge_tile_t                   intake_merge_tile;

  // Queue heads
  logic         [ MaxLevels-1:0] desc_valid;
  logic         [ MaxLevels-1:0] desc_ready;
  level_desc_t                   desc                 [ MaxLevels];
  logic                          bypass_desc_valid;
  logic                          bypass_desc_ready;
  level_desc_t                   bypass_desc;
  logic                          route_valid;
  logic                          route_ready;
  logic                          route_bypass;
  logic                          merge_tile_valid;
  logic                          merge_tile_ready;
  merge_tile_t                   merge_tile;

  // Cascade
  line_beat_t                    beat_line;
  logic         [ MaxLevels-1:0] level_in_valid;
  logic         [ MaxLevels-1:0] level_in_ready;
  line_beat_t                    level_in             [ MaxLevels];
  // The deepest level's LL stream is tied off inside it
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ MaxLevels-1:0] ll_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ MaxLevels-1:0] ll_ready;
  line_beat_t                    ll_data              [ MaxLevels];
  logic                          bypass_in_valid;
  logic                          bypass_in_ready;
  logic                          bypass_out_valid;
  logic                          bypass_out_ready;
  merge_entry_t                  bypass_out;
  // Saturated 9/7 values, counted by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ MaxLevels-1:0] level_clip;
  logic                          bypass_clip;
  logic                          clip;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          clip_valid;
  channel_t                      clip_channel;
  context_t                      clip_context;
  events_t                       clip_events;
  logic         [NumSources-1:0] source_valid;
  logic         [NumSources-1:0] source_ready;
  merge_entry_t                  source_data          [NumSources];

  // ---------------------------------------------------------------------
  // Unit boundary

  fj_skid #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tile_in.valid),
      .in_ready (tile_in.ready),
      .in_data  (tile_in.data),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd)
  );

  fj_skid #(
      .WIDTH($bits(sample_beat_t))
  ) u_sample_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sample_in.valid),
      .in_ready (sample_in.ready),
      .in_data  (sample_in.data),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  fj_skid #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_tile_out_valid),
      .in_ready (merge_tile_out_ready),
      .in_data  (merge_tile_out),
      .out_valid(tile_out.valid),
      .out_ready(tile_out.ready),
      .out_data (tile_out.data)
  );

  fj_skid #(
      .WIDTH($bits(coef_beat_t))
  ) u_coef_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_coef_valid),
      .in_ready (merge_coef_ready),
      .in_data  (merge_coef),
      .out_valid(coef_out.valid),
      .out_ready(coef_out.ready),
      .out_data (coef_out.data)
  );

  // ---------------------------------------------------------------------
  // Intake and its queues

  fj_dwt_intake u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .level_valid (intake_level_valid),
      .level_ready (intake_level_ready),
      .level_desc  (intake_level_desc),
      .bypass_valid(intake_bypass_valid),
      .bypass_ready(intake_bypass_ready),
      .bypass_desc (intake_bypass_desc),
      .route_valid (intake_route_valid),
      .route_ready (intake_route_ready),
      .route_bypass(intake_route_bypass),
      .merge_valid (intake_merge_valid),
      .merge_ready (intake_merge_ready),
      .merge_tile  (intake_merge_tile)
  );

  for (genvar l = 0; l < MaxLevels; l++) begin : g_desc
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(QueueDepth+1)-1:0] count;
    logic                            full;
    logic                            empty;
    logic                            almost_full;
    /* verilator lint_on UNUSEDSIGNAL */

    fj_fifo #(
        .WIDTH($bits(level_desc_t)),
        .DEPTH(QueueDepth)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (intake_level_valid[l]),
        .in_ready   (intake_level_ready[l]),
        .in_data    (intake_level_desc[l]),
        .out_valid  (desc_valid[l]),
        .out_ready  (desc_ready[l]),
        .out_data   (desc[l]),
        .count      (count),
        .full       (full),
        .empty      (empty),
        .almost_full(almost_full)
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] bypass_desc_count;
  logic bypass_desc_full;
  logic bypass_desc_empty;
  logic bypass_desc_almost_full;
  logic [$clog2(RouteDepth+1)-1:0] route_count;
  logic route_full;
  logic route_empty;
  logic route_almost_full;
  logic [$clog2(QueueDepth+1)-1:0] merge_tile_count;
  logic merge_tile_full;
  logic merge_tile_empty;
  logic merge_tile_almost_full;
  logic [$clog2(BypassDepth+1)-1:0] bypass_count;
  logic bypass_full;
  logic bypass_empty;
  logic bypass_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  fj_fifo #(
      .WIDTH($bits(level_desc_t)),
      .DEPTH(QueueDepth)
  ) u_bypass_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (intake_bypass_valid),
      .in_ready   (intake_bypass_ready),
      .in_data    (intake_bypass_desc),
      .out_valid  (bypass_desc_valid),
      .out_ready  (bypass_desc_ready),
      .out_data   (bypass_desc),
      .count      (bypass_desc_count),
      .full       (bypass_desc_full),
      .empty      (bypass_desc_empty),
      .almost_full(bypass_desc_almost_full)
  );

  fj_fifo #(
      .WIDTH(1),
      .DEPTH(RouteDepth)
  ) u_route_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (intake_route_valid),
      .in_ready   (intake_route_ready),
      .in_data    (intake_route_bypass),
      .out_valid  (route_valid),
      .out_ready  (route_ready),
      .out_data   (route_bypass),
      .count      (route_count),
      .full       (route_full),
      .empty      (route_empty),
      .almost_full(route_almost_full)
  );

  fj_fifo #(
      .WIDTH($bits(merge_tile_t)),
      .DEPTH(QueueDepth)
  ) u_merge_tile_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (intake_merge_valid),
      .in_ready   (intake_merge_ready),
      .in_data    (intake_merge_tile),
      .out_valid  (merge_tile_valid),
      .out_ready  (merge_tile_ready),
      .out_data   (merge_tile),
      .count      (merge_tile_count),
      .full       (merge_tile_full),
      .empty      (merge_tile_empty),
      .almost_full(merge_tile_almost_full)
  );

  // ---------------------------------------------------------------------
  // Sample router: a tile with levels goes to level 1, else to the
  // zero-level path

  always_comb begin
    beat_line.sample       = beat.sample;
    beat_line.second_valid = beat.second_valid;
    beat_line.component    = beat.component;
    beat_line.line_first   = beat.line_first;
    beat_line.line_last    = beat.line_last;
    beat_line.has_data     = 1'b1;
    beat_line.tile_end     = beat.tile_last;
  end

  assign level_in_valid[0] = beat_valid && route_valid && !route_bypass;
  assign bypass_in_valid = beat_valid && route_valid && route_bypass;
  assign beat_ready = route_valid && (route_bypass ? bypass_in_ready : level_in_ready[0]);
  assign route_ready = beat_valid && beat_ready && beat.tile_last;
  assign level_in[0] = beat_line;

  // ---------------------------------------------------------------------
  // Levels

  for (genvar l = 0; l < MaxLevels; l++) begin : g_level
    if (l > 0) begin : g_chain
      assign level_in_valid[l] = ll_valid[l-1];
      assign ll_ready[l-1] = level_in_ready[l];
      assign level_in[l] = ll_data[l-1];
    end

    fj_dwt_level #(
        .LEVEL     (l + 1),
        .FIFO_DEPTH(l == 0 ? Level1FifoDepth : DeepFifoDepth)
    ) u_level (
        .clk       (clk),
        .rst_n     (rst_n),
        .desc_valid(desc_valid[l]),
        .desc_ready(desc_ready[l]),
        .desc      (desc[l]),
        .in_valid  (level_in_valid[l]),
        .in_ready  (level_in_ready[l]),
        .in_data   (level_in[l]),
        .ll_valid  (ll_valid[l]),
        .ll_ready  (ll_ready[l]),
        .ll_data   (ll_data[l]),
        .low_valid (source_valid[2*l]),
        .low_ready (source_ready[2*l]),
        .low_data  (source_data[2*l]),
        .high_valid(source_valid[2*l+1]),
        .high_ready(source_ready[2*l+1]),
        .high_data (source_data[2*l+1]),
        .clip      (level_clip[l])
    );
  end

  assign clip = |level_clip || bypass_clip;

  // The deepest level has no next
  assign ll_ready[MaxLevels-1] = 1'b1;

  // ---------------------------------------------------------------------
  // Zero levels

  fj_dwt_bypass u_bypass (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(bypass_desc_valid),
      .desc_ready(bypass_desc_ready),
      .desc      (bypass_desc),
      .in_valid  (bypass_in_valid),
      .in_ready  (bypass_in_ready),
      .in_data   (beat_line),
      .out_valid (bypass_out_valid),
      .out_ready (bypass_out_ready),
      .out_data  (bypass_out),
      .clip      (bypass_clip)
  );

  fj_fifo #(
      .WIDTH($bits(merge_entry_t)),
      .DEPTH(BypassDepth),
      .OUTPUT_REG(1'b1)
  ) u_bypass_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bypass_out_valid),
      .in_ready   (bypass_out_ready),
      .in_data    (bypass_out),
      .out_valid  (source_valid[BypassSource]),
      .out_ready  (source_ready[BypassSource]),
      .out_data   (source_data[BypassSource]),
      .count      (bypass_count),
      .full       (bypass_full),
      .empty      (bypass_empty),
      .almost_full(bypass_almost_full)
  );

  // ---------------------------------------------------------------------
  // Merge

  fj_dwt_merge u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_valid    (merge_tile_valid),
      .tile_ready    (merge_tile_ready),
      .tile          (merge_tile),
      .source_valid  (source_valid),
      .source_ready  (source_ready),
      .source_data   (source_data),
      .tile_out_valid(merge_tile_out_valid),
      .tile_out_ready(merge_tile_out_ready),
      .tile_out_data (merge_tile_out),
      .tile_out_busy (tile_out.valid),
      .coef_valid    (merge_coef_valid),
      .coef_ready    (merge_coef_ready),
      .coef_data     (merge_coef),
      .clip_valid    (clip_valid),
      .clip_channel  (clip_channel),
      .clip_context  (clip_context)
  );

  // Clip event of the tile's channel
  always_comb begin
    clip_events      = '0;
    clip_events.clip = 1'b1;
  end

  assign event_out.valid = clip_valid;
  assign event_out.data  = '{channel: clip_channel, context_id: clip_context, events: clip_events};

endmodule
