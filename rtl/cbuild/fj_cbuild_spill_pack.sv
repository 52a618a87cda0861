// Packs quantized beats into the beats of each block column's current
// group. A beat is split in two where it straddles a block column. Each
// column keeps its partial beat and position in a state RAM that we read,
// update and write back, with the two most recent updates forwarded, so beats
// of one column can follow each other every cycle. Finished beats and their
// DRAM addresses go to a small FIFO, and a beat is only taken in when that
// FIFO has room for everything already in flight, so the pipeline never stalls.
// The block index of each piece is formed from its position alongside, so the
// column state holds no index, and the region address joins the beat two
// stages after the merge.
module fj_cbuild_spill_pack
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  logic                           block_32,
    input  addr_t                          coef_base,
    input  logic                           coef_valid,
    output logic                           coef_ready,
    input  quant_beat_t                    coef,
    output subband_id_t                    lookup_id,
    input  subband_entry_t                 lookup_entry,
    input  resolution_grid_t [MaxLevels:0] grids,
    output logic                           tile_last_taken,
    output logic                           idle,
    output logic                           entry_valid,
    input  logic                           entry_ready,
    output beat_entry_t                    entry
);

  // Seven pieces can be in flight. Ten entries keep a piece issued every
  // cycle while the stage takes one entry a cycle, and stay in flops.
  localparam int unsigned EntryDepth = 10;
  localparam int unsigned EntryCountW = $clog2(EntryDepth + 1);
  localparam int unsigned InFlightW = 3;
  localparam int unsigned ColumnXW = TileWidthW + 1;

  // Stage A: quantized beat
  logic                                 a_load;
  logic                                 a_done;
  logic                                 a_valid_q;
  logic                                 a_phase_q;
  coef_word_t                           a_word_q         [2];
  logic                                 a_two_q;
  logic             [   ComponentW-1:0] a_component_q;
  logic             [       LevelW-1:0] a_resolution_q;
  band_e                                a_band_q;
  logic             [SubbandIndexW-1:0] a_index_q;
  logic             [   TileWidthW-1:0] a_x_q;
  logic             [  TileHeightW-1:0] a_y_q;
  logic                                 a_row_last_q;
  logic                                 a_tile_last_q;
  logic             [SubbandIndexW-1:0] index_in;
  resolution_grid_t                     a_grid;
  logic             [              5:0] a_mask_x;
  logic             [              5:0] a_column_x;
  logic                                 straddle;
  logic                                 first_half;
  logic                                 second_half;
  logic                                 issue;
  logic                                 credit_ok;

  // Stage B: piece with its subband entry
  logic                                 b_valid_q;
  coef_word_t                           b_word_q         [2];
  logic                                 b_two_q;
  logic             [   ComponentW-1:0] b_component_q;
  logic             [       LevelW-1:0] b_resolution_q;
  band_e                                b_band_q;
  logic             [   TileWidthW-1:0] b_x_q;
  logic             [  TileHeightW-1:0] b_y_q;
  logic                                 b_row_last_q;
  logic                                 b_tile_last_q;
  subband_entry_t                       b_entry_q;
  resolution_grid_t                     b_grid_q;
  logic             [              5:0] b_mask_x;
  logic             [              5:0] b_mask_y;
  logic             [     ColumnXW-1:0] b_column_x;
  logic             [              5:0] b_segment_next;
  logic             [              5:0] b_row_in_block;
  logic                                 b_segment_end;
  logic                                 b_block_row_last;

  // Stage C: column found
  logic                                 c_valid_q;
  coef_word_t                           c_word_q         [2];
  logic                                 c_two_q;
  logic             [ ColumnCountW-1:0] c_column_q;
  logic                                 c_fresh_q;
  logic                                 c_block_end_q;
  group_meta_t                          c_meta_q;
  column_slot_t                         c_slot_base_q;
  column_slot_t                         c_slot;
  logic                                 c_forward_first;
  logic                                 c_forward_second;
  logic                                 state_read;

  // Stage M: merge
  logic                                 m_valid_q;
  coef_word_t                           m_word_q         [2];
  logic                                 m_two_q;
  column_slot_t                         m_slot_q;
  logic                                 m_fresh_q;
  logic                                 m_forward1_q;
  logic                                 m_forward2_q;
  logic                                 m_block_end_q;
  group_meta_t                          m_meta_q;
  column_state_t                        ram_state;
  column_state_t                        state_in;
  column_state_t                        state_next;
  logic             [   PieceBitsW-1:0] piece_bits;
  logic             [      WindowW-1:0] window;
  logic             [          FillW:0] total;
  logic                                 complete;
  logic                                 emit;
  logic                                 second;
  logic                                 end_first;
  logic             [   BeatIndexW-1:0] next_beat;
  logic             [  GroupIndexW-1:0] next_group;

  // Update write-back and forwarding
  logic                                 w1_valid_q;
  column_slot_t                         w1_slot_q;
  column_state_t                        w1_state_q;
  column_state_t                        w2_state_q;

  // Stage N: offsets
  logic                                 n_valid_q;
  column_slot_t                         n_slot_q;
  logic                                 n_second_q;
  logic             [     AxiDataW-1:0] n_data_first_q;
  logic             [     AxiDataW-1:0] n_data_second_q;
  logic             [   BeatIndexW-1:0] n_beat_q;
  logic                                 n_end_first_q;
  logic             [  GroupIndexW-1:0] n_group_q;
  group_meta_t                          n_meta_q;
  logic             [  GroupIndexW-1:0] n_group_next;

  // Stages O, P and Q: group offsets, waiting for the block's region offset
  typedef struct packed {
    column_slot_t          slot;
    logic                  second;
    logic [AxiDataW-1:0]   data_first;
    logic [AxiDataW-1:0]   data_second;
    logic [BeatIndexW-1:0] beat_first;
    logic [BeatIndexW-1:0] beat_second;
    logic                  end_first;
    addr_t                 group_offset;
    addr_t                 next_offset;
    group_meta_t           meta;
  } tail_t;

  logic                          o_valid_q;
  logic                          p_valid_q;
  logic                          q_valid_q;
  tail_t                         o_tail_q;
  tail_t                         p_tail_q;
  tail_t                         q_tail_q;
  addr_t                         region_offset;
  addr_t                         q_addr_first;
  addr_t                         q_addr_next;
  beat_entry_t                   q_entry;

  logic        [EntryCountW-1:0] entry_count;
  logic        [  InFlightW-1:0] in_flight;

  // Stage A
  assign coef_ready = enable && (!a_valid_q || a_done);
  assign a_load = coef_valid && coef_ready;
  assign index_in = coef.resolution == '0 ? '0 :
      SubbandIndexW'({coef.resolution - 1'b1, 1'b0} + (coef.resolution - 1'b1) + coef.band);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_phase_q <= 1'b0;
    end else begin
      if (a_load) a_valid_q <= 1'b1;
      else if (a_done) a_valid_q <= 1'b0;
      if (a_done) a_phase_q <= 1'b0;
      else if (issue && straddle) a_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_word_q[0]    <= coef.word[0];
      a_word_q[1]    <= coef.word[1];
      a_two_q        <= coef.second_valid;
      a_component_q  <= coef.component;
      a_resolution_q <= coef.resolution;
      a_band_q       <= coef.band;
      a_index_q      <= index_in;
      a_x_q          <= coef.x;
      a_y_q          <= coef.y;
      a_row_last_q   <= coef.row_last;
      a_tile_last_q  <= coef.tile_last;
    end
  end

  assign tile_last_taken = a_load && coef.tile_last;

  // Column straddle, split into two one-word pieces
  assign lookup_id = {a_component_q, a_index_q};
  assign a_grid = grids[resolution_slot(a_resolution_q)];
  assign a_mask_x = 6'((7'd1 << a_grid.block_x) - 1'b1);
  assign a_column_x = a_x_q[5:0] + lookup_entry.x_offset[5:0];
  assign straddle = a_two_q && (a_column_x & a_mask_x) == a_mask_x;
  assign first_half = straddle && !a_phase_q;
  assign second_half = straddle && a_phase_q;
  assign credit_ok = (EntryCountW + 1)'(entry_count) + (EntryCountW + 1)'(in_flight) <
      (EntryCountW + 1)'(EntryDepth);
  assign issue = a_valid_q && credit_ok;
  assign a_done = issue && !first_half;

  // Stage B
  always_ff @(posedge clk) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= issue;
  end

  always_ff @(posedge clk) begin
    b_word_q[0]    <= second_half ? a_word_q[1] : a_word_q[0];
    b_word_q[1]    <= straddle ? '0 : a_word_q[1];
    b_two_q        <= a_two_q && !straddle;
    b_component_q  <= a_component_q;
    b_resolution_q <= a_resolution_q;
    b_band_q       <= a_band_q;
    b_x_q          <= a_x_q + TileWidthW'(second_half);
    b_y_q          <= a_y_q;
    b_row_last_q   <= a_row_last_q && !first_half;
    b_tile_last_q  <= a_tile_last_q && !first_half;
    b_entry_q      <= lookup_entry;
    b_grid_q       <= a_grid;
  end

  assign b_mask_x = 6'((7'd1 << b_grid_q.block_x) - 1'b1);
  assign b_mask_y = 6'((7'd1 << b_grid_q.block_y) - 1'b1);
  assign b_column_x = ColumnXW'(b_x_q) + ColumnXW'(b_entry_q.x_offset[5:0] & b_mask_x);
  assign b_segment_next = b_column_x[5:0] + (b_two_q ? 6'd2 : 6'd1);
  assign b_segment_end = (b_segment_next & b_mask_x) == '0 || b_row_last_q;
  assign b_row_in_block = (b_y_q[5:0] + b_entry_q.y_offset[5:0]) & b_mask_y;
  assign b_block_row_last = b_row_in_block == b_mask_y || b_y_q == b_entry_q.last_row;

  // Region offset of the piece's block, in step with stage Q
  fj_cbuild_spill_index u_index (
      .clk          (clk),
      .block_32     (block_32),
      .x            (b_x_q),
      .y            (b_y_q),
      .first_block  (b_entry_q.first_block),
      .columns      (b_entry_q.columns),
      .rows         (b_entry_q.rows),
      .x_offset     (b_entry_q.x_offset),
      .y_offset     (b_entry_q.y_offset),
      .grid         (b_grid_q),
      .region_offset(region_offset)
  );

  // Stage C
  always_ff @(posedge clk) begin
    if (!rst_n) c_valid_q <= 1'b0;
    else c_valid_q <= b_valid_q;
  end

  always_ff @(posedge clk) begin
    c_word_q[0] <= b_word_q[0];
    c_word_q[1] <= b_word_q[1];
    c_two_q <= b_two_q;
    c_column_q <= ColumnCountW'(b_column_x >> b_grid_q.block_x);
    c_fresh_q <= (b_y_q == '0 || b_row_in_block == '0) &&
        (b_x_q == '0 || (b_column_x[5:0] & b_mask_x) == '0);
    c_block_end_q <= b_segment_end && b_block_row_last;
    c_meta_q <= '{
        progress: b_segment_end && b_block_row_last && b_row_last_q,
        tile_end: b_tile_last_q,
        component: b_component_q,
        resolution: b_resolution_q,
        band: b_band_q,
        rows_done: RowCountW'(b_y_q) + 1'b1
    };
    c_slot_base_q <= b_entry_q.slot_base;
  end

  // The state comes from the RAM unless the piece starts its column or one of
  // the two updates ahead of it is for the same column. Those updates may not
  // have reached the RAM yet, so they are forwarded, and the RAM is not read.
  assign c_slot = c_slot_base_q + StageColumnW'(c_column_q);
  assign c_forward_first = m_valid_q && m_slot_q == c_slot;
  assign c_forward_second = w1_valid_q && w1_slot_q == c_slot;
  assign state_read = c_valid_q && !c_fresh_q && !c_forward_first && !c_forward_second;

  fj_ram_1r1w #(
      .DEPTH(StageColumns),
      .WIDTH($bits(column_state_t))
  ) u_state_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (state_read),
      .read_addr (c_slot),
      .read_data (ram_state),
      .write_en  (w1_valid_q),
      .write_addr(w1_slot_q),
      .write_data(w1_state_q)
  );

  // Stage M
  always_ff @(posedge clk) begin
    if (!rst_n) m_valid_q <= 1'b0;
    else m_valid_q <= c_valid_q;
  end

  always_ff @(posedge clk) begin
    m_word_q[0]   <= c_word_q[0];
    m_word_q[1]   <= c_word_q[1];
    m_two_q       <= c_two_q;
    m_slot_q      <= c_slot;
    m_fresh_q     <= c_fresh_q;
    m_forward1_q  <= c_forward_first;
    m_forward2_q  <= c_forward_second;
    m_block_end_q <= c_block_end_q;
    m_meta_q      <= c_meta_q;
  end

  // Column state, newest first. A write and a read of one word in the same
  // cycle return undefined data, so the update two beats back is forwarded too.
  always_comb begin
    if (m_fresh_q) begin
      state_in = '0;
    end else if (m_forward1_q) begin
      state_in = w1_state_q;
    end else if (m_forward2_q) begin
      state_in = w2_state_q;
    end else begin
      state_in = ram_state;
    end
  end

  // Barrel placement of the piece above the partial beat. Bits above the fill
  // are always zero, so the words are ORed in.
  assign piece_bits = {m_word_q[1], m_word_q[0]};
  assign window = {{PieceBitsW{1'b0}}, state_in.partial} | (WindowW'(piece_bits) << state_in.fill);
  assign total = {1'b0, state_in.fill} + (m_two_q ? (FillW + 1)'(PieceBitsW) : (FillW + 1)'(CoefWordW));
  assign complete = total[FillW];

  // Beats out
  assign next_beat = state_in.beat == BeatIndexW'(GroupBeats - 1) ? '0 : state_in.beat + 1'b1;
  assign next_group = state_in.beat == BeatIndexW'(GroupBeats - 1) ? state_in.group + 1'b1 :
      state_in.group;
  assign emit = complete || m_block_end_q;
  assign second = complete && m_block_end_q && total[FillW-1:0] != '0;
  assign end_first = complete ?
      (state_in.beat == BeatIndexW'(GroupBeats - 1) || (m_block_end_q && total[FillW-1:0] == '0)) :
      m_block_end_q;

  // Column state update
  always_comb begin
    state_next = state_in;
    if (m_block_end_q) begin
      state_next = '0;
    end else if (complete) begin
      state_next.partial = AxiDataW'(window[WindowW-1:AxiDataW]);
      state_next.fill    = total[FillW-1:0];
      state_next.beat    = next_beat;
      state_next.group   = next_group;
    end else begin
      state_next.partial = window[AxiDataW-1:0];
      state_next.fill    = total[FillW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    w1_slot_q  <= m_slot_q;
    w1_state_q <= state_next;
    w2_state_q <= w1_state_q;
  end

  // Stage N
  always_ff @(posedge clk) begin
    if (!rst_n) n_valid_q <= 1'b0;
    else n_valid_q <= m_valid_q && emit;
  end

  always_ff @(posedge clk) begin
    n_slot_q        <= m_slot_q;
    n_second_q      <= second;
    n_data_first_q  <= window[AxiDataW-1:0];
    n_data_second_q <= AxiDataW'(window[WindowW-1:AxiDataW]);
    n_beat_q        <= state_in.beat;
    n_end_first_q   <= end_first;
    n_group_q       <= state_in.group;
    n_meta_q        <= m_meta_q;
  end

  assign n_group_next = n_group_q + 1'b1;

  // Stage O
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid_q <= 1'b0;
      p_valid_q <= 1'b0;
      q_valid_q <= 1'b0;
    end else begin
      o_valid_q <= n_valid_q;
      p_valid_q <= o_valid_q;
      q_valid_q <= p_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    o_tail_q <= '{
        slot: n_slot_q,
        second: n_second_q,
        data_first: n_data_first_q,
        data_second: n_data_second_q,
        beat_first: n_beat_q,
        beat_second: n_end_first_q ? '0 : n_beat_q + 1'b1,
        end_first: n_end_first_q,
        group_offset: (addr_t'(n_group_q) << 7) + (addr_t'(n_group_q) << 4),
        next_offset: (addr_t'(n_group_next) << 7) + (addr_t'(n_group_next) << 4),
        meta: n_meta_q
    };
    p_tail_q <= o_tail_q;
    q_tail_q <= p_tail_q;
  end

  // Stage Q: addresses
  assign q_addr_first = coef_base + region_offset + q_tail_q.group_offset;
  assign q_addr_next = coef_base + region_offset + q_tail_q.next_offset;

  assign q_entry = '{
          slot: q_tail_q.slot,
          second: q_tail_q.second,
          data_first: q_tail_q.data_first,
          data_second: q_tail_q.data_second,
          beat_first: q_tail_q.beat_first,
          beat_second: q_tail_q.beat_second,
          end_first: q_tail_q.end_first,
          addr_first: q_addr_first,
          addr_second: q_tail_q.end_first ? q_addr_next : q_addr_first,
          meta: q_tail_q.meta
      };

  // Beat entries. The credit check at stage A leaves room for every piece
  // in flight, so the push never meets a full FIFO.
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(EntryDepth)
  ) u_entry_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (q_valid_q),
      .in_ready   (),
      .in_data    (q_entry),
      .out_valid  (entry_valid),
      .out_ready  (entry_ready),
      .out_data   (entry),
      .count      (entry_count),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign in_flight = InFlightW'(b_valid_q) + InFlightW'(c_valid_q) + InFlightW'(m_valid_q) +
      InFlightW'(n_valid_q) + InFlightW'(o_valid_q) + InFlightW'(p_valid_q) + InFlightW'(q_valid_q);
  assign idle = !a_valid_q && in_flight == '0;

endmodule
