// Coefficient spill of fj_cbuild. It quantizes the coefficients of one tile
// at a time and writes every code-block densely to its region of the tile's
// coefficient area, one nine-beat burst per group of 64 words. A tile starts
// with its subband table, built in a few dozen cycles after the tile message,
// while the step table of a 9/7 tile is formed alongside. A tile message is
// taken once its frame's precinct and step words are read and the last beat
// of the previous tile has left the packing pipeline, and progress is
// reported per block row as write responses return.
module fj_cbuild_spill
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           fj_stream_if.dst                       tile_in,
           fj_stream_if.dst                       coef_in,
           fj_mem_wr_if.client                    spill_wr,
           fj_ctx_rd_if.reader                    ctx_rd,
           fj_pulse_if.src                        progress,
           fj_pulse_if.src                        tile_spilled,
           fj_pulse_if.src                        poison,
           fj_event_if.src                        event_out,
    // Precinct words of the tile being taken
    output logic               [MaxLevels:0][7:0] tile_precincts
);

  typedef enum logic [1:0] {
    TILE_IDLE     = 2'd0,
    TILE_GEOMETRY = 2'd1,
    TILE_STREAM   = 2'd2
  } tile_state_e;

  tile_state_e                             state_q;
  // verilator lint_off UNUSEDSIGNAL
  // The spill needs only the tile's geometry, settings and coefficient base
  tile_cmd_t                               tile_cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    tile_fire;
  logic                                    tile_room;
  channel_t                                channel_q;
  context_t                                context_q;
  logic                                    block_32_q;
  logic                                    irreversible_q;
  logic                                    geometry_seen_q;
  logic                                    steps_ready;
  logic                                    words_ready;
  logic             [    MaxLevels:0][7:0] precincts;
  resolution_grid_t [    MaxLevels:0]      grids;
  quant_param_t     [NumSubbands-1:0]      quant_params;
  logic                                    quant_open_q;
  addr_t                                   coef_base_q;
  tile_ref_t                               tile_ref;
  logic                                    geometry_done;
  events_t                                 clip_events;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic                                    geometry_busy;
  logic             [BlockIndexW-1:0]      total_blocks;
  logic             [ StageColumnW:0]      total_columns;
  // verilator lint_on UNUSEDSIGNAL
  subband_id_t                             lookup_id;
  subband_entry_t                          lookup_entry;

  logic                                    coef_valid;
  logic                                    coef_ready;
  coef_beat_t                              coef;
  logic                                    quant_valid;
  logic                                    quant_ready;
  quant_beat_t                             quant_beat;
  logic                                    quant_idle;
  logic                                    quant_last_taken;
  logic                                    stream_start;
  logic                                    pack_idle;
  logic                                    clip;
  logic                                    tile_last_taken;
  logic                                    entry_valid;
  logic                                    entry_ready;
  beat_entry_t                             entry;
  logic                                    burst_valid;
  logic                                    burst_ready;
  burst_t                                  burst;
  logic                                    beat_valid;
  logic                                    beat_ready;
  logic             [   AxiDataW-1:0]      beat_data;
  logic                                    beat_staged;
  spill_progress_t                         progress_data;
  tile_ref_t                               tile_spilled_data;
  frame_ref_t                              poison_data;

  // Tile sequencing
  assign tile_cmd = tile_cmd_t'(tile_in.data);
  assign tile_in.ready = rst_n && state_q == TILE_IDLE && pack_idle && quant_idle && tile_room &&
      words_ready;
  assign tile_fire = tile_in.valid && tile_in.ready;
  assign tile_ref = '{
          channel: tile_cmd.channel,
          context_id: tile_cmd.context_id,
          tile_index: tile_cmd.tile_index
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= TILE_IDLE;
    end else begin
      case (state_q)
        TILE_IDLE:     if (tile_fire) state_q <= TILE_GEOMETRY;
        TILE_GEOMETRY: if (stream_start) state_q <= TILE_STREAM;
        TILE_STREAM:   if (tile_last_taken) state_q <= TILE_IDLE;
        default:       state_q <= TILE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (tile_fire) begin
      channel_q <= tile_cmd.channel;
      context_q <= tile_cmd.context_id;
      block_32_q <= tile_cmd.cfg.block_32;
      coef_base_q <= tile_cmd.coef_base;
      irreversible_q <= tile_cmd.cfg.filter == FILTER_97;
    end
  end

  // A 9/7 tile streams once both tables stand
  assign stream_start = state_q == TILE_GEOMETRY && (geometry_done || geometry_seen_q) &&
      (!irreversible_q || steps_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geometry_seen_q <= 1'b0;
      quant_open_q    <= 1'b0;
    end else begin
      if (tile_fire || stream_start) geometry_seen_q <= 1'b0;
      else if (geometry_done) geometry_seen_q <= 1'b1;
      if (stream_start) quant_open_q <= 1'b1;
      else if (quant_last_taken) quant_open_q <= 1'b0;
    end
  end

  // Step table
  fj_cbuild_spill_steps u_steps (
      .clk              (clk),
      .rst_n            (rst_n),
      .tile_valid       (tile_in.valid),
      .tile_channel     (tile_cmd.channel),
      .tile_context     (tile_cmd.context_id),
      .tile_first       (tile_cmd.first_tile),
      .tile_irreversible(tile_cmd.cfg.filter == FILTER_97),
      .tile_fire        (tile_fire),
      .ctx_rd           (ctx_rd),
      .words_ready      (words_ready),
      .precincts        (precincts),
      .ready            (steps_ready),
      .params           (quant_params)
  );

  // Subband table
  fj_cbuild_spill_geometry u_geometry (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (tile_fire),
      .x0           (tile_cmd.x0),
      .y0           (tile_cmd.y0),
      .x1           (tile_cmd.x1),
      .y1           (tile_cmd.y1),
      .format       (tile_cmd.cfg.format),
      .levels       (tile_cmd.cfg.levels),
      .block_32     (tile_cmd.cfg.block_32),
      .precincts    (precincts),
      .grids        (grids),
      .busy         (geometry_busy),
      .done         (geometry_done),
      .total_blocks (total_blocks),
      .total_columns(total_columns),
      .lookup_id    (lookup_id),
      .lookup_entry (lookup_entry)
  );

  // Coefficient input slice
  fj_skid #(
      .WIDTH($bits(coef_beat_t))
  ) u_coef_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coef_in.valid),
      .in_ready (coef_in.ready),
      .in_data  (coef_beat_t'(coef_in.data)),
      .out_valid(coef_valid),
      .out_ready(coef_ready),
      .out_data (coef)
  );

  // Quantizer. Beats of the next tile wait until its tables stand.
  fj_cbuild_spill_quant u_quant (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (quant_open_q),
      .irreversible(irreversible_q),
      .params      (quant_params),
      .in_valid    (coef_valid),
      .in_ready    (coef_ready),
      .in_beat     (coef),
      .out_valid   (quant_valid),
      .out_ready   (quant_ready),
      .out_beat    (quant_beat),
      .clip        (clip),
      .idle        (quant_idle)
  );

  assign quant_last_taken = coef_valid && coef_ready && coef.tile_last;

  // Packing
  fj_cbuild_spill_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (state_q == TILE_STREAM),
      .block_32       (block_32_q),
      .coef_base      (coef_base_q),
      .coef_valid     (quant_valid),
      .coef_ready     (quant_ready),
      .coef           (quant_beat),
      .lookup_id      (lookup_id),
      .lookup_entry   (lookup_entry),
      .grids          (grids),
      .tile_last_taken(tile_last_taken),
      .idle           (pack_idle),
      .entry_valid    (entry_valid),
      .entry_ready    (entry_ready),
      .entry          (entry)
  );

  // Staging and group order
  fj_cbuild_spill_stage u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry      (entry),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst      (burst),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_staged(beat_staged)
  );

  // Bursts and responses
  fj_cbuild_spill_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .burst_valid       (burst_valid),
      .burst_ready       (burst_ready),
      .burst             (burst),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (beat_data),
      .beat_staged       (beat_staged),
      .tile_push         (tile_fire),
      .tile_room         (tile_room),
      .tile_ref          (tile_ref),
      .spill_wr          (spill_wr),
      .progress_valid    (progress.valid),
      .progress_data     (progress_data),
      .tile_spilled_valid(tile_spilled.valid),
      .tile_spilled_data (tile_spilled_data),
      .poison_valid      (poison.valid),
      .poison_data       (poison_data)
  );

  assign tile_precincts    = precincts;

  assign progress.data     = progress_data;
  assign tile_spilled.data = tile_spilled_data;
  assign poison.data       = poison_data;

  // Clip warning of the tile's channel
  always_ff @(posedge clk) begin
    if (!rst_n) event_out.valid <= 1'b0;
    else event_out.valid <= clip;
  end

  always_comb begin
    clip_events      = '0;
    clip_events.clip = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (clip)
      event_out.data <= '{channel: channel_q, context_id: context_q, events: clip_events};
  end

endmodule
