// Adapted slope thresholds and the settings of every frame context. We fold
// each frame into the channel's threshold when its feedback arrives, in frame
// order: a frame that loaded replaces the value, then its update is added. The
// threshold of frame s is its own load, or else the value after frames up to
// s - 2 with the load of frame s - 1 applied. Since frame s can be decided
// before frame s - 1 has fed back or even decided a block, the decision reads
// the load of frame s - 1 from that frame's context words.
module fj_rdest_threshold
  import fj_pkg::*;
  import fj_rdest_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // frame feedback from fj_rate
    input  logic                                             feedback_valid,
    // final_bytes is not used for the update
    /* verilator lint_off UNUSEDSIGNAL */
    input  rate_feedback_t                                   feedback,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             feedback_applied,
    // settings of a frame context
    input  channel_t                                         lookup_channel,
    input  context_t                                         lookup_context,
    output logic                                             lookup_valid,
    output frame_params_t                                    lookup_params,
    // snapshot at a frame's first block
    input  logic                                             snap_valid,
    input  channel_t                                         snap_channel,
    input  context_t                                         snap_context,
    input  frame_params_t                                    snap_params,
    input  logic                                             snap_load,
    input  logic           [  SequenceW-1:0]                 snap_previous,
    input  logic                                             prior_load,
    input  logic signed    [ ThresholdW-1:0]                 prior_value,
    output logic                                             prior_needed,
    output logic                                             snap_ready,
    output logic                                             snap_wait,
    // adapted thresholds
    output logic           [NumChannels-1:0][ThresholdW-1:0] threshold
);

  localparam int unsigned FeedbackDepth = 4;

  // Final bytes are not needed for the update
  typedef struct packed {
    channel_t             channel;
    logic [SequenceW-1:0] sequence_number;
    logic [BudgetW-1:0]   coded_bytes;
    status_e              status;
  } feedback_entry_t;

  localparam int unsigned FeedbackW = $bits(feedback_entry_t);
  localparam int unsigned TargetW = BudgetW + 1;
  localparam int unsigned DeltaW = Log2W + 1;
  localparam int unsigned SumW = ThresholdW + 1;
  localparam logic signed [SumW-1:0] ThresholdMax = SumW'(32767);
  localparam logic signed [SumW-1:0] ThresholdMin = -SumW'(32768);

  // Channel state, folded in frame order
  logic signed     [ ThresholdW-1:0] current_q         [NumChannels];
  logic signed     [ ThresholdW-1:0] previous_q        [NumChannels];
  logic            [  SequenceW-1:0] last_seq_q        [NumChannels];
  logic            [NumChannels-1:0] last_valid_q;

  // Latest decided load not folded yet, shown on the threshold output
  logic            [NumChannels-1:0] shown_valid_q;
  logic            [  SequenceW-1:0] shown_seq_q       [NumChannels];
  logic signed     [ ThresholdW-1:0] shown_value_q     [NumChannels];

  // Frame contexts
  frame_params_t                     entry_q           [NumChannels] [NumContexts];
  logic            [NumContexts-1:0] entry_valid_q     [NumChannels];
  logic            [NumContexts-1:0] entry_pending_q   [NumChannels];
  logic            [NumContexts-1:0] entry_load_q      [NumChannels];

  // Feedback queue
  logic                              queue_valid;
  logic                              queue_ready;
  logic                              queue_in_ready;
  feedback_entry_t                   queue_in;
  feedback_entry_t                   queue_head;
  logic            [  FeedbackW-1:0] queue_data;
  // The bound checker reads the overflow flag, and the occupancy outputs are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              feedback_overflow;
  logic            [            2:0] queue_count;
  logic                              queue_full;
  logic                              queue_empty;
  logic                              queue_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Feedback pipeline. The frame's fields travel with it to the fold.
  typedef struct packed {
    channel_t                     channel;
    logic [SequenceW-1:0]         sequence_number;
    logic                         found;
    context_t                     context_id;
    logic                         load;
    logic signed [ThresholdW-1:0] load_value;
    logic                         takes_update;
  } fold_info_t;

  logic                           lookup_stage_q;
  logic                           target_stage_q;
  logic                           exponent_stage_q;
  logic                           log2_stage_q;
  logic                           fold_stage_q;
  fold_info_t                     lookup_info_q;
  fold_info_t                     target_info_q;
  fold_info_t                     exponent_info_q;
  fold_info_t                     log2_info_q;
  fold_info_t                     fold_info_q;
  logic          [   BudgetW-1:0] lookup_coded_q;
  logic          [   BudgetW-1:0] lookup_budget_q;
  logic          [   BudgetW-1:0] target_coded_q;
  logic          [   TargetW-1:0] target_q;
  logic          [   BudgetW-1:0] exponent_coded_q;
  logic          [   TargetW-1:0] exponent_target_q;
  logic          [ ExponentW-1:0] coded_exponent_q;
  logic          [ ExponentW-1:0] target_exponent_q;
  logic          [     Log2W-1:0] coded_log2_q;
  logic          [     Log2W-1:0] target_log2_q;
  logic signed   [    DeltaW-1:0] delta_q;
  logic                           fb_found;
  context_t                       fb_context;
  fold_info_t                     fb_info;
  logic                           pipeline_busy;

  // Fold
  logic signed   [ThresholdW-1:0] fold_base;
  logic signed   [      SumW-1:0] sum;
  logic signed   [ThresholdW-1:0] updated;
  logic                           fold_takes_update;
  logic                           fold_shown;
  channel_t                       fold_channel;
  logic          [ SequenceW-1:0] fold_sequence;

  // Snapshot
  context_t                       other_context;
  logic          [ SequenceW-1:0] other_sequence;
  logic          [ SequenceW-1:0] other_gap;
  logic                           previous_folded;
  logic          [ SequenceW-1:0] shown_gap;
  logic                           shown_later;
  logic signed   [ThresholdW-1:0] snapshot;
  logic                           snap_take;
  frame_params_t                  snap_entry;

  fj_fifo #(
      .WIDTH(FeedbackW),
      .DEPTH(FeedbackDepth)
  ) u_feedback_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (feedback_valid),
      .in_ready   (queue_in_ready),
      .in_data    (queue_in),
      .out_valid  (queue_valid),
      .out_ready  (queue_ready),
      .out_data   (queue_data),
      .count      (queue_count),
      .full       (queue_full),
      .empty      (queue_empty),
      .almost_full(queue_almost_full)
  );

  // The pipeline takes a feedback every cycle, so the queue never holds more
  // than one and only registers the input.
  assign feedback_overflow = feedback_valid && !queue_in_ready;
  assign queue_in = '{
          channel: feedback.channel,
          sequence_number: feedback.sequence_number,
          coded_bytes: feedback.coded_bytes,
          status: feedback.status
      };
  assign queue_head = feedback_entry_t'(queue_data);

  // Every feedback goes through the pipeline in its own slot, in arrival
  // order, so folds of one channel see each other's results. Feedback goes
  // before a snapshot, which waits until every received feedback is folded.
  assign pipeline_busy = lookup_stage_q || target_stage_q || exponent_stage_q || log2_stage_q ||
      fold_stage_q;
  assign queue_ready = 1'b1;

  // Context of the fed-back frame
  always_comb begin
    fb_found   = 1'b0;
    fb_context = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (entry_valid_q[queue_head.channel][c] &&
          entry_q[queue_head.channel][c].sequence_number == queue_head.sequence_number) begin
        fb_found   = 1'b1;
        fb_context = ContextW'(c);
      end
    end
  end

  // Frames that end with AXI, CONFIG or BUDGET take no update but still fold their load
  always_comb begin
    fb_info.channel = queue_head.channel;
    fb_info.sequence_number = queue_head.sequence_number;
    fb_info.found = fb_found;
    fb_info.context_id = fb_context;
    fb_info.load = fb_found && entry_load_q[queue_head.channel][fb_context];
    fb_info.load_value = entry_q[queue_head.channel][fb_context].threshold;
    fb_info.takes_update = fb_found &&
        (queue_head.status == STATUS_OK || queue_head.status == STATUS_RING);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_stage_q   <= 1'b0;
      target_stage_q   <= 1'b0;
      exponent_stage_q <= 1'b0;
      log2_stage_q     <= 1'b0;
      fold_stage_q     <= 1'b0;
    end else begin
      lookup_stage_q   <= queue_valid && queue_ready;
      target_stage_q   <= lookup_stage_q;
      exponent_stage_q <= target_stage_q;
      log2_stage_q     <= exponent_stage_q;
      fold_stage_q     <= log2_stage_q;
    end
  end

  // Lookup
  always_ff @(posedge clk) begin
    lookup_info_q   <= fb_info;
    lookup_coded_q  <= queue_head.coded_bytes;
    lookup_budget_q <= entry_q[queue_head.channel][fb_context].budget;
  end

  // Target B + B / 2, then both exponents, both log2 values and the step
  always_ff @(posedge clk) begin
    target_info_q     <= lookup_info_q;
    target_coded_q    <= lookup_coded_q;
    target_q          <= TargetW'(lookup_budget_q) + TargetW'(lookup_budget_q >> 1);

    exponent_info_q   <= target_info_q;
    exponent_coded_q  <= target_coded_q;
    exponent_target_q <= target_q;
    coded_exponent_q  <= top_bit(Log2InW'(target_coded_q));
    target_exponent_q <= top_bit(Log2InW'(target_q));

    log2_info_q       <= exponent_info_q;
    coded_log2_q      <= log2_value(Log2InW'(exponent_coded_q), coded_exponent_q);
    target_log2_q     <= log2_value(Log2InW'(exponent_target_q), target_exponent_q);

    fold_info_q       <= log2_info_q;
    delta_q           <= $signed({1'b0, coded_log2_q}) - $signed({1'b0, target_log2_q});
  end

  // Saturating fold. A frame that loaded starts from its value.
  assign fold_channel = fold_info_q.channel;
  assign fold_sequence = fold_info_q.sequence_number;
  assign fold_base = fold_info_q.load ? fold_info_q.load_value : current_q[fold_channel];
  assign sum = SumW'(fold_base) + SumW'(delta_q);
  assign updated = sum > ThresholdMax ? ThresholdW'(ThresholdMax) :
      sum < ThresholdMin ? ThresholdW'(ThresholdMin) : ThresholdW'(sum);

  assign fold_takes_update = fold_info_q.takes_update;
  assign fold_shown = shown_valid_q[fold_channel] && shown_seq_q[fold_channel] == fold_sequence;

  assign feedback_applied = fold_stage_q;

  // Snapshot decision. Frame s - 1 is either folded already, so the value
  // before its update is kept, or still in flight, so its context words tell
  // whether it loaded. The context is read only when it is needed, so a
  // context not written since reset is never read.
  assign previous_folded = last_valid_q[snap_channel] && last_seq_q[snap_channel] == snap_previous;
  assign prior_needed = !previous_folded &&
      (snap_params.sequence_number != '0 || last_valid_q[snap_channel]);

  // A frame two or more older that has decided a block but not fed back yet
  // holds the snapshot until its feedback arrives.
  assign other_context = !snap_context;
  assign other_sequence = entry_q[snap_channel][other_context].sequence_number;
  assign other_gap = snap_params.sequence_number - other_sequence;
  assign snap_wait = !snap_load && entry_valid_q[snap_channel][other_context] &&
      entry_pending_q[snap_channel][other_context] && other_gap >= SequenceW'(2) &&
      !other_gap[SequenceW-1];
  assign snap_ready = !pipeline_busy && !queue_valid;
  assign snap_take = snap_valid && snap_ready && !snap_wait;

  always_comb begin
    if (snap_load) snapshot = snap_params.threshold;
    else if (previous_folded) snapshot = previous_q[snap_channel];
    else if (prior_load) snapshot = prior_value;
    else snapshot = current_q[snap_channel];
  end

  // Loads decided out of frame order leave the later one on show
  assign shown_gap   = snap_params.sequence_number - shown_seq_q[snap_channel];
  assign shown_later = !shown_valid_q[snap_channel] || !shown_gap[SequenceW-1];

  // Channel state and frame contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        current_q[ch]       <= '0;
        previous_q[ch]      <= '0;
        last_seq_q[ch]      <= '0;
        shown_seq_q[ch]     <= '0;
        shown_value_q[ch]   <= '0;
        entry_valid_q[ch]   <= '0;
        entry_pending_q[ch] <= '0;
        entry_load_q[ch]    <= '0;
      end
      last_valid_q  <= '0;
      shown_valid_q <= '0;
    end else begin
      if (fold_stage_q) begin
        if (fold_info_q.found) entry_pending_q[fold_channel][fold_info_q.context_id] <= 1'b0;
        previous_q[fold_channel]   <= fold_base;
        current_q[fold_channel]    <= fold_takes_update ? updated : fold_base;
        last_seq_q[fold_channel]   <= fold_sequence;
        last_valid_q[fold_channel] <= 1'b1;
        if (fold_shown) shown_valid_q[fold_channel] <= 1'b0;
      end
      if (snap_take) begin
        entry_valid_q[snap_channel][snap_context]   <= 1'b1;
        entry_pending_q[snap_channel][snap_context] <= 1'b1;
        entry_load_q[snap_channel][snap_context]    <= snap_load;
        if (snap_load && shown_later) begin
          shown_valid_q[snap_channel] <= 1'b1;
          shown_seq_q[snap_channel]   <= snap_params.sequence_number;
          shown_value_q[snap_channel] <= snap_params.threshold;
        end
      end
    end
  end

  always_comb begin
    snap_entry = snap_params;
    snap_entry.threshold = snapshot;
  end

  always_ff @(posedge clk) begin
    if (snap_take) entry_q[snap_channel][snap_context] <= snap_entry;
  end

  assign lookup_valid  = entry_valid_q[lookup_channel][lookup_context];
  assign lookup_params = entry_q[lookup_channel][lookup_context];

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      threshold[ch] = shown_valid_q[ch] ? shown_value_q[ch] : current_q[ch];
    end
  end

endmodule
