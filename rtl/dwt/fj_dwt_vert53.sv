// 5/3 column datapath of one level, four lanes. The predict operands are
// chosen as the buffers are read, so each later stage holds one adder: the
// predict sum at stage 3, the high line at stage 4, the update pair at
// stage 5 and its rounded quarter at stage 6, where the output is chosen.
module fj_dwt_vert53
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input  logic                                                    clk,
    // Stage 1: buffer reads and predict operands
    input  logic  [TemporalLines-1:0][WordSamples-1:0][SampleW-1:0] temporal_rdata,
    input  word_t                                                   data_rdata,
    input  logic                                                    read_temporal,
    input  logic                                                    read_data,
    input  word_t                                                   sample_predict,
    input  logic                                                    b_from_input,
    input  logic                                                    c_from_even,
    // Stage 3: update operands
    input  logic                                                    f_from_old,
    input  logic                                                    g_from_old,
    // Stage 6: output
    input  logic  [              2:0]                               out_sel,
    input  word_t                                                   sample_out,
    output word_t                                                   high_new,
    output word_t                                                   out_word
);

  // Output selects, in the order of the column stage's out_sel_e
  localparam logic [2:0] SelLow = 3'd0;
  localparam logic [2:0] SelHighNew = 3'd1;
  localparam logic [2:0] SelHighOld = 3'd2;
  localparam logic [2:0] SelSum = 3'd4;

  word_t even_read;
  word_t v2_odd_q;
  word_t v2_even_q;
  word_t v2_old_q;
  word_t v2_b_q;
  word_t v2_c_q;
  word_t v3_odd_q;
  word_t v3_even_q;
  word_t v3_old_q;
  word_t v3_sum_q;
  word_t v4_even_q;
  word_t v4_old_q;
  word_t v4_new_q;
  word_t v4_sum_q;
  word_t v4_f_q;
  word_t v4_g_q;
  word_t v5_even_q;
  word_t v5_old_q;
  word_t v5_new_q;
  word_t v5_sum_q;
  word_t v5_pair_q;
  word_t v6_even_q;
  word_t v6_old_q;
  word_t v6_new_q;
  word_t v6_sum_q;
  word_t v6_quarter_q;

  // Operands; a buffer that was not read counts as zero
  for (genvar lane = 0; lane < WordSamples; lane++) begin : g_even
    assign even_read[lane] = read_temporal ? temporal_rdata[TemporalEven][lane] : '0;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      v2_odd_q[lane]  <= read_data ? data_rdata[lane] : '0;
      v2_even_q[lane] <= even_read[lane];
      v2_old_q[lane]  <= read_temporal ? temporal_rdata[TemporalHigh][lane] : '0;
      v2_b_q[lane]    <= b_from_input ? sample_predict[lane] : even_read[lane];
      v2_c_q[lane]    <= c_from_even ? even_read[lane] : sample_predict[lane];
    end
  end

  // Predict: high = odd - floor((b + c) / 2)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      v3_sum_q[lane] <= SampleW'((23'(signed'(v2_b_q[lane])) + 23'(signed'(v2_c_q[lane]))) >>> 1);
    end
    v3_odd_q  <= v2_odd_q;
    v3_even_q <= v2_even_q;
    v3_old_q  <= v2_old_q;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      automatic sample_t high = sample_t'(v3_odd_q[lane]) - sample_t'(v3_sum_q[lane]);
      v4_new_q[lane] <= high;
      v4_f_q[lane]   <= f_from_old ? v3_old_q[lane] : high;
      v4_g_q[lane]   <= g_from_old ? v3_old_q[lane] : high;
    end
    v4_sum_q  <= v3_sum_q;
    v4_even_q <= v3_even_q;
    v4_old_q  <= v3_old_q;
  end

  // Update: low = even + floor((f + g + 2) / 4)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      v5_pair_q[lane] <= SampleW'(23'(signed'(v4_f_q[lane])) + 23'(signed'(v4_g_q[lane])));
    end
    v5_sum_q  <= v4_sum_q;
    v5_even_q <= v4_even_q;
    v5_old_q  <= v4_old_q;
    v5_new_q  <= v4_new_q;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      v6_quarter_q[lane] <= SampleW'((sample_t'(v5_pair_q[lane]) + sample_t'(2)) >>> 2);
    end
    v6_sum_q  <= v5_sum_q;
    v6_even_q <= v5_even_q;
    v6_old_q  <= v5_old_q;
    v6_new_q  <= v5_new_q;
  end

  assign high_new = v5_new_q;

  always_comb begin
    for (int lane = 0; lane < WordSamples; lane++) begin
      case (out_sel)
        SelLow:     out_word[lane] = v6_even_q[lane] + v6_quarter_q[lane];
        SelHighNew: out_word[lane] = v6_new_q[lane];
        SelHighOld: out_word[lane] = v6_old_q[lane];
        SelSum:     out_word[lane] = v6_sum_q[lane] << 1;
        default:    out_word[lane] = sample_out[lane];
      endcase
    end
  end

endmodule
