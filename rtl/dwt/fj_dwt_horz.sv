// Row lifting of one level. Words from the column stage are split into two
// beats, and each beat after a line's first issues one slot that finishes
// one sample pair: the low and the high sample of the pair before it. The
// pairing follows the absolute coordinate, so on an odd start the high
// sample leads. The last pair of a line is finished by a flush slot, which
// shares its cycle with the next line's first beat or takes an idle one.
// Each slot runs down five stages with one add each.
module fj_dwt_horz
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_valid,
    // The filter has chosen this engine already
    /* verilator lint_off UNUSEDSIGNAL */
    input  vword_t in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   out_valid,
    output hout_t  out_data
);

  // Line tags held while its beats go through
  typedef struct packed {
    logic [ComponentW-1:0]  component;
    logic                   high;
    logic [TileHeightW-1:0] y;
    logic                   band_last;
    logic                   x_odd;
    logic                   deepest;
    logic [LevelW-1:0]      resolution;
  } line_tag_t;

  // One beat of a word
  typedef struct packed {
    sample_t   a;
    sample_t   b;
    logic      b_valid;
    logic      first;
    logic      last;
    line_tag_t tag;
  } beat_t;

  // One slot
  typedef struct packed {
    sample_t   p;
    sample_t   q;
    sample_t   r;
    sample_t   s;
    sample_t   a0;
    logic      b_valid;
    logic      first_pair;
    logic      mirror_high;
    logic      pass;
    logic      low_valid;
    logic      high_valid;
    logic      row_end;
    logic      low_row_end;
    logic      high_row_end;
    logic      tile_end;
    line_tag_t tag;
  } slot_t;

  // Beat select
  logic          second_valid_q;
  beat_t         second_q;
  logic          end_valid_q;
  beat_t         beat;
  logic          beat_valid;
  beat_t         first_beat;
  beat_t         second_beat;
  logic          in_end;

  // Line state
  logic          flush_pending_q;
  logic          first_pair_q;
  // Line flags of the held beat have done their work on arrival
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t         prev_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots
  slot_t         slot;
  logic          slot_valid;
  // Slot fields fall out of use stage by stage
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t         s1_q;
  slot_t         s2_q;
  slot_t         s3_q;
  slot_t         s4_q;
  slot_t         s5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [4:0] valid_q;
  sample_t       s2_half_q;
  sample_t       s2_side_q;
  sample_t       s3_new_q;
  sample_t       s3_side_q;
  sample_t       s4_pair_q;
  sample_t       s4_high_q;
  sample_t       s5_quarter_q;
  sample_t       s5_high_q;
  sample_t       hprev_q;
  hout_t         out_q;
  logic          out_valid_q;

  // ---------------------------------------------------------------------
  // Beats. A word's second beat goes one cycle after its first, and the
  // column stage sends words at most every other cycle.

  always_comb begin
    first_beat.a              = in_data.sample[0];
    first_beat.b              = in_data.sample[1];
    first_beat.b_valid        = in_data.fill != 2'd0;
    first_beat.first          = in_data.line_first;
    first_beat.last           = in_data.line_last && in_data.fill <= 2'd1;
    first_beat.tag.component  = in_data.component;
    first_beat.tag.high       = in_data.high;
    first_beat.tag.y          = in_data.y;
    first_beat.tag.band_last  = in_data.band_last;
    first_beat.tag.x_odd      = in_data.x_odd;
    first_beat.tag.deepest    = in_data.deepest;
    first_beat.tag.resolution = in_data.resolution;
    second_beat               = first_beat;
    second_beat.a             = in_data.sample[2];
    second_beat.b             = in_data.sample[3];
    second_beat.b_valid       = in_data.fill == 2'd3;
    second_beat.first         = 1'b0;
    second_beat.last          = in_data.line_last;
  end

  assign in_end     = in_valid && in_data.tile_end;
  assign beat_valid = in_valid && !in_data.tile_end || second_valid_q;
  assign beat       = second_valid_q ? second_q : first_beat;

  always_ff @(posedge clk) begin
    if (in_valid) second_q <= second_beat;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
      end_valid_q    <= 1'b0;
    end else begin
      second_valid_q <= in_valid && !in_data.tile_end && in_data.fill >= 2'd2;
      end_valid_q    <= in_end;
    end
  end

  // ---------------------------------------------------------------------
  // Slot issue

  always_comb begin
    slot            = '0;
    slot.tag        = prev_q.tag;
    slot.a0         = prev_q.a;
    slot.b_valid    = prev_q.b_valid;
    slot.first_pair = first_pair_q;
    slot_valid      = 1'b0;

    if (end_valid_q) begin
      // The token's own tags, since no line may have come before it
      slot_valid    = 1'b1;
      slot.tile_end = 1'b1;
      slot.tag      = second_q.tag;
    end else if (flush_pending_q && (in_end || !beat_valid || beat.first)) begin
      // Last pair of the line, mirrored at its end
      slot_valid        = 1'b1;
      slot.row_end      = 1'b1;
      slot.low_row_end  = 1'b1;
      slot.high_row_end = 1'b1;
      slot.low_valid    = !prev_q.tag.x_odd || prev_q.b_valid;
      slot.high_valid   = prev_q.tag.x_odd || prev_q.b_valid;
      if (!prev_q.tag.x_odd) begin
        slot.p           = prev_q.b;
        slot.q           = prev_q.a;
        slot.r           = prev_q.a;
        slot.s           = prev_q.a;
        slot.mirror_high = !prev_q.b_valid;
        slot.pass        = !prev_q.b_valid && first_pair_q;
      end else begin
        slot.q           = prev_q.b;
        slot.s           = prev_q.b;
        slot.mirror_high = 1'b1;
      end
    end else if (beat_valid && !beat.first) begin
      slot_valid        = 1'b1;
      slot.low_valid    = 1'b1;
      slot.high_valid   = 1'b1;
      // On an odd-length line one band ends a slot before the flush
      slot.low_row_end  = beat.last && !beat.b_valid && prev_q.tag.x_odd;
      slot.high_row_end = beat.last && !beat.b_valid && !prev_q.tag.x_odd;
      if (!prev_q.tag.x_odd) begin
        slot.p = prev_q.b;
        slot.q = prev_q.a;
        slot.r = beat.a;
        slot.s = prev_q.a;
      end else begin
        slot.p = beat.a;
        slot.q = prev_q.b;
        slot.r = beat.b_valid ? beat.b : prev_q.b;
        slot.s = prev_q.b;
      end
    end
  end

  // Line state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
      first_pair_q    <= 1'b0;
    end else begin
      if (slot_valid && slot.row_end) flush_pending_q <= 1'b0;
      if (beat_valid) begin
        flush_pending_q <= beat.last;
        first_pair_q    <= beat.first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) prev_q <= beat;
  end

  // ---------------------------------------------------------------------
  // Lifting pipeline

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[3:0], slot_valid};
  end

  always_ff @(posedge clk) begin
    if (slot_valid) s1_q <= slot;
    s2_q <= s1_q;
    s3_q <= s2_q;
    s4_q <= s3_q;
    s5_q <= s4_q;
  end

  // Neighbour sum, and the first high sample of an odd-start line
  always_ff @(posedge clk) begin
    s2_half_q <= SampleW'((23'(s1_q.q) + 23'(s1_q.r)) >>> 1);
    s2_side_q <= s1_q.b_valid ? s1_q.a0 - s1_q.q : s1_q.a0 + s1_q.a0;
  end

  // Predict
  always_ff @(posedge clk) begin
    s3_new_q  <= s2_q.p - s2_half_q;
    s3_side_q <= s2_side_q;
  end

  // Update sum, with the mirrored or previous high sample
  always_ff @(posedge clk) begin
    automatic sample_t t;
    automatic sample_t g;
    if (s3_q.first_pair) t = s3_q.tag.x_odd ? s3_side_q : s3_new_q;
    else t = hprev_q;
    g = s3_q.mirror_high ? t : s3_new_q;
    s4_pair_q <= SampleW'(23'(t) + 23'(g));
    s4_high_q <= s3_q.tag.x_odd ? t : s3_new_q;
    if (valid_q[2]) hprev_q <= s3_new_q;
  end

  always_ff @(posedge clk) begin
    s5_quarter_q <= s4_q.pass ? '0 : SampleW'((23'(s4_pair_q) + 23'sd2) >>> 2);
    s5_high_q    <= s4_high_q;
  end

  // Output
  always_ff @(posedge clk) begin
    out_q.low_valid    <= s5_q.low_valid;
    out_q.low          <= s5_q.s + s5_quarter_q;
    out_q.high_valid   <= s5_q.high_valid;
    out_q.high         <= s5_high_q;
    out_q.low_row_end  <= s5_q.low_row_end;
    out_q.high_row_end <= s5_q.high_row_end;
    out_q.component    <= s5_q.tag.component;
    out_q.high_line    <= s5_q.tag.high;
    out_q.y            <= s5_q.tag.y;
    out_q.band_last    <= s5_q.tag.band_last;
    out_q.filter       <= FILTER_53;
    out_q.deepest      <= s5_q.tag.deepest;
    out_q.resolution   <= s5_q.tag.resolution;
    out_q.tile_end     <= s5_q.tile_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q[4];
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

endmodule
