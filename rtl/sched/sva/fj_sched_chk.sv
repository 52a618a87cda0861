// Frame start, frame context and allocation checker of the scheduler
module fj_sched_chk
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic        [      NumChannels-1:0]                  enable,
    input logic        [      NumChannels-1:0][QueueCountW-1:0] desc_count,
    input logic        [      NumChannels-1:0][QueueCountW-1:0] compl_count,
    input logic        [      NumChannels-1:0][QueueCountW-1:0] in_flight,
    input logic                                                 start_valid,
    input logic                                                 start_ready,
    input channel_t                                             start_channel,
    input context_t                                             start_context,
    input ctx_state_e  [    2*NumChannels-1:0]                  frame_state_q,
    input logic        [    2*NumChannels-1:0][FrameBlockW-1:0] blocks_left_q,
    input logic                                                 close_valid,
    input block_done_t                                          close_block,
    input logic                                                 tile_written_valid,
    input logic        [ChannelW+ContextW-1:0]                  written_frame,
    input logic                                                 frame_done_valid,
    input logic        [ChannelW+ContextW-1:0]                  done_frame,
    input logic                                                 completion_valid,
    input logic                                                 completion_ready,
    input logic                                                 coded_valid,
    input logic                                                 coded_ready,
    input logic                                                 alloc_req_valid,
    input logic                                                 alloc_req_ready,
    input logic                                                 alloc_rsp_valid
);

  logic start_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) start_waiting_q <= 1'b0;
    else start_waiting_q <= start_valid && !start_ready;
  end

  // A start is asked for only where it is allowed, and held until taken
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_waiting_q |->
      enable[start_channel] && desc_count[start_channel] != '0 &&
      frame_state_q[{start_channel, start_context}] == CTX_FREE &&
      {1'b0, compl_count[start_channel]} + {1'b0, in_flight[start_channel]} <
      (QueueCountW + 1)'(ComplDepth))
  else $error("%m: frame start on channel %0d not allowed", start_channel);

  a_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=>
      start_valid && $stable(
      start_channel
  ) && $stable(
      start_context
  ))
  else $error("%m: frame start withdrawn");

  // Frames in flight plus completions queued never pass the queue depth. This
  // relies on the output stage pushing a frame's completion in the cycle of
  // its frame_done, or the cycle before.
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    a_four_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, compl_count[c]} + {1'b0, in_flight[c]} <= (QueueCountW + 1)'(ComplDepth) &&
        in_flight[c] <= QueueCountW'(NumContexts))
    else
      $error(
          "%m: channel %0d has %0d frames in flight and %0d completions",
          c,
          in_flight[c],
          compl_count[c]
      );
  end

  // Reports arrive only for frames in the matching state
  a_close_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> blocks_left_q[{close_block.channel, close_block.context_id}] != '0 &&
      frame_state_q[{close_block.channel, close_block.context_id}] inside {CTX_ADMIT, CTX_CODING})
  else $error("%m: block done for a frame that has no blocks left");

  a_written_coded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_written_valid |-> frame_state_q[written_frame] == CTX_CODED)
  else $error("%m: tile written for frame %0d before rate control had it", written_frame);

  a_done_coded :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done_valid |-> frame_state_q[done_frame] == CTX_CODED)
  else $error("%m: frame done for frame %0d that was not coded", done_frame);

  // Streams hold until taken
  a_completion_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_valid && !completion_ready |=> completion_valid)
  else $error("%m: completion dropped");

  a_coded_held :
  assert property (@(posedge clk) disable iff (!rst_n) coded_valid && !coded_ready |=> coded_valid)
  else $error("%m: frame_coded dropped");

  // One allocation answer per request, AllocLatency cycles after it
  a_alloc_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_req_valid && alloc_req_ready |-> ##AllocLatency alloc_rsp_valid)
  else $error("%m: allocation answer missing");

  a_alloc_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_rsp_valid |-> $past(
      alloc_req_valid && alloc_req_ready, AllocLatency
  ))
  else $error("%m: allocation answer without a request");

  // Start stamps of the frame contexts, to check that a channel's frames go
  // to rate control in the order they started
  logic [             31:0]       start_count_q;
  logic [2*NumChannels-1:0][31:0] stamp_q;
  logic [2*NumChannels-1:0]       behind;
  logic [2*NumChannels-1:0]       behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_count_q <= '0;
    end else if (start_valid && start_ready) begin
      start_count_q <= start_count_q + 1'b1;
      stamp_q[{start_channel, start_context}] <= start_count_q;
    end
  end

  // A frame is behind while the other context holds an older frame that has
  // not gone to rate control yet
  for (genvar f = 0; f < 2 * NumChannels; f++) begin : g_behind
    assign behind[f] = frame_state_q[f^1] inside {CTX_STARTED, CTX_SETUP, CTX_ADMIT, CTX_CODING} &&
        stamp_q[f^1] - stamp_q[f] > 32'h8000_0000;
  end

  always_ff @(posedge clk) behind_q <= behind;

  for (genvar f = 0; f < 2 * NumChannels; f++) begin : g_coded_order
    a_coded_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_state_q[f] == CTX_CODING ##1 frame_state_q[f] == CTX_CODED |-> !behind_q[f])
    else $error("%m: frame %0d went to rate control ahead of the older frame of its channel", f);
  end

endmodule
