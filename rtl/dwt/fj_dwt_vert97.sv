// 9/7 column datapath of one level, four lanes. The column state read at
// stage 1 holds X(k-2), A(k-3), B(k-4) and C(k-5) for an even line k, the
// data buffer X(k-1). The four lifting steps then give A(k-1), B(k-2),
// C(k-3) and D(k-4), three stages each, and the scaling gives the low line
// D(k-4) / K or, for an odd line, the high line K * C(k-4) from the state.
module fj_dwt_vert97
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic                                                    clk,
    input  logic  [TemporalLines-1:0][WordSamples-1:0][SampleW-1:0] temporal_rdata,
    input  word_t                                                   data_rdata,
    input  logic                                                    read_temporal,
    input  logic                                                    read_data,
    input  word_t                                                   sample_lift,
    input  word_t                                                   sample_write,
    input  word_t                                                   sample_out,
    // Mirror bits of each step: bit 0 replaces the previous neighbour, bit 1 the next
    input  logic  [              1:0]                               mirror_a,
    input  logic  [              1:0]                               mirror_b,
    input  logic  [              1:0]                               mirror_c,
    input  logic  [              1:0]                               mirror_d,
    // Steps whose results are used, each with the step's result
    input  logic                                                    used_a,
    input  logic                                                    used_b,
    input  logic                                                    used_c,
    input  logic                                                    used_d,
    input  logic                                                    used_low,
    input  logic                                                    used_high,
    input  logic  [              2:0]                               out_sel,
    output logic  [TemporalLines-1:0][WordSamples-1:0][SampleW-1:0] temporal_wdata,
    output word_t                                                   out_word,
    output logic                                                    clip
);

  // Output selects, in the order of the column stage's out_sel_e
  localparam logic [2:0] SelLow = 3'd0;
  localparam logic [2:0] SelHighOld = 3'd2;
  localparam logic [2:0] SelInput = 3'd3;

  // Operands, zero where the buffer was not read
  word_t                   x_prev_q;
  word_t                   a_prev_q;
  word_t                   b_prev_q;
  word_t                   c_prev_q;
  word_t                   x_mid_q;

  // Step results and the operands that later steps still need
  word_t                   a_new;
  word_t                   b_new;
  word_t                   c_new;
  word_t                   d_new;
  word_t                   low;
  word_t                   high;
  word_t                   x_prev_b;
  word_t                   a_prev_b;
  word_t                   b_prev_b;
  word_t                   c_prev_b;
  word_t                   a_prev_c;
  word_t                   b_prev_c;
  word_t                   c_prev_c;
  word_t                   a_new_c;
  word_t                   b_prev_d;
  word_t                   c_prev_d;
  word_t                   a_new_d;
  word_t                   b_new_d;
  word_t                   c_prev_s;
  logic  [WordSamples-1:0] clip_a;
  logic  [WordSamples-1:0] clip_b;
  logic  [WordSamples-1:0] clip_c;
  logic  [WordSamples-1:0] clip_d;
  logic  [WordSamples-1:0] clip_low;
  logic  [WordSamples-1:0] clip_high;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      x_prev_q[lane] <= read_temporal ? temporal_rdata[TemporalEven][lane] : '0;
      a_prev_q[lane] <= read_temporal ? temporal_rdata[TemporalA][lane] : '0;
      b_prev_q[lane] <= read_temporal ? temporal_rdata[TemporalB][lane] : '0;
      c_prev_q[lane] <= read_temporal ? temporal_rdata[TemporalC][lane] : '0;
      x_mid_q[lane]  <= read_data ? data_rdata[lane] : '0;
    end
  end

  // Operands carried past the steps that do not use them
  fj_dwt_delay #(
      .WIDTH($bits(word_t) * 4),
      .DEPTH(StepStages)
  ) u_carry_b (
      .clk     (clk),
      .in_data ({x_prev_q, a_prev_q, b_prev_q, c_prev_q}),
      .out_data({x_prev_b, a_prev_b, b_prev_b, c_prev_b})
  );

  fj_dwt_delay #(
      .WIDTH($bits(word_t) * 4),
      .DEPTH(StepStages)
  ) u_carry_c (
      .clk     (clk),
      .in_data ({a_prev_b, b_prev_b, c_prev_b, a_new}),
      .out_data({a_prev_c, b_prev_c, c_prev_c, a_new_c})
  );

  fj_dwt_delay #(
      .WIDTH($bits(word_t) * 4),
      .DEPTH(StepStages)
  ) u_carry_d (
      .clk     (clk),
      .in_data ({b_prev_c, c_prev_c, a_new_c, b_new}),
      .out_data({b_prev_d, c_prev_d, a_new_d, b_new_d})
  );

  fj_dwt_delay #(
      .WIDTH($bits(word_t)),
      .DEPTH(StepStages)
  ) u_carry_scale (
      .clk     (clk),
      .in_data (c_prev_d),
      .out_data(c_prev_s)
  );

  for (genvar lane = 0; lane < WordSamples; lane++) begin : g_lane
    sample_t a_prev;
    sample_t a_next;
    sample_t b_prev;
    sample_t b_next;
    sample_t c_prev;
    sample_t c_next;
    sample_t d_prev;
    sample_t d_next;

    // A(k-1) = X(k-1) + alpha (X(k-2) + X(k))
    assign a_prev = mirror_a[0] ? sample_lift[lane] : x_prev_q[lane];
    assign a_next = mirror_a[1] ? x_prev_q[lane] : sample_lift[lane];

    fj_dwt_lift #(
        .COEF(Alpha)
    ) u_a (
        .clk   (clk),
        .base  (x_mid_q[lane]),
        .prev  (a_prev),
        .next  (a_next),
        .result(a_new[lane]),
        .clip  (clip_a[lane])
    );

    // B(k-2) = X(k-2) + beta (A(k-3) + A(k-1))
    assign b_prev = mirror_b[0] ? a_new[lane] : a_prev_b[lane];
    assign b_next = mirror_b[1] ? a_prev_b[lane] : a_new[lane];

    fj_dwt_lift #(
        .COEF(Beta)
    ) u_b (
        .clk   (clk),
        .base  (x_prev_b[lane]),
        .prev  (b_prev),
        .next  (b_next),
        .result(b_new[lane]),
        .clip  (clip_b[lane])
    );

    // C(k-3) = A(k-3) + gamma (B(k-4) + B(k-2))
    assign c_prev = mirror_c[0] ? b_new[lane] : b_prev_c[lane];
    assign c_next = mirror_c[1] ? b_prev_c[lane] : b_new[lane];

    fj_dwt_lift #(
        .COEF(Gamma)
    ) u_c (
        .clk   (clk),
        .base  (a_prev_c[lane]),
        .prev  (c_prev),
        .next  (c_next),
        .result(c_new[lane]),
        .clip  (clip_c[lane])
    );

    // D(k-4) = B(k-4) + delta (C(k-5) + C(k-3))
    assign d_prev = mirror_d[0] ? c_new[lane] : c_prev_d[lane];
    assign d_next = mirror_d[1] ? c_prev_d[lane] : c_new[lane];

    fj_dwt_lift #(
        .COEF(Delta)
    ) u_d (
        .clk   (clk),
        .base  (b_prev_d[lane]),
        .prev  (d_prev),
        .next  (d_next),
        .result(d_new[lane]),
        .clip  (clip_d[lane])
    );

    // Scaling
    fj_dwt_lift #(
        .COEF(ScaleLow)
    ) u_low (
        .clk   (clk),
        .base  ('0),
        .prev  (d_new[lane]),
        .next  ('0),
        .result(low[lane]),
        .clip  (clip_low[lane])
    );

    fj_dwt_lift #(
        .COEF(ScaleHigh)
    ) u_high (
        .clk   (clk),
        .base  ('0),
        .prev  (c_prev_s[lane]),
        .next  ('0),
        .result(high[lane]),
        .clip  (clip_high[lane])
    );
  end

  // Column state written back with C(k-3)
  always_comb begin
    temporal_wdata               = '0;
    temporal_wdata[TemporalEven] = sample_write;
    temporal_wdata[TemporalA]    = a_new_d;
    temporal_wdata[TemporalB]    = b_new_d;
    temporal_wdata[TemporalC]    = c_new;
  end

  // Output, with the one-line column passed or doubled
  always_comb begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      case (out_sel)
        SelLow:     out_word[lane] = low[lane];
        SelHighOld: out_word[lane] = high[lane];
        SelInput:   out_word[lane] = sample_out[lane];
        default:    out_word[lane] = sample_out[lane] << 1;
      endcase
    end
  end

  // Any used step of the word that saturated, seen at the output stage
  logic clip_to_c;
  logic clip_to_d;
  logic clip_to_scale;
  logic clip_to_out;

  fj_dwt_delay #(
      .WIDTH(1),
      .DEPTH(StepStages)
  ) u_clip_c (
      .clk     (clk),
      .in_data (used_a && clip_a != '0),
      .out_data(clip_to_c)
  );

  fj_dwt_delay #(
      .WIDTH(1),
      .DEPTH(StepStages)
  ) u_clip_d (
      .clk     (clk),
      .in_data (clip_to_c || used_b && clip_b != '0),
      .out_data(clip_to_d)
  );

  fj_dwt_delay #(
      .WIDTH(1),
      .DEPTH(StepStages)
  ) u_clip_scale (
      .clk     (clk),
      .in_data (clip_to_d || used_c && clip_c != '0),
      .out_data(clip_to_scale)
  );

  fj_dwt_delay #(
      .WIDTH(1),
      .DEPTH(StepStages)
  ) u_clip_out (
      .clk     (clk),
      .in_data (clip_to_scale || used_d && clip_d != '0),
      .out_data(clip_to_out)
  );

  assign clip = clip_to_out || used_low && clip_low != '0 || used_high && clip_high != '0;

endmodule
