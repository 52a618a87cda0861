// Column lifting of one level. Beats pair up into words of four samples, and
// each word reads and rewrites its column state in two single-port RAMs: the
// data buffer holds the odd line that waits for its even neighbour below, and
// the temporal buffer the lifting state (for 5/3 the last even and high-pass
// lines, for 9/7 the last even line and the newest line of each of the first
// three steps). A word of bank b is decided on cycles of parity b, reads in
// the next cycle and writes back 6 (5/3) or 12 (9/7) cycles after the
// decision, so no port sees a read and a write together. After a tile's last
// line a flush context emits the lines still held in the column state, and
// with OVERLAP the next tile's first lines, which emit nothing, run meanwhile
// on the other bank.
module fj_dwt_vert
  import fj_pkg::*;
  import fj_dwt_pkg::*;
#(
    parameter int unsigned WORDS_PER_LINE = 256,
    parameter int unsigned ROOM_W = 6,
    parameter bit OVERLAP = 1'b0,
    // Cycles from a 9/7 decision to the last output FIFO push it can cause
    parameter int unsigned RELEASE_97 = 44,
    // Cycles from a decision to its last sample out of the row stage
    parameter int unsigned DRAIN_97 = 40
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  line_beat_t               in_data,
    input  logic                     desc_valid,
    output logic                     desc_ready,
    input  level_desc_t              desc,
    input  logic                     out_allow,
    input  logic        [ROOM_W-1:0] out_room,
    output logic                     out_valid,
    output vword_t                   out_data,
    output logic                     clip
);

  localparam int unsigned Depth = NumComponents * WORDS_PER_LINE;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned LocalWordW = WORDS_PER_LINE > 1 ? $clog2(WORDS_PER_LINE) : 1;
  localparam int unsigned TemporalW = TemporalLines * WordSamples * SampleW;
  localparam int unsigned DataW = WordSamples * SampleW;
  localparam int unsigned Banks = OVERLAP ? 2 : 1;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [TemporalLines-1:0][WordSamples-1:0][SampleW-1:0] temporal_word_t;

  typedef enum logic [1:0] {
    MODE_DATA,
    MODE_FLUSH,
    MODE_END
  } mode_e;

  // 9/7 stages: words read at stage 0, lift from stage 2 in four steps of
  // three stages, write back with the third step's result and leave scaled
  localparam int unsigned StageA = 2;
  localparam int unsigned StageB = StageA + StepStages;
  localparam int unsigned StageC = StageB + StepStages;
  localparam int unsigned StageD = StageC + StepStages;
  localparam int unsigned StageScale = StageD + StepStages;
  localparam int unsigned WriteStage97 = StageD;
  localparam int unsigned LastStage = StageScale + StepStages;
  localparam int unsigned DeepStages = LastStage - 6;
  // Cycles back to the oldest word whose write can still follow a read
  localparam int unsigned HazardDepth = WriteStage97;
  localparam int unsigned HazardDepth53 = 4;
  localparam int unsigned ReserveW = $clog2(2 * RELEASE_97 + 1);

  // Cycles after an emitting word before the row stage takes the next one:
  // the next word, the next word after an odd-start 9/7 line that ends on a
  // full word, and a tile-end token or one-sample line after a 9/7 line
  localparam logic [2:0] RowWaitWord = 3'd1;
  localparam logic [2:0] RowWaitGap = 3'd3;
  localparam logic [2:0] RowWaitSolo = 3'd5;

  // Mirror bits of the 9/7 steps: the previous or the next neighbour of each
  // step's target lies outside the column and is replaced by the other one
  localparam int unsigned NumMirrors = 8;
  localparam int unsigned MirrorAPrev = 0;
  localparam int unsigned MirrorANext = 1;
  localparam int unsigned MirrorBPrev = 2;
  localparam int unsigned MirrorBNext = 3;
  localparam int unsigned MirrorCPrev = 4;
  localparam int unsigned MirrorCNext = 5;
  localparam int unsigned MirrorDPrev = 6;
  localparam int unsigned MirrorDNext = 7;

  typedef enum logic [2:0] {
    OUT_LOW,
    OUT_HIGH_NEW,
    OUT_HIGH_OLD,
    OUT_INPUT,
    OUT_SUM
  } out_sel_e;

  // One decided word as it moves down the pipeline
  typedef struct packed {
    logic                  read_temporal;
    logic                  read_data;
    logic                  write_temporal;
    logic                  write_data;
    logic                  bank;
    addr_t                 addr;
    logic                  b_from_input;
    logic                  c_from_even;
    logic                  f_from_old;
    logic                  g_from_old;
    logic [NumMirrors-1:0] mirror;
    out_sel_e              out_sel;
    logic                  emit;
    vword_t                tag;
  } op_t;

  // A word as one context would start it
  typedef struct packed {
    op_t  op;
    logic line_done;
    logic flush_line_done;
    logic line_skip;
  } built_t;

  // Word assembly
  logic                             half_valid_q;
  line_beat_t                       half_q;
  logic                             word_valid_q;
  // Beat flags past the word's own are left to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  line_beat_t                       word_first_q;
  line_beat_t                       word_second_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             word_pair_q;
  logic                             word_free;
  logic                             take_beat;
  logic                             beat_closes;
  logic                             consume_word;
  logic                             word_tile_end;

  // Data context: the tile whose lines come in
  logic                             phase_q;
  logic                             bank_q;
  logic           [ WordIndexW-1:0] word_index_q;
  // Indexed by the full component field, so no index can pass the end
  logic           [ LineCountW-1:0] line_count_q       [2 ** ComponentW];
  logic           [TileHeightW-1:0] low_y_q            [              2] [2 ** ComponentW];
  logic           [TileHeightW-1:0] high_y_q           [              2] [2 ** ComponentW];

  // Flush context: the tile whose lines are all in
  logic                             flush_active_q;
  logic                             flush_end_q;
  logic                             flush_bank_q;
  level_desc_t                      flush_desc_q;
  logic           [ ComponentW-1:0] flush_comp_q;
  logic                             flush_low_q;
  logic           [            1:0] flush_line_q;
  logic           [ WordIndexW-1:0] flush_word_q;

  // Pacing
  logic           [HazardDepth-1:0] write_hist_valid_q;
  logic           [        AddrW:0] write_hist_addr_q  [    HazardDepth];
  logic           [            2:0] row_wait_q;
  logic           [            2:0] settle_q;
  logic           [            5:0] drain_q;
  logic           [            4:0] busy53_q;
  logic           [   ReserveW-1:0] reserve_q;
  logic           [            1:0] release_q          [     RELEASE_97];
  logic           [            1:0] weight;

  // Decision
  logic           [ ComponentW-1:0] data_comp;
  comp_geom_t                       data_geom;
  logic                             data_line_last;
  // Each context uses only its own mode's flags
  /* verilator lint_off UNUSEDSIGNAL */
  built_t                           data_built;
  built_t                           flush_built;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             data_filter97;
  logic                             data_allow;
  logic                             data_solo;
  logic                             data_hazard;
  logic                             data_quiet;
  logic                             data_turn;
  logic                             data_decide;
  logic                             data_issue;
  word_t                            input_word;
  logic           [            1:0] input_fill;
  comp_geom_t                       flush_geom;
  logic                             flush_filter97;
  logic                             flush_allow;
  logic                             flush_solo;
  logic                             flush_hazard;
  logic                             flush_skip;
  logic                             flush_turn;
  logic                             flush_decide;
  logic                             flush_issue;
  logic                             flush_next97;
  logic                             tile_switch;
  logic                             issue;
  op_t                              decided;
  logic                             row_free;

  // Pipeline. Each stage carries the whole op, and the late stages use
  // only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                              op_q;
  op_t                              v1_q;
  op_t                              v2_q;
  op_t                              v3_q;
  op_t                              v4_q;
  op_t                              v5_q;
  op_t                              v6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  op_t                              deep_q             [     DeepStages];
  logic           [    LastStage:0] valid_q;
  word_t                            high_new53;
  word_t                            out_word53;
  vword_t                           out_q;
  logic                             out_valid_q;

  // 9/7 datapath. The write and output stages use only part of the op.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                              write97;
  op_t                              last97;
  /* verilator lint_on UNUSEDSIGNAL */
  temporal_word_t                   temporal_wdata97;
  word_t                            out_word97;
  logic                             clip97;

  // RAM ports, one set per bank. Bank 1 is tied off without OVERLAP, and
  // then only the bound checker reads its enables.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [            1:0] temporal_ce;
  logic           [            1:0] temporal_we;
  addr_t                            temporal_addr      [              2];
  temporal_word_t                   temporal_wdata;
  temporal_word_t                   temporal_bank_rdata[              2];
  temporal_word_t                   temporal_rdata;
  logic           [            1:0] data_ce;
  logic           [            1:0] data_we;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t                            data_addr          [              2];
  word_t                            data_wdata;
  word_t                            data_bank_rdata    [              2];
  word_t                            data_rdata;

  // ---------------------------------------------------------------------
  // Word assembly: beats pair up into words, a line's last beat closes one

  assign word_free   = !word_valid_q || consume_word;
  assign beat_closes = half_valid_q || in_data.line_last || !in_data.has_data;
  assign in_ready    = rst_n && (beat_closes ? word_free : !half_valid_q);
  assign take_beat   = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (take_beat && !beat_closes) half_q <= in_data;
    if (take_beat && beat_closes) begin
      word_first_q  <= half_valid_q ? half_q : in_data;
      word_second_q <= in_data;
      word_pair_q   <= half_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      if (take_beat) half_valid_q <= !beat_closes;
      if (take_beat && beat_closes) word_valid_q <= 1'b1;
      else if (consume_word) word_valid_q <= 1'b0;
    end
  end

  // Invalid samples are zeroed so that unused lanes carry known values
  always_comb begin
    input_word[0] = word_first_q.sample[0];
    input_word[1] = word_first_q.second_valid ? word_first_q.sample[1] : '0;
    input_word[2] = word_pair_q ? word_second_q.sample[0] : '0;
    input_word[3] = word_pair_q && word_second_q.second_valid ? word_second_q.sample[1] : '0;
    if (word_pair_q) input_fill = word_second_q.second_valid ? 2'd3 : 2'd2;
    else input_fill = word_first_q.second_valid ? 2'd1 : 2'd0;
  end

  assign word_tile_end = word_first_q.tile_end || word_pair_q && word_second_q.tile_end;

  // ---------------------------------------------------------------------
  // Word of one context. Mode, component, geometry and counters come from
  // the context, and so does the tag of every word it emits.

  // The width is the checker's, and a hazard reads only the address and
  // read flags of a word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic built_t build_op(
      mode_e mode, logic [ComponentW-1:0] comp, comp_geom_t geom, filter_e filter, logic deepest,
      logic [LevelW-1:0] resolution, logic bank, logic [WordIndexW-1:0] word_index,
      logic word_line_last, logic [LineCountW-1:0] line_k, logic [TileHeightW-1:0] low_y,
      logic [TileHeightW-1:0] high_y, logic flush_low, logic [1:0] flush_line, word_t sample,
      logic [1:0] fill);
    built_t built;
    op_t op;
    op_t op97;
    logic [LineCountW-1:0] flush_k;
    logic [LineCountW-1:0] k;
    logic line_even;
    logic last_even;
    logic even;

    line_even         = !(geom.y_odd ^ line_k[0]);
    last_even         = !(geom.y_odd ^ geom.height[0] ^ 1'b1);
    built             = '0;
    op                = '0;
    op.bank           = bank;
    op.addr           = addr_t'({comp, LocalWordW'(word_index)});
    op.tag.filter     = filter;
    op.tag.component  = comp;
    op.tag.x_odd      = geom.x_odd;
    op.tag.deepest    = deepest;
    op.tag.resolution = resolution;
    op.tag.sample     = sample;

    // 5/3
    case (mode)
      MODE_DATA: begin
        op.tag.fill       = fill;
        op.tag.line_first = word_index == '0;
        op.tag.line_last  = word_line_last;
        built.line_done   = word_line_last;
        if (geom.height == TileHeightW'(1)) begin
          // One-line column: low pass keeps it, high pass doubles it
          op.emit         = 1'b1;
          op.tag.high     = !line_even;
          op.out_sel      = line_even ? OUT_INPUT : OUT_SUM;
          op.b_from_input = 1'b1;
        end else if (line_k == '0) begin
          op.write_temporal = line_even;
          op.write_data     = !line_even;
        end else if (!line_even) begin
          op.emit          = line_k >= LineCountW'(2);
          op.tag.high      = 1'b1;
          op.out_sel       = OUT_HIGH_OLD;
          op.read_temporal = op.emit;
          op.write_data    = 1'b1;
        end else begin
          op.emit           = line_k >= LineCountW'(2);
          op.out_sel        = OUT_LOW;
          op.read_data      = 1'b1;
          op.read_temporal  = op.emit;
          op.write_temporal = 1'b1;
          op.b_from_input   = line_k < LineCountW'(2);
          op.f_from_old     = line_k >= LineCountW'(3);
        end
      end
      MODE_FLUSH: begin
        op.tag.fill           = word_index == geom.last_word ? geom.last_word_fill : 2'd3;
        op.tag.line_first     = word_index == WordIndexW'(0);
        op.tag.line_last      = word_index == geom.last_word;
        built.flush_line_done = op.tag.line_last;
        op.emit               = 1'b1;
        op.tag.high           = !flush_low;
        op.read_temporal      = 1'b1;
        op.read_data          = !last_even;
        op.c_from_even        = 1'b1;
        if (last_even) begin
          op.out_sel    = flush_low ? OUT_LOW : OUT_HIGH_OLD;
          op.f_from_old = 1'b1;
          op.g_from_old = 1'b1;
        end else begin
          op.out_sel    = flush_low ? OUT_LOW : OUT_HIGH_NEW;
          op.f_from_old = geom.height >= TileHeightW'(3);
        end
      end
      default: begin
        op.emit         = 1'b1;
        op.tag.tile_end = 1'b1;
      end
    endcase

    op.tag.y = op.tag.high ? high_y : low_y;
    op.tag.band_last = op.tag.high ? op.tag.y == geom.high_rows - 1'b1 :
        op.tag.y == geom.low_rows - 1'b1;

    // 9/7 words, from the line index k of the column and the tile height h.
    // A line at an even coordinate finishes four lifting steps, whose targets
    // lie 1 to 4 lines above it, and leaves the low line 4 above. A line at an
    // odd coordinate leaves the high line 4 above from the column state. After
    // the tile end four more lines (k = h to h + 3) run on mirrored neighbours.
    flush_k = LineCountW'(geom.height) + LineCountW'(flush_line);
    k = mode == MODE_FLUSH ? flush_k : line_k;
    even = !(geom.y_odd ^ k[0]);
    op97 = op;
    // Only a data word lifts its input. A flush line or the token would
    // otherwise lift whatever waits in the word register, possibly the next
    // tile's first word, and report its saturation for this tile.
    if (mode != MODE_DATA) op97.tag.sample = '0;
    op97.read_temporal = 1'b0;
    op97.read_data = 1'b0;
    op97.write_temporal = 1'b0;
    op97.write_data = 1'b0;
    op97.b_from_input = 1'b0;
    op97.c_from_even = 1'b0;
    op97.f_from_old = 1'b0;
    op97.g_from_old = 1'b0;
    op97.mirror = '0;

    if (mode == MODE_DATA || mode == MODE_FLUSH) begin
      op97.emit = k >= LineCountW'(4);
      op97.tag.high = !even;
      if (mode == MODE_DATA && geom.height == TileHeightW'(1)) begin
        op97.emit    = 1'b1;
        op97.out_sel = even ? OUT_INPUT : OUT_SUM;
      end else if (even) begin
        op97.out_sel             = OUT_LOW;
        op97.read_data           = k >= LineCountW'(1) && k <= LineCountW'(geom.height);
        op97.read_temporal       = k >= LineCountW'(2);
        op97.write_temporal      = 1'b1;
        op97.mirror[MirrorAPrev] = k < LineCountW'(2);
        op97.mirror[MirrorBPrev] = k < LineCountW'(3);
        op97.mirror[MirrorCPrev] = k < LineCountW'(4);
        op97.mirror[MirrorDPrev] = k < LineCountW'(5);
        if (mode == MODE_FLUSH) begin
          op97.mirror[MirrorANext] = 1'b1;
          op97.mirror[MirrorBNext] = flush_line >= 2'd1;
          op97.mirror[MirrorCNext] = flush_line >= 2'd2;
          op97.mirror[MirrorDNext] = flush_line == 2'd3;
        end
      end else begin
        op97.out_sel       = OUT_HIGH_OLD;
        op97.read_temporal = op97.emit;
        op97.write_data    = mode == MODE_DATA;
        built.line_skip    = mode == MODE_FLUSH && !op97.emit;
      end
      op97.tag.y = op97.tag.high ? high_y : low_y;
      op97.tag.band_last = op97.tag.high ? op97.tag.y == geom.high_rows - 1'b1 :
          op97.tag.y == geom.low_rows - 1'b1;
    end

    built.op = filter == FILTER_97 ? op97 : op;
    return built;
  endfunction

  // A read must not overtake a write to its word that is still in flight
  function automatic logic hazard_of(op_t op);
    logic hazard;
    hazard = 1'b0;
    for (int i = 0; i < HazardDepth; i++) begin
      if (write_hist_valid_q[i] && write_hist_addr_q[i] == {op.bank, op.addr} &&
          (op.read_temporal || op.read_data) && (op.tag.filter == FILTER_97 || i < HazardDepth53)) begin
        hazard = 1'b1;
      end
    end
    return hazard;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A 9/7 word starts only while the output FIFOs have room for every push
  // of the 9/7 words in flight, and for 20 more while 5/3 words are still in
  // flight. A 5/3 word waits until no 9/7 word is left in the level, since it
  // would overtake it.
  function automatic logic allow_of(logic filter97);
    return filter97 ? (ROOM_W + 2)'(out_room) >= (ROOM_W + 2)'(reserve_q) +
        (ROOM_W + 2)'(busy53_q != '0 ? 22 : 2) : out_allow && drain_q == '0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= 1'b0;
    else phase_q <= !phase_q;
  end

  // ---------------------------------------------------------------------
  // Data context

  assign data_comp = word_first_q.component;
  assign data_geom = desc.comp[component_slot(data_comp)];
  assign data_line_last = word_first_q.line_last || word_second_q.line_last && word_pair_q;
  assign data_filter97 = desc.filter == FILTER_97;

  always_comb begin
    data_built = build_op(
      MODE_DATA,
      data_comp,
      data_geom,
      desc.filter,
      desc.deepest,
      desc.resolution,
      bank_q,
      word_index_q,
      data_line_last,
      line_count_q[data_comp],
      low_y_q[bank_q][data_comp],
      high_y_q[bank_q][data_comp],
      1'b0,
      2'd0,
      input_word,
      input_fill
    );
    data_allow = allow_of(data_filter97);
    data_hazard = hazard_of(data_built.op);
  end

  assign data_solo = data_geom.width == TileWidthW'(1);

  // While a flush runs, a data word may only start if it emits nothing, has
  // the flush's filter and does not end its tile
  assign data_quiet = !data_built.op.emit && word_first_q.has_data && !word_tile_end &&
      desc.filter == flush_desc_q.filter;
  assign data_turn = phase_q == bank_q && (!flush_active_q || OVERLAP && data_quiet);
  assign data_decide = data_turn && desc_valid && data_allow &&
      (!data_built.op.emit || row_free && !(data_solo && settle_q != '0));
  assign data_issue = data_decide && word_valid_q && word_first_q.has_data && !data_hazard;
  assign consume_word = data_decide && word_valid_q && (!word_first_q.has_data || !data_hazard);
  assign tile_switch = consume_word && word_tile_end;
  assign desc_ready = tile_switch;

  // ---------------------------------------------------------------------
  // Flush context

  assign flush_geom = flush_desc_q.comp[component_slot(flush_comp_q)];
  assign flush_filter97 = flush_desc_q.filter == FILTER_97;
  assign flush_skip = !flush_end_q && (flush_comp_q > flush_desc_q.last_component ||
      flush_geom.height < TileHeightW'(2) || flush_geom.width == '0);

  always_comb begin
    flush_built = build_op(
      flush_end_q ? MODE_END : MODE_FLUSH,
      flush_comp_q,
      flush_geom,
      flush_desc_q.filter,
      flush_desc_q.deepest,
      flush_desc_q.resolution,
      flush_bank_q,
      flush_word_q,
      1'b0,
      '0,
      low_y_q[flush_bank_q][flush_comp_q],
      high_y_q[flush_bank_q][flush_comp_q],
      flush_low_q,
      flush_line_q,
      input_word,
      input_fill
    );
    flush_allow = allow_of(flush_filter97);
    flush_hazard = hazard_of(flush_built.op);
  end

  assign flush_solo = flush_end_q || flush_geom.width == TileWidthW'(1);
  assign flush_turn = flush_active_q && phase_q == flush_bank_q;
  assign flush_decide = flush_turn && flush_allow && row_free && !(flush_solo && settle_q != '0);
  assign flush_issue = flush_decide && (flush_end_q || !flush_skip &&
      !(flush_filter97 && flush_built.line_skip) && !flush_hazard);

  // A 9/7 virtual line ends with its last word or is skipped whole
  assign flush_next97 = flush_decide && !flush_end_q && !flush_skip &&
      (flush_built.line_skip || flush_issue && flush_built.flush_line_done);

  // With OVERLAP the two contexts take cycles of opposite parity, and without
  // it the data context waits for the flush, so they never start together
  assign issue = data_issue || flush_issue;
  assign decided = flush_issue ? flush_built.op : data_built.op;

  // ---------------------------------------------------------------------
  // Sequencing and counters

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q         <= 1'b0;
      word_index_q   <= '0;
      flush_active_q <= 1'b0;
      flush_end_q    <= 1'b0;
      flush_bank_q   <= 1'b0;
      flush_comp_q   <= '0;
      flush_low_q    <= 1'b0;
      flush_line_q   <= '0;
      flush_word_q   <= '0;
      for (int c = 0; c < 2 ** ComponentW; c++) begin
        line_count_q[c] <= '0;
        for (int b = 0; b < 2; b++) begin
          low_y_q[b][c]  <= '0;
          high_y_q[b][c] <= '0;
        end
      end
    end else begin
      // Data lines
      if (data_issue) begin
        word_index_q <= data_built.line_done ? '0 : word_index_q + 1'b1;
        if (data_built.line_done) begin
          line_count_q[data_comp] <= line_count_q[data_comp] + 1'b1;
          if (data_built.op.emit && data_built.op.tag.high) begin
            high_y_q[bank_q][data_comp] <= high_y_q[bank_q][data_comp] + 1'b1;
          end
          if (data_built.op.emit && !data_built.op.tag.high) begin
            low_y_q[bank_q][data_comp] <= low_y_q[bank_q][data_comp] + 1'b1;
          end
        end
      end

      // The tile's lines are in: its flush takes over the bank and the
      // descriptor, and the next tile starts on the other bank
      if (tile_switch) begin
        flush_active_q <= 1'b1;
        flush_end_q    <= 1'b0;
        flush_bank_q   <= bank_q;
        flush_comp_q   <= '0;
        flush_low_q    <= 1'b0;
        flush_line_q   <= '0;
        flush_word_q   <= '0;
        bank_q         <= OVERLAP ? !bank_q : bank_q;
        word_index_q   <= '0;
        for (int c = 0; c < 2 ** ComponentW; c++) line_count_q[c] <= '0;
      end

      // Flush lines
      if (flush_decide && !flush_end_q) begin
        if (flush_skip) begin
          flush_low_q  <= 1'b0;
          flush_line_q <= '0;
          if (flush_comp_q >= flush_desc_q.last_component) flush_end_q <= 1'b1;
          else flush_comp_q <= flush_comp_q + 1'b1;
        end else if (flush_filter97) begin
          if (flush_issue) flush_word_q <= flush_built.flush_line_done ? '0 : flush_word_q + 1'b1;
          if (flush_issue && flush_built.flush_line_done && flush_built.op.emit) begin
            if (flush_built.op.tag.high) begin
              high_y_q[flush_bank_q][flush_comp_q] <= high_y_q[flush_bank_q][flush_comp_q] + 1'b1;
            end else begin
              low_y_q[flush_bank_q][flush_comp_q] <= low_y_q[flush_bank_q][flush_comp_q] + 1'b1;
            end
          end
          if (flush_next97) begin
            flush_line_q <= flush_line_q + 1'b1;
            if (flush_line_q == 2'd3) begin
              if (flush_comp_q >= flush_desc_q.last_component) flush_end_q <= 1'b1;
              else flush_comp_q <= flush_comp_q + 1'b1;
            end
          end
        end else if (flush_issue) begin
          flush_word_q <= flush_built.flush_line_done ? '0 : flush_word_q + 1'b1;
          if (flush_built.flush_line_done) begin
            if (flush_low_q) begin
              low_y_q[flush_bank_q][flush_comp_q] <= low_y_q[flush_bank_q][flush_comp_q] + 1'b1;
            end else begin
              high_y_q[flush_bank_q][flush_comp_q] <= high_y_q[flush_bank_q][flush_comp_q] + 1'b1;
            end
            flush_low_q <= !flush_low_q;
            if (flush_low_q) begin
              if (flush_comp_q >= flush_desc_q.last_component) flush_end_q <= 1'b1;
              else flush_comp_q <= flush_comp_q + 1'b1;
            end
          end
        end
      end

      // The token leaves and frees the bank for the tile after next
      if (flush_issue && flush_end_q) begin
        flush_active_q <= 1'b0;
        flush_end_q    <= 1'b0;
        for (int c = 0; c < 2 ** ComponentW; c++) begin
          low_y_q[flush_bank_q][c]  <= '0;
          high_y_q[flush_bank_q][c] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_desc_q <= '0;
    else if (tile_switch) flush_desc_q <= desc;
  end

  // Write history, one entry a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_hist_valid_q <= '0;
    end else begin
      write_hist_valid_q <= {
        write_hist_valid_q[HazardDepth-2:0], issue && (decided.write_temporal || decided.write_data)
      };
    end
  end

  always_ff @(posedge clk) begin
    write_hist_addr_q[0] <= {decided.bank, decided.addr};
    for (int i = 1; i < HazardDepth; i++) write_hist_addr_q[i] <= write_hist_addr_q[i-1];
  end

  // Pacing. The row stage takes a word every other cycle. It flushes a 9/7
  // line's last pairs under the next line's first word, except after an
  // odd-start line that ends on a full word, which needs one more idle word
  // slot. A tile-end token or a one-sample line has the row stage's slot to
  // itself, so it waits two idle word slots after a 9/7 line.
  assign row_free = row_wait_q == '0;
  assign weight = issue && decided.tag.filter == FILTER_97 && decided.emit ?
      2'd1 + 2'(decided.tag.line_last) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_wait_q <= '0;
      settle_q   <= '0;
      drain_q    <= '0;
      busy53_q   <= '0;
      reserve_q  <= '0;
      for (int i = 0; i < RELEASE_97; i++) release_q[i] <= '0;
    end else begin
      if (issue && decided.emit) begin
        row_wait_q <= decided.tag.filter == FILTER_97 && decided.tag.line_last &&
            decided.tag.x_odd && decided.tag.fill == 2'd3 ? RowWaitGap : RowWaitWord;
      end else if (row_wait_q != '0) begin
        row_wait_q <= row_wait_q - 1'b1;
      end
      if (issue && decided.tag.filter == FILTER_97 && decided.emit && decided.tag.line_last) begin
        settle_q <= RowWaitSolo;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (issue && decided.tag.filter == FILTER_97) drain_q <= 6'(DRAIN_97);
      else if (drain_q != '0) drain_q <= drain_q - 1'b1;
      if (issue && decided.tag.filter == FILTER_53) busy53_q <= 5'd20;
      else if (busy53_q != '0) busy53_q <= busy53_q - 1'b1;
      release_q[0] <= weight;
      for (int i = 1; i < RELEASE_97; i++) release_q[i] <= release_q[i-1];
      reserve_q <= reserve_q + ReserveW'(weight) - ReserveW'(release_q[RELEASE_97-1]);
    end
  end

  // ---------------------------------------------------------------------
  // Pipeline

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LastStage-1:0], issue};
  end

  always_ff @(posedge clk) begin
    if (issue) op_q <= decided;
    v1_q <= op_q;
    v2_q <= v1_q;
    v3_q <= v2_q;
    v4_q <= v3_q;
    v5_q <= v4_q;
    v6_q <= v5_q;
    deep_q[0] <= v6_q;
    for (int i = 1; i < DeepStages; i++) deep_q[i] <= deep_q[i-1];
  end

  assign write97 = deep_q[WriteStage97-7];
  assign last97  = deep_q[LastStage-7];

  // 5/3 lifting
  fj_dwt_vert53 u_vert53 (
      .clk           (clk),
      .temporal_rdata(temporal_rdata),
      .data_rdata    (data_rdata),
      .read_temporal (v1_q.read_temporal),
      .read_data     (v1_q.read_data),
      .sample_predict(v1_q.tag.sample),
      .b_from_input  (v1_q.b_from_input),
      .c_from_even   (v1_q.c_from_even),
      .f_from_old    (v3_q.f_from_old),
      .g_from_old    (v3_q.g_from_old),
      .out_sel       (v6_q.out_sel),
      .sample_out    (v6_q.tag.sample),
      .high_new      (high_new53),
      .out_word      (out_word53)
  );

  // Steps whose results are used, which alone may report saturation. Only
  // an even word lifts (it writes the column state). Step A's target is the
  // line that the word reads from the data buffer. A later step's target is
  // the previous neighbour of the step before it and the next neighbour of
  // the step after it, so it lies in the column where neither is mirrored.
  // These come from the op in the pipeline, off the paths of the decision.
  logic used_a;
  logic used_b;
  logic used_c;
  logic used_d;
  logic used_low;
  logic used_high;

  assign used_a = v5_q.read_data;
  assign used_b = deep_q[StageC-7].write_temporal && !deep_q[StageC-7].mirror[MirrorAPrev] &&
      !deep_q[StageC-7].mirror[MirrorCNext];
  assign used_c = deep_q[StageD-7].write_temporal && !deep_q[StageD-7].mirror[MirrorBPrev] &&
      !deep_q[StageD-7].mirror[MirrorDNext];
  assign used_d = deep_q[StageScale-7].write_temporal && !deep_q[StageScale-7].mirror[MirrorCPrev];
  assign used_low = last97.write_temporal && last97.emit;
  assign used_high = last97.emit && last97.out_sel == OUT_HIGH_OLD;

  // 9/7 lifting
  fj_dwt_vert97 u_vert97 (
      .clk           (clk),
      .temporal_rdata(temporal_rdata),
      .data_rdata    (data_rdata),
      .read_temporal (v1_q.read_temporal),
      .read_data     (v1_q.read_data),
      .sample_lift   (v2_q.tag.sample),
      .sample_write  (write97.tag.sample),
      .sample_out    (last97.tag.sample),
      .mirror_a      (v2_q.mirror[MirrorANext:MirrorAPrev]),
      .mirror_b      (v5_q.mirror[MirrorBNext:MirrorBPrev]),
      .mirror_c      (deep_q[StageC-7].mirror[MirrorCNext:MirrorCPrev]),
      .mirror_d      (deep_q[StageD-7].mirror[MirrorDNext:MirrorDPrev]),
      .used_a        (used_a),
      .used_b        (used_b),
      .used_c        (used_c),
      .used_d        (used_d),
      .used_low      (used_low),
      .used_high     (used_high),
      .out_sel       (last97.out_sel),
      .temporal_wdata(temporal_wdata97),
      .out_word      (out_word97),
      .clip          (clip97)
  );

  // Saturation per tile, reported with its tile-end token. A word that
  // emits nothing counts as well, and with OVERLAP such words of the next
  // tile run during the flush on the other bank, so each bank keeps its own.
  logic [1:0] clip_bank_q;
  logic       word97_done;

  assign word97_done = valid_q[LastStage] && last97.tag.filter == FILTER_97;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_bank_q <= '0;
      clip        <= 1'b0;
    end else begin
      clip <= word97_done && last97.tag.tile_end && clip_bank_q[last97.bank];
      if (word97_done && last97.tag.tile_end) clip_bank_q[last97.bank] <= 1'b0;
      else if (word97_done && clip97) clip_bank_q[last97.bank] <= 1'b1;
    end
  end

  // Output word
  always_ff @(posedge clk) begin
    if (valid_q[LastStage] && last97.tag.filter == FILTER_97 && last97.emit) begin
      out_q        <= last97.tag;
      out_q.sample <= out_word97;
    end else if (valid_q[6] && v6_q.tag.filter == FILTER_53 && v6_q.emit) begin
      out_q        <= v6_q.tag;
      out_q.sample <= out_word53;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else
      out_valid_q <= valid_q[6] && v6_q.tag.filter == FILTER_53 && v6_q.emit ||
        valid_q[LastStage] && last97.tag.filter == FILTER_97 && last97.emit;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;


  // ---------------------------------------------------------------------
  // Line buffers. A bank is read in the cycle after its word's decision and
  // written from the v5 stage for 5/3 or the write stage for 9/7, in cycles
  // of its own parity. 5/3 and 9/7 never write in one cycle, because a 5/3
  // word only starts once the 9/7 words have drained. Both banks share the
  // write data, since the other bank is then reading.

  logic write53;
  logic write97_valid;

  assign write53 = valid_q[5] && v5_q.tag.filter == FILTER_53;
  assign write97_valid = valid_q[WriteStage97] && write97.tag.filter == FILTER_97;
  assign data_wdata = write97_valid ? write97.tag.sample : v5_q.tag.sample;

  always_comb begin
    temporal_wdata = '0;
    temporal_wdata[TemporalEven] = v5_q.tag.sample;
    temporal_wdata[TemporalHigh] = high_new53;
    if (write97_valid) temporal_wdata = temporal_wdata97;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    if (b < Banks) begin : g_ram
      assign temporal_we[b] = write53 && v5_q.write_temporal && v5_q.bank == 1'(b) ||
          write97_valid && write97.write_temporal && write97.bank == 1'(b);
      assign temporal_ce[b] = temporal_we[b] || valid_q[0] && op_q.read_temporal && op_q.bank == 1'(b);
      assign temporal_addr[b] = !temporal_we[b] ? op_q.addr : write97_valid ? write97.addr : v5_q.addr;
      assign data_we[b] = write53 && v5_q.write_data && v5_q.bank == 1'(b) ||
          write97_valid && write97.write_data && write97.bank == 1'(b);
      assign data_ce[b] = data_we[b] || valid_q[0] && op_q.read_data && op_q.bank == 1'(b);
      assign data_addr[b] = !data_we[b] ? op_q.addr : write97_valid ? write97.addr : v5_q.addr;

      fj_ram_sp #(
          .DEPTH(Depth),
          .WIDTH(TemporalW)
      ) u_temporal (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (temporal_ce[b]),
          .we   (temporal_we[b]),
          .addr (temporal_addr[b]),
          .wdata(temporal_wdata),
          .rdata(temporal_bank_rdata[b])
      );

      fj_ram_sp #(
          .DEPTH(Depth),
          .WIDTH(DataW)
      ) u_data (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (data_ce[b]),
          .we   (data_we[b]),
          .addr (data_addr[b]),
          .wdata(data_wdata),
          .rdata(data_bank_rdata[b])
      );
    end else begin : g_none
      assign temporal_we[b] = 1'b0;
      assign temporal_ce[b] = 1'b0;
      assign temporal_addr[b] = '0;
      assign temporal_bank_rdata[b] = '0;
      assign data_we[b] = 1'b0;
      assign data_ce[b] = 1'b0;
      assign data_addr[b] = '0;
      assign data_bank_rdata[b] = '0;
    end
  end

  // Read data of the bank the word at v1 read
  assign temporal_rdata = temporal_bank_rdata[v1_q.bank];
  assign data_rdata = data_bank_rdata[v1_q.bank];

endmodule
