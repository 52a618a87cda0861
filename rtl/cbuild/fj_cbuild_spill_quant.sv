// Quantizer of the spill, two coefficients per cycle. Each beat takes its
// subband's reciprocal, shift and plane limit (or the reversible pass-through
// setting) and runs down a four-stage multiply, shift and clip pipeline
// without stalls. A beat only enters while the output FIFO has room for every
// beat in flight, so backpressure from the pack never reaches the pipeline.
module fj_cbuild_spill_quant
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  logic                           irreversible,
    input  quant_param_t [NumSubbands-1:0] params,
    input  logic                           in_valid,
    output logic                           in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // band_last is implied by the subband's last row and row_last
    input  coef_beat_t                     in_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           out_valid,
    input  logic                           out_ready,
    output quant_beat_t                    out_beat,
    output logic                           clip,
    output logic                           idle
);

  localparam int unsigned Stages = 4;
  localparam int unsigned Depth = 8;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic         [       Stages-1:0] valid_q;
  quant_beat_t                      meta_q     [Stages];
  logic         [SubbandIndexW-1:0] index;
  quant_param_t                     param;
  logic                             load;
  coef_word_t   [              1:0] word;
  logic         [              1:0] lane_clip;
  quant_beat_t                      result;
  logic         [       CountW-1:0] count;
  logic         [       CountW-1:0] in_flight;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Subband setting
  assign index = in_beat.resolution == '0 ? '0 : SubbandIndexW'(
      {in_beat.resolution - 1'b1, 1'b0} + (in_beat.resolution - 1'b1) + in_beat.band);
  assign param = irreversible ? params[index] : '{
          recip: ReversibleRecip,
          shift: ReversibleShift,
          planes: ReversiblePlanes
      };

  // Credits for the output FIFO
  always_comb begin
    in_flight = '0;
    for (int s = 0; s < Stages; s++) in_flight = in_flight + CountW'(valid_q[s]);
  end

  assign in_ready = rst_n && enable && count + in_flight < CountW'(Depth);
  assign load = in_valid && in_ready;

  for (genvar i = 0; i < 2; i++) begin : g_lane
    fj_cbuild_spill_quant_lane u_lane (
        .clk  (clk),
        .load (load),
        .coef (in_beat.coef[i]),
        .param(param),
        .word (word[i]),
        .clip (lane_clip[i])
    );
  end

  // Beat fields alongside the lanes
  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], load};
  end

  always_ff @(posedge clk) begin
    if (load) begin
      meta_q[0]              <= '0;
      meta_q[0].second_valid <= in_beat.second_valid;
      meta_q[0].component    <= in_beat.component;
      meta_q[0].resolution   <= in_beat.resolution;
      meta_q[0].band         <= in_beat.band;
      meta_q[0].x            <= in_beat.x;
      meta_q[0].y            <= in_beat.y;
      meta_q[0].row_last     <= in_beat.row_last;
      meta_q[0].tile_last    <= in_beat.tile_last;
    end
    for (int s = 1; s < Stages; s++) meta_q[s] <= meta_q[s-1];
  end

  // A missing second coefficient is written as zero and never clips
  always_comb begin
    result         = meta_q[Stages-1];
    result.word[0] = word[0];
    result.word[1] = meta_q[Stages-1].second_valid ? word[1] : '0;
  end

  assign clip = valid_q[Stages-1] && (lane_clip[0] || meta_q[Stages-1].second_valid && lane_clip[1]);

  // The credit check leaves room for every beat in flight, so the push never
  // meets a full FIFO
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH  ($bits(quant_beat_t)),
      .DEPTH  (Depth),
      .STORAGE("flops")
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_q[Stages-1]),
      .in_ready   (fifo_ready),
      .in_data    (result),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_beat),
      .count      (count),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign idle = valid_q == '0 && count == '0;

endmodule
