// MQ coder of one block coder: eight engines, the paged coder buffer and the
// drain. A job is taken when the engines are free and a completion slot is
// free. Once every pass is terminated and the statistics are in, the job is
// sealed: the state its drain needs moves to a second copy, and the engines
// take the next job while the drain asks for coded-area space, writes the
// kept passes and the record fields. The job is reported done only after all
// its write responses are back.
module fj_mq_coder
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned BUFFER_PAGES = NumPages
) (
    input  logic                         clk,
    input  logic                         rst_n,
           fj_sym_if.mq                  sym,
    output logic                         wr_req_valid,
    input  logic                         wr_req_ready,
    output addr_t                        wr_req_addr,
    output logic        [   MemLenW-1:0] wr_req_len,
    output logic                         wr_beat_valid,
    input  logic                         wr_beat_ready,
    output beat_t                        wr_beat,
    input  logic                         resp_valid,
    input  logic                         resp_error,
    output logic                         alloc_req_valid,
    input  logic                         alloc_req_ready,
    output channel_t                     alloc_req_channel,
    output context_t                     alloc_req_context,
    output logic        [TileIndexW-1:0] alloc_req_tile,
    output logic        [ JobBytesW-1:0] alloc_req_bytes,
    input  logic                         alloc_rsp_valid,
    input  addr_t                        alloc_rsp_addr,
    output logic                         done_valid,
    input  logic                         done_ready,
    output job_t                         done_job,
    output logic                         done_error,
    output logic                         event_valid,
    input  logic                         event_ready,
    output channel_t                     event_channel
);

  typedef enum logic [1:0] {
    CODER_IDLE,
    CODER_START,
    CODER_CODE
  } coder_state_e;

  typedef enum logic [2:0] {
    DRAIN_IDLE,
    DRAIN_ALLOC,
    DRAIN_ADDRESS,
    DRAIN_DATA,
    DRAIN_HEADER,
    DRAIN_RECORD
  } drain_state_e;

  coder_state_e state_q;
  coder_state_e state_next;
  drain_state_e drain_state_q;
  job_t job_q;
  logic [PassW-1:0] first_pass_q;
  logic [PassW-1:0] pass_count_q;
  logic [MaxPasses-1:0] in_job;
  addr_t coded_addr_q;
  logic job_start;
  logic job_take;
  logic seal;

  // Sealed job, as its drain and record need it
  job_t drain_job_q;
  logic [PassW-1:0] drain_first_pass_q;
  logic [PassW-1:0] drain_pass_count_q;
  logic [JobBytesW-1:0] drain_bytes_q;
  logic drain_overflow_q;
  pass_stat_t drain_stat_q[MaxPasses];
  logic [MaxPasses-1:0] drain_kept;
  logic [PassLengthW-1:0] drain_length[MaxPasses];

  // Passes of the offered job
  job_t offered;
  logic offered_top;
  logic [PassW-1:0] offered_three;
  logic [PassW-1:0] offered_count;
  logic [PassW-1:0] offered_below;
  logic [PassW-1:0] offered_first;

  assign offered = sym.job;
  assign offered_top = offered.top_plane == offered.num_planes - PlaneW'(1);
  assign offered_three = {offered.plane_count, 1'b0} + PassW'(offered.plane_count);
  assign offered_count = (offered.plane_count == '0) ? '0 :
      offered_three - (offered_top ? PassW'(2) : '0);
  assign offered_below = PassW'(offered.num_planes - PlaneW'(2) - offered.top_plane);
  assign offered_first = (offered_top || offered.plane_count == '0) ? '0 :
      {offered_below[PassW-2:0], 1'b0} + offered_below + PassW'(1);

  // Readies toward fj_t1 come straight from registers, which take the next
  // state of the job sequence, the tracker and the statistics count. They are
  // low in reset.
  logic job_ready_q;
  logic stat_ready_q;
  logic lanes_open_next;
  logic tracker_free_next;
  logic stats_done_next;

  assign sym.job_ready = job_ready_q;
  assign job_take = sym.job_valid && job_ready_q;
  assign job_start = state_q == CODER_START;

  always_comb begin
    for (int pass = 0; pass < MaxPasses; pass++) begin
      in_job[pass] = PassW'(pass) < pass_count_q;
    end
  end

  // Engines
  logic [MaxPasses-1:0] lane_ready;
  logic [NumEngines-1:0] engine_valid;
  logic [NumEngines-1:0] engine_ready;
  engine_entry_t [NumEngines-1:0] engine_entry;
  logic [NumEngines-1:0] engine_idle;
  logic [MaxPasses-1:0] lane_finished;

  // Coder buffer outputs used by the engines
  logic [MaxPasses-1:0] pass_done;
  logic [MaxPasses-1:0] pass_kept;

  assign lanes_open_next = state_next == CODER_CODE;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    localparam int unsigned Lanes = (MaxPasses - engine + NumEngines - 1) / NumEngines;
    logic [Lanes-1:0] valid;
    logic [Lanes-1:0] ready;
    symbol_t [Lanes-1:0] symbol;
    logic [Lanes-1:0] last;
    logic [Lanes-1:0] none;
    logic [Lanes-1:0] drop;
    logic [Lanes-1:0] finished;

    for (genvar slot = 0; slot < Lanes; slot++) begin : g_lane
      localparam int unsigned Lane = engine + NumEngines * slot;
      assign valid[slot] = sym.sym_valid[Lane];
      assign symbol[slot] = sym.sym[Lane];
      assign last[slot] = sym.sym_last[Lane];
      assign none[slot] = sym.sym_none[Lane];
      assign drop[slot] = !pass_kept[Lane];
      assign lane_ready[Lane] = ready[slot];
      assign lane_finished[Lane] = finished[slot];
    end

    fj_mq_engine #(
        .LANES(Lanes)
    ) u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .job_start      (job_start),
        .lanes_open_next(lanes_open_next),
        .lane_valid     (valid),
        .lane_ready     (ready),
        .lane_sym       (symbol),
        .lane_last      (last),
        .lane_none      (none),
        .lane_drop      (drop),
        .lane_finished  (finished),
        .idle           (engine_idle[engine]),
        .out_valid      (engine_valid[engine]),
        .out_ready      (engine_ready[engine]),
        .out_entry      (engine_entry[engine])
    );
  end

  assign sym.sym_ready = lane_ready;

  // Coder buffer
  logic [JobBytesW-1:0] kept_bytes;
  logic dropped_any;
  logic buffer_busy;
  logic data_start;
  logic drain_credit;
  logic read_valid;
  logic [WordW-1:0] read_word;
  logic [2:0] read_bytes;
  logic read_last;

  fj_mq_buffer #(
      .BUFFER_PAGES(BUFFER_PAGES)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (job_start),
      .pass_count   (pass_count_q),
      .engine_valid (engine_valid),
      .engine_ready (engine_ready),
      .engine_entry (engine_entry),
      .pass_done    (pass_done),
      .pass_kept    (pass_kept),
      .kept_bytes   (kept_bytes),
      .dropped_any  (dropped_any),
      .busy         (buffer_busy),
      .seal         (seal),
      .sealed_kept  (drain_kept),
      .sealed_length(drain_length),
      .drain_start  (data_start),
      .drain_credit (drain_credit),
      .read_valid   (read_valid),
      .read_word    (read_word),
      .read_bytes   (read_bytes),
      .read_last    (read_last)
  );

  // Pass statistics
  pass_stat_t pass_stat_q[MaxPasses];
  logic [PassW-1:0] stat_count_q;
  logic stats_done_q;

  assign sym.stat_ready = stat_ready_q;

  always_comb begin
    stats_done_next = stats_done_q;
    if (job_start) stats_done_next = pass_count_q == '0;
    else if (sym.stat_valid && stat_ready_q && sym.stat_last) stats_done_next = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_count_q <= '0;
      stats_done_q <= 1'b0;
    end else begin
      stats_done_q <= stats_done_next;
      if (job_start) stat_count_q <= '0;
      else if (sym.stat_valid && stat_ready_q) stat_count_q <= stat_count_q + PassW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      for (int pass = 0; pass < MaxPasses; pass++) pass_stat_q[pass] <= '0;
    end else if (sym.stat_valid && sym.stat_ready && stat_count_q < PassW'(MaxPasses)) begin
      pass_stat_q[stat_count_q] <= sym.stat;
    end
  end

  // Seal and drain
  logic record_start;
  logic data_done;
  logic record_done;
  logic job_coded;

  // A dropped pass is over once its lane has given its last beat and
  // nothing of it is left in an engine or at the buffer input
  logic [MaxPasses-1:0] pass_over;

  assign pass_over = pass_done | ~in_job | (~pass_kept & lane_finished);
  assign job_coded = state_q == CODER_CODE && stats_done_q && pass_over == '1 &&
      engine_idle == '1 && !buffer_busy;
  assign seal = job_coded && drain_state_q == DRAIN_IDLE;
  assign data_start = drain_state_q == DRAIN_ADDRESS && alloc_rsp_valid;
  assign record_start = drain_state_q == DRAIN_HEADER || (drain_state_q == DRAIN_DATA && data_done);

  // The scalars of the copy are reset, because the drain's control reads them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_first_pass_q <= '0;
      drain_pass_count_q <= '0;
      drain_bytes_q <= '0;
      drain_overflow_q <= 1'b0;
    end else if (seal) begin
      drain_first_pass_q <= first_pass_q;
      drain_pass_count_q <= pass_count_q;
      drain_bytes_q <= kept_bytes;
      drain_overflow_q <= dropped_any;
    end
  end

  always_ff @(posedge clk) begin
    if (seal) begin
      drain_job_q  <= job_q;
      drain_stat_q <= pass_stat_q;
    end
  end

  fj_mq_drain u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (drain_job_q),
      .first_pass  (drain_first_pass_q),
      .pass_count  (drain_pass_count_q),
      .pass_kept   (drain_kept),
      .pass_length (drain_length),
      .pass_stat   (drain_stat_q),
      .overflow    (drain_overflow_q),
      .coded_addr  (coded_addr_q),
      .kept_bytes  (drain_bytes_q),
      .data_start  (data_start),
      .record_start(record_start),
      .data_done   (data_done),
      .record_done (record_done),
      .read_valid  (read_valid),
      .read_word   (read_word),
      .read_bytes  (read_bytes),
      .read_last   (read_last),
      .drain_credit(drain_credit),
      .req_valid   (wr_req_valid),
      .req_ready   (wr_req_ready),
      .req_addr    (wr_req_addr),
      .req_len     (wr_req_len),
      .beat_valid  (wr_beat_valid),
      .beat_ready  (wr_beat_ready),
      .beat        (wr_beat)
  );

  // Job sequence
  always_comb begin
    unique case (state_q)
      CODER_IDLE: state_next = job_take ? CODER_START : CODER_IDLE;
      CODER_START: state_next = CODER_CODE;
      CODER_CODE: state_next = seal ? CODER_IDLE : CODER_CODE;
      default: state_next = CODER_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CODER_IDLE;
      pass_count_q <= '0;
      first_pass_q <= '0;
      job_ready_q <= 1'b0;
      stat_ready_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (job_take) begin
        pass_count_q <= offered_count;
        first_pass_q <= offered_first;
      end
      job_ready_q  <= state_next == CODER_IDLE && tracker_free_next;
      stat_ready_q <= state_next == CODER_CODE && !stats_done_next;
    end
  end

  // Drain sequence. The record comes last, so the record of a block's last job
  // is complete once every job's write responses are back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_state_q <= DRAIN_IDLE;
      coded_addr_q  <= '0;
    end else begin
      unique case (drain_state_q)
        DRAIN_IDLE: begin
          if (seal) begin
            coded_addr_q  <= '0;
            drain_state_q <= (kept_bytes == '0) ? DRAIN_HEADER : DRAIN_ALLOC;
          end
        end
        DRAIN_ALLOC: if (alloc_req_ready) drain_state_q <= DRAIN_ADDRESS;
        DRAIN_ADDRESS: begin
          if (alloc_rsp_valid) begin
            coded_addr_q  <= alloc_rsp_addr;
            drain_state_q <= DRAIN_DATA;
          end
        end
        DRAIN_DATA: if (data_done) drain_state_q <= DRAIN_RECORD;
        DRAIN_HEADER: drain_state_q <= DRAIN_RECORD;
        DRAIN_RECORD: if (record_done) drain_state_q <= DRAIN_IDLE;
        default: drain_state_q <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) job_q <= offered;
  end

  assign alloc_req_valid = drain_state_q == DRAIN_ALLOC;
  assign alloc_req_channel = drain_job_q.channel;
  assign alloc_req_context = drain_job_q.context_id;
  assign alloc_req_tile = drain_job_q.tile_index;
  assign alloc_req_bytes = drain_bytes_q;

  // Overflow warning, once per job
  logic event_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pending_q <= 1'b0;
    end else if (seal && dropped_any) begin
      event_pending_q <= 1'b1;
    end else if (event_ready) begin
      event_pending_q <= 1'b0;
    end
  end

  assign event_valid   = event_pending_q;
  assign event_channel = drain_job_q.channel;

  // Completion tracking. Responses come back in order, so they belong to the
  // older job until its count is complete.
  logic [1:0] track_valid_q;
  logic [1:0] track_valid_next;
  logic [1:0] track_sealed_q;
  logic [1:0] track_error_q;
  logic [JobBurstW-1:0] track_issued_q[2];
  logic [JobBurstW-1:0] track_returned_q[2];
  job_t track_job_q[2];
  logic track_current_q;
  logic track_drain_q;
  logic track_older_q;
  logic track_new;
  logic track_target;
  logic burst_issued;

  assign tracker_free_next = track_valid_next != 2'b11;
  assign track_new = (track_valid_q == 2'b00) ? track_older_q : !track_older_q;
  assign track_target = (track_valid_q[track_older_q] &&
      track_returned_q[track_older_q] != track_issued_q[track_older_q]) ?
      track_older_q : !track_older_q;
  assign burst_issued = wr_req_valid && wr_req_ready;

  assign done_valid = track_valid_q[track_older_q] && track_sealed_q[track_older_q] &&
      track_returned_q[track_older_q] == track_issued_q[track_older_q];
  assign done_job = track_job_q[track_older_q];
  assign done_error = track_error_q[track_older_q];

  always_comb begin
    track_valid_next = track_valid_q;
    if (job_take) track_valid_next[track_new] = 1'b1;
    if (done_valid && done_ready) track_valid_next[track_older_q] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      track_sealed_q <= '0;
      track_error_q <= '0;
      track_issued_q <= '{default: '0};
      track_returned_q <= '{default: '0};
      track_current_q <= 1'b0;
      track_drain_q <= 1'b0;
      track_older_q <= 1'b0;
    end else begin
      track_valid_q <= track_valid_next;
      if (job_take) begin
        track_sealed_q[track_new] <= 1'b0;
        track_error_q[track_new] <= 1'b0;
        track_issued_q[track_new] <= '0;
        track_returned_q[track_new] <= '0;
        track_current_q <= track_new;
      end
      if (seal) track_drain_q <= track_current_q;
      if (burst_issued) begin
        track_issued_q[track_drain_q] <= track_issued_q[track_drain_q] + JobBurstW'(1);
      end
      if (drain_state_q == DRAIN_RECORD && record_done) track_sealed_q[track_drain_q] <= 1'b1;
      if (resp_valid) begin
        track_returned_q[track_target] <= track_returned_q[track_target] + JobBurstW'(1);
        if (resp_error) track_error_q[track_target] <= 1'b1;
      end
      if (done_valid && done_ready) track_older_q <= !track_older_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) track_job_q[track_new] <= offered;
  end

endmodule
