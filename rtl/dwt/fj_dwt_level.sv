// One level of the cascade: column lifting, row lifting (one engine per
// filter), two band packers and the output FIFOs. The column stage only
// starts a word while every output FIFO has room for all that the words in
// flight can still push, so nothing inside the level ever stalls. The low
// packer feeds the next level with LL (or the merge at the deepest level, and
// always with LH), the high packer feeds the merge with HL and HH. 9/7
// coefficients are rounded to the coefficient grid on their way to the merge,
// while LL goes down the cascade unrounded.
module fj_dwt_level
  import fj_pkg::*;
  import fj_dwt_pkg::*;
#(
    parameter int unsigned LEVEL = 1,
    parameter int unsigned FIFO_DEPTH = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         desc_valid,
    output logic         desc_ready,
    input  level_desc_t  desc,
    input  logic         in_valid,
    output logic         in_ready,
    input  line_beat_t   in_data,
    output logic         ll_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         ll_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output line_beat_t   ll_data,
    output logic         low_valid,
    input  logic         low_ready,
    output merge_entry_t low_data,
    output logic         high_valid,
    input  logic         high_ready,
    output merge_entry_t high_data,
    output logic         clip
);

  localparam int unsigned LevelWidth = (MaxWidth + (1 << (LEVEL - 1)) - 1) >> (LEVEL - 1);
  localparam int unsigned WordsPerLine = (LevelWidth + WordSamples - 1) / WordSamples;
  localparam bit HasNext = LEVEL < MaxLevels;
  // Cycles from a column decision to the last FIFO push it can cause, with margin
  localparam int unsigned InFlight = 20;
  localparam int unsigned AlmostFullLevel = FIFO_DEPTH - InFlight;
  localparam int unsigned CountW = $clog2(FIFO_DEPTH + 1);

  logic                      out_allow;
  logic                      vword_valid;
  vword_t                    vword;
  logic                      hout_valid;
  hout_t                     hout;
  logic                      hout53_valid;
  hout_t                     hout53;
  logic                      hout97_valid;
  hout_t                     hout97;
  logic         [CountW-1:0] room;
  logic         [CountW-1:0] ll_room;
  logic                      vert_clip;
  logic                      horz_clip;
  logic                      round_clip;
  logic                      low_pack_valid;
  pack_beat_t                low_pack;
  logic                      high_pack_valid;
  pack_beat_t                high_pack;
  logic                      low_to_next;
  logic                      low_push;
  logic                      high_push;
  merge_entry_t              low_entry;
  merge_entry_t              high_entry;
  // The deepest level has no LL stream to feed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      ll_push;
  line_beat_t                ll_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      low_almost_full;
  logic                      high_almost_full;
  logic                      ll_almost_full;

  // Saturation per tile. The column stage flags a tile with its tile-end
  // token. The row stage's clip comes with the slot that leaves it, so a
  // row-stage token collects what its tile saw there.
  logic                      vert_token;
  logic                      horz_token;
  logic                      horz_sticky_q;
  logic                      token_clip_q;
  logic                      token_flag;
  logic                      low_round;
  logic                      high_round;
  logic                      low_round_q;
  logic                      high_round_q;
  // FIFO status, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      flag_in_ready;
  logic                      flag_valid;
  logic         [       2:0] flag_count;
  logic                      flag_full;
  logic                      flag_empty;
  logic                      flag_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // FIFO status; the ready lines are read by the bound checker only, because
  // the column stage never starts a word without room for its output
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      low_in_ready;
  logic                      high_in_ready;
  logic                      ll_in_ready;
  logic         [CountW-1:0] low_count;
  logic         [CountW-1:0] high_count;
  logic                      low_full;
  logic                      high_full;
  logic                      low_empty;
  logic                      high_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_allow = !low_almost_full && !high_almost_full && !ll_almost_full;

  // Free entries of the fullest output FIFO, for the 9/7 reservation
  always_comb begin
    room = CountW'(FIFO_DEPTH) - low_count;
    if (CountW'(FIFO_DEPTH) - high_count < room) room = CountW'(FIFO_DEPTH) - high_count;
    if (ll_room < room) room = ll_room;
  end

  fj_dwt_vert #(
      .WORDS_PER_LINE(WordsPerLine),
      .ROOM_W        (CountW),
      .OVERLAP       (LEVEL == 1)
  ) u_vert (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc      (desc),
      .out_allow (out_allow),
      .out_room  (room),
      .out_valid (vword_valid),
      .out_data  (vword),
      .clip      (vert_clip)
  );

  fj_dwt_horz u_horz (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vword_valid && vword.filter == FILTER_53),
      .in_data  (vword),
      .out_valid(hout53_valid),
      .out_data (hout53)
  );

  fj_dwt_horz97 u_horz97 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vword_valid && vword.filter == FILTER_97),
      .in_data  (vword),
      .out_valid(hout97_valid),
      .out_data (hout97),
      .clip     (horz_clip)
  );

  // The column stage keeps the two engines' outputs apart in time
  assign hout_valid = hout53_valid || hout97_valid;
  assign hout = hout97_valid ? hout97 : hout53;

  // Band packers
  fj_dwt_pack u_low_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (hout_valid),
      .sample_valid(hout.low_valid),
      .sample      (hout.low),
      .row_end     (hout.low_row_end),
      .tile_end    (hout.tile_end),
      .component   (hout.component),
      .high_line   (hout.high_line),
      .y           (hout.y),
      .band_last   (hout.band_last),
      .filter      (hout.filter),
      .deepest     (hout.deepest),
      .resolution  (hout.resolution),
      .out_valid   (low_pack_valid),
      .out_data    (low_pack)
  );

  fj_dwt_pack u_high_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (hout_valid),
      .sample_valid(hout.high_valid),
      .sample      (hout.high),
      .row_end     (hout.high_row_end),
      .tile_end    (hout.tile_end),
      .component   (hout.component),
      .high_line   (hout.high_line),
      .y           (hout.y),
      .band_last   (hout.band_last),
      .filter      (hout.filter),
      .deepest     (hout.deepest),
      .resolution  (hout.resolution),
      .out_valid   (high_pack_valid),
      .out_data    (high_pack)
  );

  // Routing of the low band: LL goes down the cascade unless this level is
  // the deepest of the tile. A tile-end token goes to every stream.
  assign low_to_next = HasNext && !low_pack.deepest && !low_pack.high_line;
  assign low_push = low_pack_valid && (low_pack.tile_end || !low_to_next);
  assign ll_push = low_pack_valid && HasNext && (low_pack.tile_end && !low_pack.deepest ||
      low_to_next && !low_pack.tile_end);
  assign high_push = high_pack_valid;

  // The deepest flag has done its routing by now
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic merge_entry_t to_entry(pack_beat_t pack, logic high);
    merge_entry_t entry;
    entry.beat.coef[0] = pack.sample[0][CoefW-1:0];
    entry.beat.coef[1] = pack.sample[1][CoefW-1:0];
    if (pack.filter == FILTER_97) begin
      entry.beat.coef[0] = round_coef(pack.sample[0]);
      entry.beat.coef[1] = round_coef(pack.sample[1]);
    end
    entry.beat.second_valid = pack.second_valid;
    entry.beat.component    = pack.component;
    entry.beat.x            = pack.x;
    entry.beat.y            = pack.y;
    entry.beat.row_last     = pack.row_last;
    entry.beat.band_last    = pack.band_last;
    entry.beat.tile_last    = 1'b0;
    entry.tile_end          = pack.tile_end;
    entry.clip              = 1'b0;
    if (high) begin
      entry.beat.band       = pack.high_line ? BAND_HH : BAND_HL;
      entry.beat.resolution = pack.resolution;
    end else begin
      entry.beat.band       = pack.high_line ? BAND_LH : BAND_LL;
      entry.beat.resolution = pack.high_line ? pack.resolution : '0;
    end
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    low_entry       = to_entry(low_pack, 1'b0);
    low_entry.clip  = low_pack.tile_end && (token_clip_q || low_round_q);
    high_entry      = to_entry(high_pack, 1'b1);
    high_entry.clip = high_pack.tile_end && (token_clip_q || high_round_q);
  end

  // Saturation on the way to the coefficient grid
  assign low_round = low_push && !low_pack.tile_end && low_pack.filter == FILTER_97 && pair_clips(
      low_pack.sample, low_pack.second_valid
  );
  assign high_round = high_push && !high_pack.tile_end && high_pack.filter == FILTER_97 && pair_clips(
      high_pack.sample, high_pack.second_valid
  );

  always_ff @(posedge clk) begin
    if (!rst_n) round_clip <= 1'b0;
    else round_clip <= low_round || high_round;
  end

  assign clip = vert_clip || horz_clip || round_clip;

  // Clip flags per tile. The row stage may hold more than one token, so the
  // column stage's flag waits for its token in a small FIFO. Both packers
  // pass the row stage's token on in the cycle after it.
  assign vert_token = vword_valid && vword.tile_end;
  assign horz_token = hout_valid && hout.tile_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      horz_sticky_q <= 1'b0;
      token_clip_q  <= 1'b0;
      low_round_q   <= 1'b0;
      high_round_q  <= 1'b0;
    end else begin
      if (horz_token) begin
        horz_sticky_q <= 1'b0;
        token_clip_q  <= token_flag || horz_sticky_q;
      end else if (horz_clip) begin
        horz_sticky_q <= 1'b1;
      end
      if (low_push && low_pack.tile_end) low_round_q <= 1'b0;
      else if (low_round) low_round_q <= 1'b1;
      if (high_push && high_pack.tile_end) high_round_q <= 1'b0;
      else if (high_round) high_round_q <= 1'b1;
    end
  end

  fj_fifo #(
      .WIDTH  (1),
      .DEPTH  (4),
      .STORAGE("flops")
  ) u_flag_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (vert_token),
      .in_ready   (flag_in_ready),
      .in_data    (vert_clip),
      .out_valid  (flag_valid),
      .out_ready  (horz_token),
      .out_data   (token_flag),
      .count      (flag_count),
      .full       (flag_full),
      .empty      (flag_empty),
      .almost_full(flag_almost_full)
  );

  always_comb begin
    ll_entry.sample       = low_pack.sample;
    ll_entry.second_valid = low_pack.second_valid;
    ll_entry.component    = low_pack.component;
    ll_entry.line_first   = low_pack.x == '0;
    ll_entry.line_last    = low_pack.row_last;
    ll_entry.has_data     = !low_pack.tile_end;
    ll_entry.tile_end     = low_pack.tile_end;
  end

  // Output FIFOs
  fj_fifo #(
      .WIDTH($bits(merge_entry_t)),
      .DEPTH(FIFO_DEPTH),
      .OUTPUT_REG(1'b1),
      .STORAGE("auto"),
      .ALMOST_FULL_LEVEL(AlmostFullLevel)
  ) u_low_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (low_push),
      .in_ready   (low_in_ready),
      .in_data    (low_entry),
      .out_valid  (low_valid),
      .out_ready  (low_ready),
      .out_data   (low_data),
      .count      (low_count),
      .full       (low_full),
      .empty      (low_empty),
      .almost_full(low_almost_full)
  );

  fj_fifo #(
      .WIDTH($bits(merge_entry_t)),
      .DEPTH(FIFO_DEPTH),
      .OUTPUT_REG(1'b1),
      .STORAGE("auto"),
      .ALMOST_FULL_LEVEL(AlmostFullLevel)
  ) u_high_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (high_push),
      .in_ready   (high_in_ready),
      .in_data    (high_entry),
      .out_valid  (high_valid),
      .out_ready  (high_ready),
      .out_data   (high_data),
      .count      (high_count),
      .full       (high_full),
      .empty      (high_empty),
      .almost_full(high_almost_full)
  );

  if (HasNext) begin : g_next
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CountW-1:0] ll_count;
    logic              ll_full;
    logic              ll_empty;
    /* verilator lint_on UNUSEDSIGNAL */

    fj_fifo #(
        .WIDTH($bits(line_beat_t)),
        .DEPTH(FIFO_DEPTH),
        .OUTPUT_REG(1'b1),
        .STORAGE("auto"),
        .ALMOST_FULL_LEVEL(AlmostFullLevel)
    ) u_ll_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ll_push),
        .in_ready   (ll_in_ready),
        .in_data    (ll_entry),
        .out_valid  (ll_valid),
        .out_ready  (ll_ready),
        .out_data   (ll_data),
        .count      (ll_count),
        .full       (ll_full),
        .empty      (ll_empty),
        .almost_full(ll_almost_full)
    );

    assign ll_room = CountW'(FIFO_DEPTH) - ll_count;
  end else begin : g_last
    assign ll_in_ready = 1'b1;
    assign ll_almost_full = 1'b0;
    assign ll_room = CountW'(FIFO_DEPTH);
    assign ll_valid = 1'b0;
    assign ll_data = '0;
  end

endmodule
