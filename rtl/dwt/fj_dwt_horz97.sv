// 9/7 row lifting of one level. Words from the column stage are split into
// beats and regrouped into pairs on absolute coordinates (even sample
// first), so on an odd start the first pair holds only its odd sample. Each
// pair issues one slot that finishes the four lifting steps 1 to 4 samples
// behind it and leaves the low sample 4 and the high sample 3 behind its
// even sample. After a line's last pair two flush slots (and the odd start's
// last even sample) run on mirrored neighbours. A line's first pair issues no
// slot, and the slot after it uses only the first two steps, so the next line
// starts while the last one flushes. Its first slot shares a slot with the
// second flush slot, which uses only the last two steps.
module fj_dwt_horz97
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
    output hout_t  out_data,
    output logic   clip
);

  localparam int unsigned PositionW = TileWidthW + 2;
  localparam int unsigned SlotStages = 5 * StepStages + 1;

  typedef logic signed [PositionW-1:0] position_t;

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

  // Control of one slot as it runs down the steps
  typedef struct packed {
    logic [1:0] mirror_a;
    logic [1:0] mirror_b;
    logic [1:0] mirror_c;
    logic [1:0] mirror_d;
    logic       low_valid;
    logic       high_valid;
    logic       low_row_end;
    logic       high_row_end;
    logic       pass;
    sample_t    pass_sample;
    logic       tile_end;
    logic       used_a;
    logic       used_b;
    line_tag_t  tag;
  } slot_t;

  // Beat select
  logic                       second_valid_q;
  beat_t                      second_q;
  logic                       end_valid_q;
  beat_t                      beat;
  logic                       beat_valid;
  beat_t                      first_beat;
  beat_t                      second_beat;

  // Line state
  line_tag_t                  line_q;
  position_t                  position_q;
  sample_t                    carry_q;
  sample_t                    prev_even_q;
  sample_t                    prev_odd_q;
  logic      [           1:0] pending_q;
  logic                       tail_q;
  logic                       even_only_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       first_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Second flush slot of the line before
  logic                       drain_valid_q;
  line_tag_t                  drain_tag_q;
  position_t                  drain_at_q;
  logic                       drain_even_only_q;

  // Slot issue
  slot_t                      slot;
  logic                       slot_valid;
  logic                       pass_beat;
  logic                       pair_beat;
  logic                       line_slot;
  logic                       line_flush;
  logic                       drain_slot;
  logic                       drain_load;
  sample_t                    pair_even;
  sample_t                    pair_odd;
  logic                       pair_odd_valid;
  position_t                  position;
  logic                       even_only;
  logic                       last_pair;
  logic                       needs_tail;

  // Pipeline
  slot_t                      stage_q           [SlotStages];
  logic      [SlotStages-1:0] valid_q;
  sample_t                    even_q;
  sample_t                    prev_even_s1_q;
  sample_t                    prev_odd_s1_q;
  sample_t                    a_new;
  sample_t                    b_new;
  sample_t                    c_new;
  sample_t                    d_new;
  sample_t                    low;
  sample_t                    high;
  sample_t                    a_last_q;
  sample_t                    b_last_q;
  sample_t                    c_last_q;
  sample_t                    x_base_b;
  sample_t                    a_base_c;
  sample_t                    b_base_d;
  sample_t                    c_scale;
  logic                       clip_a;
  logic                       clip_b;
  logic                       clip_c;
  logic                       clip_d;
  logic                       clip_low;
  logic                       clip_high;
  hout_t                      out_q;
  logic                       out_valid_q;

  // ---------------------------------------------------------------------
  // Beats. A word's second beat goes one cycle after its first.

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
      end_valid_q    <= in_valid && in_data.tile_end;
    end
  end

  // ---------------------------------------------------------------------
  // Pairs on absolute coordinates. position is the even sample's offset from
  // the line start, -1 for the first pair of an odd start.

  always_comb begin
    if (!beat.tag.x_odd) begin
      pair_even      = beat.a;
      pair_odd       = beat.b;
      pair_odd_valid = beat.b_valid;
    end else begin
      pair_even      = carry_q;
      pair_odd       = beat.a;
      pair_odd_valid = 1'b1;
    end
    position   = beat.first ? -position_t'(beat.tag.x_odd) : position_q;
    needs_tail = beat.tag.x_odd && beat.b_valid;
    last_pair  = beat.last && !needs_tail;
  end

  // Flush slots are numbered 1 and 2 after the last pair. On an odd start the
  // line's last even sample gets a pair slot of its own before them. The
  // first pair of a line only loads the pair registers, because its slot
  // would compute targets before the line start alone. A step whose target
  // lies outside the line still runs, on whatever its registers hold, so
  // only the used steps may report saturation. Steps C and D are used
  // exactly when the slot leaves its high or low sample.
  function automatic slot_t line_control(position_t at, logic [1:0] flush_index, logic ends_even);
    slot_t control;
    control = '0;
    control.mirror_a = {flush_index != '0, at < position_t'(2)};
    control.mirror_b = {
      flush_index == 2'd2 || flush_index == 2'd1 && ends_even, at < position_t'(3)
    };
    control.mirror_c = {flush_index == 2'd2, at < position_t'(4)};
    control.mirror_d = {flush_index == 2'd2 && ends_even, at < position_t'(5)};
    control.used_a = at >= position_t'(1) && (flush_index == '0 || flush_index == 2'd1 && !ends_even);
    control.used_b = at >= position_t'(2) && flush_index != 2'd2;
    control.low_valid = at >= position_t'(4);
    control.high_valid = at >= position_t'(3) && !(flush_index == 2'd2 && ends_even);
    // The last low sample leaves with the last flush slot, the last high
    // sample one slot earlier when the line ends on an even coordinate
    control.low_row_end = flush_index == 2'd2;
    control.high_row_end = flush_index == 2'd2 && !ends_even || flush_index == 2'd1 && ends_even;
    return control;
  endfunction

  assign pass_beat  = beat_valid && beat.first && beat.last && !beat.b_valid;
  assign pair_beat  = beat_valid && !beat.first;
  assign line_flush = !end_valid_q && !pair_beat && !pass_beat && pending_q != '0;
  assign line_slot  = !end_valid_q && pair_beat || line_flush;
  assign drain_slot = !end_valid_q && !pass_beat && drain_valid_q;
  assign drain_load = line_flush && !tail_q;

  always_comb begin
    automatic slot_t line_part;
    automatic slot_t drain_part;
    slot       = '0;
    slot_valid = 1'b0;
    even_only  = 1'b0;
    drain_part = line_control(drain_at_q, 2'd2, drain_even_only_q);

    if (pair_beat) begin
      even_only = last_pair && !pair_odd_valid;
      line_part = line_control(position_q, 2'd0, even_only);
    end else begin
      line_part = line_control(position_q, tail_q ? 2'd0 : 2'd1, even_only_q);
    end

    if (end_valid_q) begin
      // The token's own tags, since no line may have come before it
      slot_valid    = 1'b1;
      slot.tile_end = 1'b1;
      slot.tag      = second_q.tag;
    end else if (pass_beat) begin
      // One-sample line: the low band keeps it, the high band doubles it
      slot_valid        = 1'b1;
      slot.pass         = 1'b1;
      slot.pass_sample  = beat.a;
      slot.low_valid    = !beat.tag.x_odd;
      slot.high_valid   = beat.tag.x_odd;
      slot.low_row_end  = 1'b1;
      slot.high_row_end = 1'b1;
      slot.tag          = beat.tag;
    end else if (drain_slot) begin
      // The first two steps belong to the line's first slot, if one runs
      // alongside
      slot_valid = 1'b1;
      slot       = drain_part;
      slot.tag   = drain_tag_q;
      if (line_slot) begin
        slot.mirror_a = line_part.mirror_a;
        slot.mirror_b = line_part.mirror_b;
        slot.used_a   = line_part.used_a;
        slot.used_b   = line_part.used_b;
      end
    end else if (line_slot) begin
      slot_valid = 1'b1;
      slot       = line_part;
      slot.tag   = pair_beat ? beat.tag : line_q;
    end
  end

  // Line state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q     <= '0;
      tail_q        <= 1'b0;
      even_only_q   <= 1'b0;
      first_slot_q  <= 1'b0;
      drain_valid_q <= 1'b0;
    end else begin
      if (!end_valid_q && beat_valid && !pass_beat) begin
        first_slot_q <= beat.first;
        pending_q    <= '0;
        if (beat.last) begin
          pending_q   <= needs_tail ? 2'd2 : 2'd1;
          tail_q      <= needs_tail;
          even_only_q <= needs_tail || !pair_odd_valid;
        end
      end else if (line_flush) begin
        first_slot_q <= 1'b0;
        pending_q    <= pending_q - 1'b1;
        tail_q       <= 1'b0;
      end
      if (drain_load) drain_valid_q <= 1'b1;
      else if (drain_slot) drain_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_load) begin
      drain_tag_q       <= line_q;
      drain_at_q        <= position_q + position_t'(2);
      drain_even_only_q <= even_only_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!end_valid_q && beat_valid) begin
      line_q      <= beat.tag;
      carry_q     <= beat.b;
      position_q  <= position + position_t'(2);
      prev_even_q <= pair_even;
      prev_odd_q  <= pair_odd;
    end else if (line_flush) begin
      position_q  <= position_q + position_t'(2);
      prev_even_q <= carry_q;
      prev_odd_q  <= carry_q;
    end
  end

  // ---------------------------------------------------------------------
  // Lifting pipeline. Stage 0 holds the slot's pair and the pair before it.

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[SlotStages-2:0], slot_valid};
  end

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      stage_q[0]     <= slot;
      even_q         <= pair_beat ? pair_even : carry_q;
      prev_even_s1_q <= prev_even_q;
      prev_odd_s1_q  <= prev_odd_q;
    end
    for (int i = 1; i < SlotStages; i++) stage_q[i] <= stage_q[i-1];
  end

  // A(e-1) = X(e-1) + alpha (X(e-2) + X(e))
  fj_dwt_lift #(
      .COEF(Alpha)
  ) u_a (
      .clk   (clk),
      .base  (prev_odd_s1_q),
      .prev  (stage_q[0].mirror_a[0] ? even_q : prev_even_s1_q),
      .next  (stage_q[0].mirror_a[1] ? prev_even_s1_q : even_q),
      .result(a_new),
      .clip  (clip_a)
  );

  fj_dwt_delay #(
      .WIDTH(SampleW),
      .DEPTH(StepStages)
  ) u_base_b (
      .clk     (clk),
      .in_data (prev_even_s1_q),
      .out_data(x_base_b)
  );

  // B(e-2) = X(e-2) + beta (A(e-3) + A(e-1))
  fj_dwt_lift #(
      .COEF(Beta)
  ) u_b (
      .clk   (clk),
      .base  (x_base_b),
      .prev  (stage_q[StepStages].mirror_b[0] ? a_new : a_last_q),
      .next  (stage_q[StepStages].mirror_b[1] ? a_last_q : a_new),
      .result(b_new),
      .clip  (clip_b)
  );

  fj_dwt_delay #(
      .WIDTH(SampleW),
      .DEPTH(StepStages)
  ) u_base_c (
      .clk     (clk),
      .in_data (a_last_q),
      .out_data(a_base_c)
  );

  // C(e-3) = A(e-3) + gamma (B(e-4) + B(e-2))
  fj_dwt_lift #(
      .COEF(Gamma)
  ) u_c (
      .clk   (clk),
      .base  (a_base_c),
      .prev  (stage_q[2*StepStages].mirror_c[0] ? b_new : b_last_q),
      .next  (stage_q[2*StepStages].mirror_c[1] ? b_last_q : b_new),
      .result(c_new),
      .clip  (clip_c)
  );

  fj_dwt_delay #(
      .WIDTH(SampleW),
      .DEPTH(StepStages)
  ) u_base_d (
      .clk     (clk),
      .in_data (b_last_q),
      .out_data(b_base_d)
  );

  // D(e-4) = B(e-4) + delta (C(e-5) + C(e-3))
  fj_dwt_lift #(
      .COEF(Delta)
  ) u_d (
      .clk   (clk),
      .base  (b_base_d),
      .prev  (stage_q[3*StepStages].mirror_d[0] ? c_new : c_last_q),
      .next  (stage_q[3*StepStages].mirror_d[1] ? c_last_q : c_new),
      .result(d_new),
      .clip  (clip_d)
  );

  fj_dwt_delay #(
      .WIDTH(SampleW),
      .DEPTH(StepStages)
  ) u_scale_c (
      .clk     (clk),
      .in_data (c_new),
      .out_data(c_scale)
  );

  // Each step's newest result is the next slot's previous neighbour
  always_ff @(posedge clk) begin
    if (valid_q[StepStages]) a_last_q <= a_new;
    if (valid_q[2*StepStages]) b_last_q <= b_new;
    if (valid_q[3*StepStages]) c_last_q <= c_new;
  end

  // Scaling
  fj_dwt_lift #(
      .COEF(ScaleLow)
  ) u_low (
      .clk   (clk),
      .base  ('0),
      .prev  (d_new),
      .next  ('0),
      .result(low),
      .clip  (clip_low)
  );

  fj_dwt_lift #(
      .COEF(ScaleHigh)
  ) u_high (
      .clk   (clk),
      .base  ('0),
      .prev  (c_scale),
      .next  ('0),
      .result(high),
      .clip  (clip_high)
  );

  // Output. The mirror bits have done their work by now.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done = stage_q[SlotStages-1];

  always_ff @(posedge clk) begin
    out_q.low_valid    <= done.low_valid;
    out_q.low          <= done.pass ? done.pass_sample : low;
    out_q.high_valid   <= done.high_valid;
    out_q.high         <= done.pass ? done.pass_sample << 1 : high;
    out_q.low_row_end  <= done.low_row_end;
    out_q.high_row_end <= done.high_row_end;
    out_q.component    <= done.tag.component;
    out_q.high_line    <= done.tag.high;
    out_q.y            <= done.tag.y;
    out_q.band_last    <= done.tag.band_last;
    out_q.filter       <= FILTER_97;
    out_q.deepest      <= done.tag.deepest;
    out_q.resolution   <= done.tag.resolution;
    out_q.tile_end     <= done.tile_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else out_valid_q <= valid_q[SlotStages-1];
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

  // Saturation in the used steps of a slot, whether or not it leaves a sample
  logic [SlotStages-1:0] clip_q;
  logic                  clip_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_q <= '0;
    end else begin
      clip_q[0] <= 1'b0;
      for (int i = 1; i < SlotStages; i++) clip_q[i] <= clip_q[i-1];
      clip_q[StepStages+1]   <= clip_q[StepStages] | clip_a && stage_q[StepStages].used_a;
      clip_q[2*StepStages+1] <= clip_q[2*StepStages] | clip_b && stage_q[2*StepStages].used_b;
      clip_q[3*StepStages+1] <= clip_q[3*StepStages] | clip_c && stage_q[3*StepStages].high_valid;
      clip_q[4*StepStages+1] <= clip_q[4*StepStages] | clip_d && stage_q[4*StepStages].low_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) clip_out_q <= 1'b0;
    else
      clip_out_q <= valid_q[SlotStages-1] && !done.tile_end && !done.pass && (clip_q[SlotStages-1] ||
        clip_low && done.low_valid || clip_high && done.high_valid);
  end

  assign clip = clip_out_q;

endmodule
