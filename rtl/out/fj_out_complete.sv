// Frame retirement of the output stage. Each channel holds at most one frame
// here, from its end item until its completion entry is taken, and counts the
// bursts it has queued against their write responses. Once they balance, the
// frame is committed if it is good, and its completion entry goes to fj_csr;
// frame_done and the channel's retirement follow the accepted entry.
module fj_out_complete
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame records and burst accounting
    input logic          record_valid,
    input frame_record_t record,
    input logic          burst_queued,
    input channel_t      burst_channel,
    input logic          response_valid,
    input channel_t      response_channel,
    input logic          response_error,

    // Outputs
           fj_ring_if.out                     ring,
           fj_stream_if.src                   completion,
           fj_pulse_if.src                    frame_done,
    output logic            [NumChannels-1:0] retire
);

  localparam int unsigned IndexW = $clog2(NumChannels);

  logic          [NumChannels-1:0]                   held_q;
  frame_record_t                                     held_record_q    [NumChannels];
  logic          [NumChannels-1:0][OutstandingW-1:0] outstanding_q;
  logic          [NumChannels-1:0]                   failed_q;
  logic          [NumChannels-1:0]                   settled;
  logic                                              grant_valid;
  logic          [NumChannels-1:0]                   grant;
  logic          [     IndexW-1:0]                   grant_index;
  logic                                              pick;
  frame_record_t                                     picked;
  status_e                                           status;

  logic                                              out_valid_q;
  completion_t                                       out_q;
  context_t                                          out_context_q;
  logic                                              commit_valid_q;
  channel_t                                          commit_channel_q;
  logic          [    OffsetW-1:0]                   commit_pointer_q;
  logic                                              done_valid_q;
  frame_ref_t                                        done_q;
  logic          [NumChannels-1:0]                   retire_q;

  // Bursts queued less responses taken, and sticky response errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      failed_q      <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        outstanding_q[c] <= outstanding_q[c] +
            OutstandingW'(burst_queued && burst_channel == channel_t'(c)) -
            OutstandingW'(response_valid && response_channel == channel_t'(c));
        if (pick && grant[c]) failed_q[c] <= 1'b0;
        else if (response_valid && response_error && response_channel == channel_t'(c)) begin
          failed_q[c] <= 1'b1;
        end
      end
    end
  end

  // Held frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (record_valid && record.channel == channel_t'(c)) held_q[c] <= 1'b1;
        else if (pick && grant[c]) held_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid) held_record_q[record.channel] <= record;
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_settled
    assign settled[c] = held_q[c] && outstanding_q[c] == '0;
  end

  fj_rr_arb #(
      .N(NumChannels)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (settled),
      .hold       (1'b0),
      .ready      (!out_valid_q),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign pick   = grant_valid && !out_valid_q;
  assign picked = held_record_q[grant_index];

  // fj_t2's status first, then a failed write, then a drop
  always_comb begin
    if (picked.status != STATUS_OK) status = picked.status;
    else if (failed_q[grant_index]) status = STATUS_AXI;
    else if (picked.dropped) status = STATUS_RING;
    else status = STATUS_OK;
  end

  // Commit together with the entry, so software that sees the entry sees the
  // new write pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      commit_valid_q <= 1'b0;
      done_valid_q   <= 1'b0;
      retire_q       <= '0;
    end else begin
      commit_valid_q <= pick && status == STATUS_OK;
      done_valid_q <= completion.valid && completion.ready;
      retire_q <= completion.valid && completion.ready ? NumChannels'(1) << out_q.channel : '0;
      if (pick) out_valid_q <= 1'b1;
      else if (completion.ready) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      out_q.channel        <= picked.channel;
      out_q.tag            <= picked.tag;
      out_q.offset         <= picked.offset;
      out_q.length         <= status == STATUS_OK ? picked.length : '0;
      out_q.status         <= status;
      out_q.coder_overflow <= picked.coder_overflow;
      out_q.clip           <= picked.clip;
      out_context_q        <= picked.context_id;
      commit_channel_q     <= picked.channel;
      commit_pointer_q     <= picked.commit_pointer;
    end
    if (completion.valid && completion.ready) begin
      done_q <= '{channel: out_q.channel, context_id: out_context_q};
    end
  end

  assign completion.valid    = out_valid_q;
  assign completion.data     = out_q;
  assign ring.commit_valid   = commit_valid_q;
  assign ring.commit_channel = commit_channel_q;
  assign ring.commit_pointer = commit_pointer_q;
  assign frame_done.valid    = done_valid_q;
  assign frame_done.data     = done_q;
  assign retire              = retire_q;

endmodule
