// Checker of the rate unit's ports and its record-read reservations
module fj_rate_chk
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       coded_ready,
    input logic                                       decided_valid,
    input logic                                       decided_ready,
    input frame_decision_t                            decided_data,
    input logic                                       keep_valid,
    input logic                                       keep_ready,
    input block_keep_t                                keep_data,
    input logic                                       feedback_valid,
    input logic                                       poison_valid,
    input logic                                       ar_valid,
    input logic                                       ar_ready,
    input logic            [        MemLenW-1:0]      ar_len,
    input addr_t                                      ar_addr,
    input logic                                       r_ready,
    input logic                                       in_read2,
    input logic                                       ok_decided,
    input logic            [                8:0]      pass_free,
    input logic            [                5:0]      header_used,
    input logic            [    NumChannels-1:0]      pending_push,
    input logic            [    NumChannels-1:0][1:0] pending_count,
    input logic                                       done_transfer,
    input channel_t                                   done_channel,
    input logic                                       early_now,
    input logic                                       early_noted,
    input channel_t                                   frame_channel,
    input context_t                                   frame_context,
    input logic                                       frame_active,
    input logic            [NumEventSources-1:0]      clip_seen,
    input frame_ref_t      [NumEventSources-1:0]      clip_frame
);

  fj_handshake_chk #(
      .WIDTH($bits(frame_decision_t))
  ) u_decided_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(decided_valid),
      .ready(decided_ready),
      .data (decided_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(block_keep_t))
  ) u_keep_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(keep_valid),
      .ready(keep_ready),
      .data (keep_data)
  );

  fj_handshake_chk #(
      .WIDTH(AxiAddrW + MemLenW)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ar_valid),
      .ready(ar_ready),
      .data ({ar_addr, ar_len})
  );

  // Every R beat is taken at once
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> r_ready)
  else $error("%m: r_ready low outside reset");

  // Outputs stay low in reset once its first edge has passed. The valids
  // come from flops, so they may still be high in the first cycle.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !coded_ready && !decided_valid &&
      !feedback_valid && !poison_valid)
  else $error("%m: a valid or ready output is high in reset");

  // A status other than OK has no block keeps, and a decision goes ahead of them
  a_keep_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid |-> ok_decided)
  else $error("%m: block keep of a frame that was not decided OK");

  a_keep_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid && !in_read2 |-> !decided_valid)
  else $error("%m: a decision is offered while block keeps of the last frame wait");

  // Reservations of the reader stay within its buffers
  a_pass_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_free <= 9'd256)
  else $error("%m: pass beats reserved beyond the buffer");

  a_header_room :
  assert property (@(posedge clk) disable iff (!rst_n) header_used <= 6'd32)
  else $error("%m: header reads reserved beyond the buffer");

  // Pending feedback: at most two frames of a channel, one per frame context,
  // and a completion with none queued belongs to the frame still in hand
  for (genvar c = 0; c < NumChannels; c++) begin : g_pending
    a_pending_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_read2 && frame_channel == channel_t'(c) |-> pending_count[c] < 2'd2)
    else $error("%m: a third frame decided with two feedbacks pending");

    a_pending_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) pending_push[c] |-> pending_count[c] < 2'd2)
    else $error("%m: feedback pushed with two frames pending");
  end

  // The clip flag is read at the decision and cleared with it, so no clip
  // event may name a frame once the frame is in hand here
  for (genvar i = 0; i < NumEventSources; i++) begin : g_clip
    a_clip_before_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        clip_seen[i] && frame_active |->
        clip_frame[i].channel != frame_channel || clip_frame[i].context_id != frame_context)
    else
      $error(
          "%m: clip event of channel %0d context %0d after its frame reached rate control",
          clip_frame[i].channel,
          clip_frame[i].context_id
      );
  end

  a_pending_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_now |-> in_read2 && !early_noted && done_channel == frame_channel)
  else $error("%m: completion of channel %0d with no decided frame pending", done_channel);

endmodule
