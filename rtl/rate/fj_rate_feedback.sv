// Feedback of decided frames to the threshold adaptation, each held in its
// channel's queue until the frame's completion entry leaves the output unit
module fj_rate_feedback
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Feedback of the frame in hand
    input  logic           formed_valid,
    input  rate_feedback_t formed,
    output logic           formed_taken,

    fj_stream_if.mon completion,
    fj_pulse_if.src  feedback
);

  logic                                  done_transfer;
  logic                                  done_axi;
  logic                                  early_now;
  logic                                  early_q;
  logic                                  early_axi_q;
  logic                                  pending_pop;
  logic                                  pending_push;
  logic                                  direct_send;
  logic           [NumChannels-1:0]      pending_valid;
  logic           [NumChannels-1:0]      pending_push_channel;
  logic           [NumChannels-1:0]      pending_pop_channel;
  rate_feedback_t [NumChannels-1:0]      pending_head;
  // Only the channel and status of a completion matter here
  /* verilator lint_off UNUSEDSIGNAL */
  completion_t                           done;
  /* verilator lint_on UNUSEDSIGNAL */
  // Each channel has at most two frames between decision and completion, so
  // the pending queues never fill. Their counts go to the checker alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [NumChannels-1:0][1:0] pending_count;
  logic           [NumChannels-1:0]      pending_in_ready;
  logic           [NumChannels-1:0]      pending_full;
  logic           [NumChannels-1:0]      pending_empty;
  logic           [NumChannels-1:0]      pending_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  feedback_valid_q;
  rate_feedback_t                        feedback_q;

  // Completions from the output unit. A frame whose codestream writes fail
  // completes with AXI long after we decided it, so its feedback waits here
  // and then goes out with AXI, which makes no threshold update.
  assign done          = completion_t'(completion.data);
  assign done_transfer = completion.valid && completion.ready;
  assign done_axi      = done.status == STATUS_AXI;

  for (genvar c = 0; c < NumChannels; c++) begin : g_pending
    assign pending_push_channel[c] = pending_push && formed.channel == channel_t'(c);
    assign pending_pop_channel[c]  = pending_pop && done.channel == channel_t'(c);

    fj_fifo #(
        .WIDTH($bits(rate_feedback_t)),
        .DEPTH(2)
    ) u_pending (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (pending_push_channel[c]),
        .in_ready   (pending_in_ready[c]),
        .in_data    (formed),
        .out_valid  (pending_valid[c]),
        .out_ready  (pending_pop_channel[c]),
        .out_data   (pending_head[c]),
        .count      (pending_count[c]),
        .full       (pending_full[c]),
        .empty      (pending_empty[c]),
        .almost_full(pending_almost_full[c])
    );
  end

  // A completion finds its channel's queue empty only when it belongs to the
  // frame still being finished here. We note it and send that frame's
  // feedback as soon as it is formed.
  assign pending_pop = done_transfer && pending_valid[done.channel];
  assign early_now   = done_transfer && !pending_valid[done.channel];

  always_ff @(posedge clk) begin
    if (!rst_n || direct_send) begin
      early_q <= 1'b0;
    end else if (early_now) begin
      early_q     <= 1'b1;
      early_axi_q <= done_axi;
    end
  end

  // The direct send waits a cycle when a queued feedback goes out
  assign direct_send  = formed_valid && (early_q || early_now) && !pending_pop;
  assign pending_push = formed_valid && !early_q && !early_now;
  assign formed_taken = direct_send || pending_push;

  function automatic rate_feedback_t finish(input rate_feedback_t sizes, input logic axi);
    finish = sizes;
    if (axi) begin
      finish.status      = STATUS_AXI;
      finish.coded_bytes = '0;
      finish.final_bytes = '0;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feedback_valid_q <= 1'b0;
    end else begin
      feedback_valid_q <= pending_pop || direct_send;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_pop) feedback_q <= finish(pending_head[done.channel], done_axi);
    else if (direct_send) feedback_q <= finish(formed, early_q ? early_axi_q : done_axi);
  end

  assign feedback.valid = feedback_valid_q;
  assign feedback.data  = feedback_q;

endmodule
