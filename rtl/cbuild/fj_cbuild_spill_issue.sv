// Sends the spill bursts to fj_mem and turns their responses into progress.
// Every burst is one nine-beat group with tag 0, so responses return in send
// order. A burst's address goes out only once its nine beats are staged, so
// its data never keeps fj_mem's shared W channel waiting. Each burst's record
// waits in a FIFO from its address handshake to its response, and the tile it
// belongs to is the oldest tile not yet spilled.
module fj_cbuild_spill_issue
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              burst_valid,
    output logic                              burst_ready,
    input  burst_t                            burst,
    input  logic                              beat_valid,
    output logic                              beat_ready,
    input  logic               [AxiDataW-1:0] beat_data,
    input  logic                              beat_staged,
    input  logic                              tile_push,
    output logic                              tile_room,
    input  tile_ref_t                         tile_ref,
           fj_mem_wr_if.client                spill_wr,
    output logic                              progress_valid,
    output spill_progress_t                   progress_data,
    output logic                              tile_spilled_valid,
    output tile_ref_t                         tile_spilled_data,
    output logic                              poison_valid,
    output frame_ref_t                        poison_data
);

  localparam int unsigned BurstDepth = 4;
  localparam int unsigned RecordDepth = 32;
  localparam int unsigned TileDepth = 2;
  localparam int unsigned CreditW = 5;

  logic                         enable_q;
  logic                         aw_valid;
  burst_t                       aw_burst;
  logic                         aw_fire;
  logic                         record_full;
  group_meta_t                  record;
  logic                         w_fire;
  logic                         w_last;
  logic        [BeatIndexW-1:0] w_beat_q;
  logic        [   CreditW-1:0] w_credit_q;
  logic        [SendCountW-1:0] staged_q;
  logic                         staged_group;
  logic                         b_fire;
  tile_ref_t                    tile_head;
  logic                         tile_full;
  logic                         poisoned_q;

  // Port enable, rising in the first cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Bursts waiting for their address handshake
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH     ($bits(burst_t)),
      .DEPTH     (BurstDepth),
      .OUTPUT_REG(1'b1)
  ) u_burst_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (burst_valid),
      .in_ready   (burst_ready),
      .in_data    (burst),
      .out_valid  (aw_valid),
      .out_ready  (aw_fire),
      .out_data   (aw_burst),
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beats staged for bursts whose address has not been taken
  assign staged_group = staged_q >= SendCountW'(GroupBeats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      staged_q <= staged_q + SendCountW'(beat_staged) - (aw_fire ? SendCountW'(GroupBeats) : '0);
    end
  end

  // Address channel. The record FIFO fills only at an address handshake and
  // the staged count falls only there, so gating valid with them never drops
  // a valid already shown.
  assign spill_wr.aw_valid = aw_valid && staged_group && !record_full && enable_q;
  assign spill_wr.aw_addr  = aw_burst.addr;
  assign spill_wr.aw_len   = MemLenW'(GroupBeats - 1);
  assign spill_wr.aw_tag   = '0;
  assign aw_fire           = spill_wr.aw_valid && spill_wr.aw_ready;

  // Data channel, only for bursts whose address has been taken
  assign spill_wr.w_valid  = beat_valid && w_credit_q != '0 && enable_q;
  assign spill_wr.w_data   = beat_data;
  assign spill_wr.w_strb   = '1;
  assign spill_wr.w_last   = w_last;
  assign beat_ready        = spill_wr.w_ready && w_credit_q != '0 && enable_q;
  assign w_fire            = spill_wr.w_valid && spill_wr.w_ready;
  assign w_last            = w_beat_q == BeatIndexW'(GroupBeats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q   <= '0;
      w_credit_q <= '0;
    end else begin
      if (w_fire) w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      w_credit_q <= w_credit_q + CreditW'(aw_fire) - CreditW'(w_fire && w_last);
    end
  end

  // Burst records from address handshake to response
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(group_meta_t)),
      .DEPTH(RecordDepth)
  ) u_record_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aw_fire),
      .in_ready   (),
      .in_data    (aw_burst.meta),
      .out_valid  (),
      .out_ready  (b_fire),
      .out_data   (record),
      .count      (),
      .full       (record_full),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tiles whose responses are still due
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(tile_ref_t)),
      .DEPTH(TileDepth)
  ) u_tile_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (tile_push),
      .in_ready   (),
      .in_data    (tile_ref),
      .out_valid  (),
      .out_ready  (b_fire && record.tile_end),
      .out_data   (tile_head),
      .count      (),
      .full       (tile_full),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tile_room = !tile_full;

  // Responses
  assign spill_wr.b_ready = enable_q;
  assign b_fire = spill_wr.b_valid && spill_wr.b_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      progress_valid     <= 1'b0;
      tile_spilled_valid <= 1'b0;
      poison_valid       <= 1'b0;
      poisoned_q         <= 1'b0;
    end else begin
      progress_valid     <= b_fire && record.progress;
      tile_spilled_valid <= b_fire && record.tile_end;
      poison_valid       <= b_fire && spill_wr.b_error && !poisoned_q;
      if (b_fire && record.tile_end) poisoned_q <= 1'b0;
      else if (b_fire && spill_wr.b_error) poisoned_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      progress_data <= '{
          tile: tile_head,
          component: record.component,
          resolution: record.resolution,
          band: record.band,
          rows_done: record.rows_done
      };
      tile_spilled_data <= tile_head;
      poison_data <= '{channel: tile_head.channel, context_id: tile_head.context_id};
    end
  end

endmodule
