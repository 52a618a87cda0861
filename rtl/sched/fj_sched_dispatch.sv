// Block slots and coder dispatch. Slots are granted on read-back requests,
// reserved slots first and common slots under the channel's cap; a ready
// block's jobs go to the job table RAM and the slot waits for a coder. Each
// cycle the oldest ready slot of every channel is found through an age
// matrix and its charge (work times 32768 / weight) and virtual finish time
// are computed. Dispatch is WF2Q+: among the channels whose virtual start is
// not ahead of the system virtual time, the smallest finish wins a coder, an
// empty one first and otherwise one whose single job has fetched its last
// coefficient, so the coder fetches its next job while the first finishes. A
// winner sits out the cycles its next candidate needs to come through, so we
// make one decision per cycle but a channel wins at most every sixth. The
// report of a job's last fetch brings the slot's next job in, or frees the
// slot after the block's last job. Each block holds a tag from intake to the
// done report of its last job, and done reports count down its jobs by tag.
module fj_sched_dispatch
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel settings
    input logic [NumChannels-1:0][  CapW-1:0] common_cap,
    input logic [NumChannels-1:0][RecipW-1:0] recip,
    // Reciprocal of the sum of all channel weights
    input logic [     RecipW-1:0]             sum_recip,

    // Slot grants
    input  logic        [NumChannels-1:0] slot_request,
    output logic                          grant_valid,
    input  logic                          grant_ready,
    output slot_grant_t                   grant_data,

    // Ready blocks
    input  logic         block_valid,
    output logic         block_accept,
    input  block_ready_t block_data,

    // Coder jobs
    output logic [NumCoders-1:0] job_valid,
    input  logic [NumCoders-1:0] job_ready,
    output job_t [NumCoders-1:0] job_data,

    // Last fetch reports of the coders. The tag is read by the checker only.
    input logic         [NumCoders-1:0] fetched_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_fetched_t [NumCoders-1:0] fetched_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Job completions, matched by their tag alone
    input  logic              done_valid,
    output logic              done_ready,
    input  logic [CoderW-1:0] done_coder,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t              done_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              done_error,

    // Block finished
    output logic        close_valid,
    output block_done_t close_block
);

  localparam int unsigned SlotIndexW = SlotW;
  localparam int unsigned MaskW = 3;
  localparam int unsigned JobSelW = JobTableAddrW - SlotW;

  // Slot state
  slot_state_e  [     NumSlots-1:0]                   state_q;
  channel_t     [     NumSlots-1:0]                   owner_q;
  logic         [     NumSlots-1:0][    NumSlots-1:0] older_q;
  logic         [     NumSlots-1:0][   BlockTagW-1:0] slot_tag_q;
  logic         [  NumChannels-1:0][CommonCountW-1:0] common_count_q;

  // Block headers and current jobs
  block_ready_t [     NumSlots-1:0]                   header_q;
  logic         [     NumSlots-1:0][        JobW-1:0] job_last_q;
  logic         [     NumSlots-1:0][        JobW-1:0] job_index_q;
  logic         [     NumSlots-1:0][       WorkW-1:0] job_work_q;
  logic         [     NumSlots-1:0][      PlaneW-1:0] job_planes_q;
  logic         [     NumSlots-1:0][      PlaneW-1:0] job_top_q;

  // Grants
  logic                                               grant_pick;
  channel_t                                           grant_channel;
  logic         [   SlotIndexW-1:0]                   grant_slot;
  logic         [     NumSlots-1:0]                   slot_free;

  // Block intake
  logic                                               intake_q;
  logic                                               intake_next;
  logic                                               accept_q;
  block_ready_t                                       intake_data_q;
  logic         [         JobW-1:0]                   intake_index_q;
  logic         [         JobW-1:0]                   intake_count;
  logic                                               intake_write;
  logic                                               intake_finish;

  // Job table
  logic                                               table_read;
  logic         [JobTableAddrW-1:0]                   table_read_addr;
  logic         [    JobEntryW-1:0]                   table_read_data;
  logic         [JobTableAddrW-1:0]                   table_write_addr;
  logic         [    JobEntryW-1:0]                   table_write_data;

  // Block tags
  logic         [ NumBlockTags-1:0]                   tag_valid;
  channel_t     [ NumBlockTags-1:0]                   tag_channel;
  // The jobs left of each tag are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ NumBlockTags-1:0][        JobW-1:0] tag_left;
  /* verilator lint_on UNUSEDSIGNAL */
  // The registered tag search is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               tag_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               tag_free_next;
  logic         [    BlockTagW-1:0]                   tag_next;

  // Last fetch reports
  logic         [    NumCoders-1:0]                   fetch_pending_q;
  job_fetched_t [    NumCoders-1:0]                   fetch_report_q;
  logic                                               fetch_pick;
  logic         [    NumCoders-1:0]                   fetch_onehot;
  logic         [       CoderW-1:0]                   fetch_coder;
  logic                                               fetch1_q;
  logic         [       CoderW-1:0]                   fetch1_coder_q;
  // The tag of a fetch report is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  job_fetched_t                                       fetch1_report_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               fetch1_last;
  logic         [   SlotIndexW-1:0]                   fetch1_slot;
  channel_t                                           fetch_slot_owner;
  logic         [         JobW-1:0]                   fetch_slot_index;
  logic                                               next2_q;
  logic         [   SlotIndexW-1:0]                   next2_slot_q;

  // Completions
  logic                                               done_ready_q;
  logic                                               done1_q;
  logic         [       CoderW-1:0]                   done1_coder_q;
  logic         [    BlockTagW-1:0]                   done1_tag_q;
  logic                                               done1_error_q;
  // The closing done report is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               done_closes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     NumSlots-1:0]                   intake_onehot;

  // Dispatch pipeline: candidate (1), charge (2), finish time (3), order (4)
  logic         [     NumSlots-1:0]                   slot_ready;
  logic         [     NumSlots-1:0]                   slot_oldest;
  logic         [  NumChannels-1:0]                   cand_valid_q;
  logic         [  NumChannels-1:0][  SlotIndexW-1:0] cand_slot_q;
  logic         [  NumChannels-1:0][       WorkW-1:0] cand_work_q;
  logic         [  NumChannels-1:0]                   charge_valid_q;
  logic         [  NumChannels-1:0][  SlotIndexW-1:0] charge_slot_q;
  logic         [  NumChannels-1:0][       WorkW-1:0] charge_work_q;
  vtime_t       [  NumChannels-1:0]                   charge_q;
  logic         [  NumChannels-1:0]                   finish_valid_q;
  logic         [  NumChannels-1:0][  SlotIndexW-1:0] finish_slot_q;
  logic         [  NumChannels-1:0][       WorkW-1:0] finish_work_q;
  vtime_t       [  NumChannels-1:0]                   finish_charge_q;
  vtime_t       [  NumChannels-1:0]                   finish_q;
  logic         [  NumChannels-1:0]                   backlog_q;
  logic         [  NumChannels-1:0]                   busy_q;
  logic         [  NumChannels-1:0]                   below_floor;
  logic         [  NumChannels-1:0][  SlotIndexW-1:0] order_slot_q;
  logic         [  NumChannels-1:0][       WorkW-1:0] order_work_q;
  vtime_t       [  NumChannels-1:0]                   order_charge_q;
  logic         [  NumChannels-1:0][ NumChannels-1:0] start_beats_q;
  logic         [  NumChannels-1:0][ NumChannels-1:0] finish_beats_q;
  logic         [  NumChannels-1:0]                   started_q;
  logic         [  NumChannels-1:0]                   eligible_q;
  logic         [  NumChannels-1:0][       MaskW-1:0] mask_q;
  logic         [  NumChannels-1:0]                   waiting;
  logic         [  NumChannels-1:0]                   contender;
  logic         [  NumChannels-1:0]                   earliest;
  logic         [  NumChannels-1:0]                   eligible;
  logic         [  NumChannels-1:0]                   winner;
  logic         [    NumCoders-1:0][  CoderJobsW-1:0] coder_jobs_q;
  logic         [    NumCoders-1:0]                   coder_fetched_q;
  logic         [    NumCoders-1:0]                   coder_loading;
  logic         [    NumCoders-1:0]                   coder_empty;
  logic         [    NumCoders-1:0]                   coder_room;
  logic                                               coder_found;
  logic         [       CoderW-1:0]                   coder_pick;
  vtime_t       [  NumChannels-1:0]                   vtime_q;
  logic                                               issue_q;
  channel_t                                           issue_channel_q;
  logic         [   SlotIndexW-1:0]                   issue_slot_q;
  logic         [       CoderW-1:0]                   issue_coder_q;
  logic         [    BlockTagW-1:0]                   issue_tag;
  logic         [        WorkW-1:0]                   issue_work_q;
  vtime_t                                             issue_charge_q;
  vtime_t                                             issue_vtime_q;
  logic         [    NumCoders-1:0]                   job_valid_q;
  job_t         [    NumCoders-1:0]                   job_q;
  job_t                                               issue_job;
  // The job arrays of a header went to the job table
  /* verilator lint_off UNUSEDSIGNAL */
  block_ready_t                                       issue_header;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_t                                           issue_owner;
  logic         [         JobW-1:0]                   issue_index;
  logic         [         JobW-1:0]                   issue_last;
  logic         [       PlaneW-1:0]                   issue_top;
  logic         [       PlaneW-1:0]                   issue_planes;
  logic         [        WorkW-1:0]                   issue_work;

  // System virtual time, advanced by the work served over the weight sum
  vtime_t                                             system_q;
  logic                                               advance_q;
  vtime_t                                             advance_start_q;
  vtime_t                                             advance_amount_q;
  logic                                               catch_q;
  vtime_t                                             catch_start_q;
  vtime_t                                             catch_amount_q;
  vtime_t                                             catch_sum_q;
  vtime_t                                             keep_floor_q;
  vtime_t                                             advance_floor_q;
  vtime_t                                             catch_floor_q;

  // -------------------------------------------------------------------------
  // Slot grants

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_free
    assign slot_free[s] = state_q[s] == SLOT_FREE;
  end

  fj_sched_grant u_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_free   (slot_free),
      .common_count(common_count_q),
      .common_cap  (common_cap),
      .slot_request(slot_request),
      .grant_valid (grant_valid),
      .grant_ready (grant_ready),
      .grant_data  (grant_data),
      .pick        (grant_pick),
      .pick_channel(grant_channel),
      .pick_slot   (grant_slot)
  );

  // -------------------------------------------------------------------------
  // Block intake: jobs 1 and up go to the job table, one per cycle, and the
  // slot becomes ready once they are written. A block is taken only while a
  // tag is free, and takes that tag as it becomes ready.

  assign intake_count  = (block_data.job_count == '0) ? JobW'(1) : block_data.job_count;
  assign intake_write  = intake_q && intake_index_q < intake_data_q.job_count;
  assign intake_finish = intake_q && !intake_write;

  always_comb begin
    intake_next = intake_q;
    if (block_valid && block_accept) intake_next = 1'b1;
    else if (intake_finish) intake_next = 1'b0;
  end

  // The accept is a register of its own, so no path runs from reset or from
  // the tag search to the read-back side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_q <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      intake_q <= intake_next;
      accept_q <= !intake_next && tag_free_next;
    end
  end

  assign block_accept = accept_q;

  always_ff @(posedge clk) begin
    if (block_valid && block_accept) begin
      intake_data_q           <= block_data;
      intake_data_q.job_count <= intake_count;
      intake_index_q          <= JobW'(1);
    end else if (intake_write) begin
      intake_index_q <= intake_index_q + 1'b1;
    end
  end

  assign table_write_addr = {intake_data_q.slot, intake_index_q[JobSelW-1:0]};
  assign table_write_data = {
    intake_data_q.job_work[intake_index_q[JobSelW-1:0]],
    intake_data_q.job_plane_count[intake_index_q[JobSelW-1:0]]
  };

  fj_ram_1r1w #(
      .DEPTH(JobTableDepth),
      .WIDTH(JobEntryW)
  ) u_job_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (table_read),
      .read_addr (table_read_addr),
      .read_data (table_read_data),
      .write_en  (intake_write),
      .write_addr(table_write_addr),
      .write_data(table_write_data)
  );

  // -------------------------------------------------------------------------
  // Block tags

  fj_sched_tags u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (intake_finish),
      .take_channel(intake_data_q.channel),
      .take_context(intake_data_q.context_id),
      .take_tile   (intake_data_q.tile_index),
      .take_jobs   (intake_data_q.job_count),
      .free        (tag_free),
      .free_next   (tag_free_next),
      .next        (tag_next),
      .done_valid  (done1_q),
      .done_tag    (done1_tag_q),
      .done_error  (done1_error_q),
      .done_closes (done_closes),
      .close_valid (close_valid),
      .close_block (close_block),
      .in_use      (tag_valid),
      .owner       (tag_channel),
      .jobs_left   (tag_left)
  );

  // -------------------------------------------------------------------------
  // Last fetch reports: each coder's report waits in its own register, one is
  // taken per cycle, and the slot takes its next job or goes back to the free
  // pool. A coder reports its next job's fetch only after this one has been
  // taken, because that job is issued only then.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_q <= '0;
    end else begin
      for (int k = 0; k < NumCoders; k++) begin
        if (fetched_valid[k]) fetch_pending_q[k] <= 1'b1;
        else if (fetch_onehot[k]) fetch_pending_q[k] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumCoders; k++) begin
      if (fetched_valid[k]) fetch_report_q[k] <= fetched_data[k];
    end
  end

  fj_rr_arb #(
      .N(NumCoders)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_pending_q),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(fetch_pick),
      .grant      (fetch_onehot),
      .grant_index(fetch_coder)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) fetch1_q <= 1'b0;
    else fetch1_q <= fetch_pick;
  end

  always_ff @(posedge clk) begin
    if (fetch_pick) fetch1_coder_q <= fetch_coder;
    for (int k = 0; k < NumCoders; k++) begin
      if (fetch_onehot[k]) fetch1_report_q <= fetch_report_q[k];
    end
  end

  assign fetch1_slot = fetch1_report_q.slot;
  assign fetch1_last = fetch1_report_q.last_job;

  // Slot arrays are read through loops over their entries, because the slot
  // index can name more entries than there are slots
  always_comb begin
    fetch_slot_owner = '0;
    fetch_slot_index = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (fetch1_slot == SlotIndexW'(s)) begin
        fetch_slot_owner = owner_q[s];
        fetch_slot_index = job_index_q[s];
      end
    end
  end

  assign table_read = fetch1_q && !fetch1_last;
  assign table_read_addr = {fetch1_slot, JobSelW'(fetch_slot_index + 1'b1)};

  always_ff @(posedge clk) begin
    if (!rst_n) next2_q <= 1'b0;
    else next2_q <= table_read;
  end

  always_ff @(posedge clk) begin
    if (table_read) next2_slot_q <= fetch1_slot;
  end

  // -------------------------------------------------------------------------
  // Completions: the coder has room again, and the tag counts the job down.
  // The block closes with the last of its done reports.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_ready_q <= 1'b0;
      done1_q      <= 1'b0;
    end else begin
      done_ready_q <= 1'b1;
      done1_q      <= done_valid && done_ready;
    end
  end

  assign done_ready = done_ready_q;

  always_ff @(posedge clk) begin
    if (done_valid && done_ready) begin
      done1_coder_q <= done_coder;
      done1_tag_q   <= done_job.tag;
      done1_error_q <= done_error;
    end
  end

  // -------------------------------------------------------------------------
  // Slot state, ownership and age

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= {NumSlots{SLOT_FREE}};
      owner_q        <= '0;
      older_q        <= '0;
      common_count_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        logic [CommonCountW-1:0] count;
        count = common_count_q[c];
        if (grant_pick && grant_channel == channel_t'(c) && grant_slot >= SlotIndexW'(NumReservedSlots))
          count = count + 1'b1;
        if (fetch1_q && fetch1_last && fetch_slot_owner == channel_t'(c) &&
            fetch1_slot >= SlotIndexW'(NumReservedSlots))
          count = count - 1'b1;
        common_count_q[c] <= count;
      end

      for (int s = 0; s < NumSlots; s++) begin
        // granted to read-back
        if (grant_pick && grant_slot == SlotIndexW'(s)) begin
          state_q[s] <= SLOT_FILLING;
          owner_q[s] <= grant_channel;
        end

        // block ready, youngest of all
        if (intake_finish) begin
          if (intake_data_q.slot == SlotIndexW'(s)) begin
            state_q[s] <= SLOT_READY;
            older_q[s] <= '0;
          end else begin
            older_q[s] <= older_q[s] | intake_onehot;
          end
        end

        // job taken by a coder
        if (issue_q && issue_slot_q == SlotIndexW'(s)) state_q[s] <= SLOT_CODING;

        // last coefficient fetched: the slot waits for its next job, whose
        // table entry arrives in the next cycle
        if (fetch1_q && fetch1_slot == SlotIndexW'(s)) begin
          state_q[s] <= fetch1_last ? SLOT_FREE : SLOT_READY;
        end
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_intake_onehot
    assign intake_onehot[s] = intake_data_q.slot == SlotIndexW'(s);
  end

  // Current job of each slot
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (intake_finish && intake_data_q.slot == SlotIndexW'(s)) begin
        header_q[s] <= intake_data_q;
        slot_tag_q[s] <= tag_next;
        job_last_q[s] <= intake_data_q.job_count - 1'b1;
        job_index_q[s] <= '0;
        job_work_q[s] <= intake_data_q.job_work[0];
        job_planes_q[s] <= intake_data_q.job_plane_count[0];
        job_top_q[s] <= intake_data_q.num_planes == '0 ? '0 : intake_data_q.num_planes - 1'b1;
      end
      if (next2_q && next2_slot_q == SlotIndexW'(s)) begin
        job_index_q[s]  <= job_index_q[s] + 1'b1;
        job_top_q[s]    <= job_top_q[s] - job_planes_q[s];
        job_work_q[s]   <= table_read_data[JobEntryW-1:PlaneW];
        job_planes_q[s] <= table_read_data[PlaneW-1:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Dispatch stage 0: oldest ready slot of every channel

  for (genvar s = 0; s < NumSlots; s++) begin : g_oldest
    logic [NumSlots-1:0] ahead;
    assign slot_ready[s] = state_q[s] == SLOT_READY && !(next2_q && next2_slot_q == SlotIndexW'(s));
    for (genvar j = 0; j < NumSlots; j++) begin : g_ahead
      assign ahead[j] = slot_ready[j] && owner_q[j] == owner_q[s] && older_q[j][s];
    end
    assign slot_oldest[s] = slot_ready[s] && ahead == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        cand_valid_q[c] <= 1'b0;
        for (int s = 0; s < NumSlots; s++) begin
          if (slot_oldest[s] && owner_q[s] == channel_t'(c)) cand_valid_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      cand_slot_q[c] <= '0;
      cand_work_q[c] <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_oldest[s] && owner_q[s] == channel_t'(c)) begin
          cand_slot_q[c] <= SlotIndexW'(s);
          cand_work_q[c] <= job_work_q[s];
        end
      end
    end
  end

  // A channel with a block ready or in a coder is backlogged, even while it
  // has no job ready between two jobs of a block. Such a block holds a tag
  // until its last job is done.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        busy_q[c] <= 1'b0;
        for (int t = 0; t < NumBlockTags; t++) begin
          if (tag_valid[t] && tag_channel[t] == channel_t'(c)) busy_q[c] <= 1'b1;
        end
      end
    end
  end

  assign backlog_q = cand_valid_q | busy_q;

  // A stage holds a channel's candidate only while the channel has had one
  // since the candidate was found, because the virtual time of a channel
  // without one may be raised to the system virtual time under it. A raise
  // to the floor under a held candidate leaves its finish time low by the
  // raise, which only favours a channel that is far behind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_valid_q <= '0;
      finish_valid_q <= '0;
      started_q      <= '0;
    end else begin
      charge_valid_q <= cand_valid_q;
      finish_valid_q <= charge_valid_q & cand_valid_q;
      started_q      <= finish_valid_q & cand_valid_q;
    end
  end

  // Stage 2: charge, the estimated work (at least one unit) times the
  // reciprocal of the weight
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      logic [WorkW-1:0] charged;
      charged = cand_work_q[c] == '0 ? WorkW'(1) : cand_work_q[c];
      charge_q[c]      <= VtimeW'((charged * recip[c]) >> DispatchCostShift);
      charge_slot_q[c] <= cand_slot_q[c];
      charge_work_q[c] <= charged;
    end
  end

  // Stage 3: virtual finish time
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      finish_q[c]        <= vtime_q[c] + charge_q[c];
      finish_charge_q[c] <= charge_q[c];
      finish_slot_q[c]   <= charge_slot_q[c];
      finish_work_q[c]   <= charge_work_q[c];
    end
  end

  // Stage 4: order of the start and finish times, and eligibility against
  // the system virtual time
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumChannels; i++) begin
      order_charge_q[i] <= finish_charge_q[i];
      order_slot_q[i]   <= finish_slot_q[i];
      order_work_q[i]   <= finish_work_q[i];
      for (int j = 0; j < NumChannels; j++) begin
        if (i == j) begin
          start_beats_q[i][j]  <= 1'b1;
          finish_beats_q[i][j] <= 1'b1;
        end else if (i < j) begin
          start_beats_q[i][j]  <= !vtime_before(vtime_q[j], vtime_q[i]);
          finish_beats_q[i][j] <= !vtime_before(finish_q[j], finish_q[i]);
        end else begin
          start_beats_q[i][j]  <= vtime_before(vtime_q[i], vtime_q[j]);
          finish_beats_q[i][j] <= vtime_before(finish_q[i], finish_q[j]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      eligible_q[c] <= !vtime_before(system_q, vtime_q[c]);
    end
  end

  // Coder choice. A coder takes a second job only once its first has fetched
  // its last coefficient, which every job does, one without coded bytes too.
  // Were it given one as soon as it has a free bank, a channel with many
  // slots would keep two jobs in every coder and take the coders by its slot
  // count rather than its weight. A coder whose job
  // register is full, or is being loaded, takes no other job until the coder
  // has taken that one.
  for (genvar k = 0; k < NumCoders; k++) begin : g_coder_room
    assign coder_loading[k] = job_valid_q[k] || (issue_q && issue_coder_q == CoderW'(k));
    assign coder_empty[k] = coder_jobs_q[k] == '0 && !coder_loading[k];
    assign coder_room[k] = !coder_loading[k] &&
        (coder_jobs_q[k] == '0 || (coder_jobs_q[k] < CoderJobsW'(CoderJobs) && coder_fetched_q[k]));
  end

  always_comb begin
    coder_found = coder_room != '0;
    coder_pick  = '0;
    for (int k = NumCoders - 1; k >= 0; k--) begin
      if (coder_room[k]) coder_pick = CoderW'(k);
    end
    for (int k = NumCoders - 1; k >= 0; k--) begin
      if (coder_empty[k]) coder_pick = CoderW'(k);
    end
  end

  // Decision. The earliest start among the waiting channels is eligible,
  // which stands for raising the system virtual time to it, so dispatch is
  // work conserving even while the system virtual time lags.
  assign waiting = started_q & cand_valid_q;

  for (genvar c = 0; c < NumChannels; c++) begin : g_winner
    assign contender[c] = waiting[c] && mask_q[c] == '0 && coder_found;
    assign earliest[c]  = contender[c] && &(start_beats_q[c] | ~waiting);
    assign eligible[c]  = contender[c] && (eligible_q[c] || earliest[c]);
    assign winner[c]    = eligible[c] && &(finish_beats_q[c] | ~eligible);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      mask_q  <= '0;
    end else begin
      issue_q <= winner != '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (winner[c]) mask_q[c] <= MaskW'(DispatchHold);
        else if (mask_q[c] != '0) mask_q[c] <= mask_q[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (winner[c]) begin
        issue_channel_q <= channel_t'(c);
        issue_slot_q    <= order_slot_q[c];
        issue_work_q    <= order_work_q[c];
        issue_charge_q  <= order_charge_q[c];
        issue_vtime_q   <= below_floor[c] ? keep_floor_q : vtime_q[c];
      end
    end
    issue_coder_q <= coder_pick;
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_floor
    assign below_floor[c] = vtime_before(vtime_q[c], keep_floor_q);
  end

  // Issue. The served channel's start, raised to the floor, advances by its
  // charge. An idle channel is raised to the system virtual time, so it
  // cannot bank service while idle. A backlogged channel keeps its start, also
  // between two jobs of a block when the system virtual time may just have
  // jumped to another channel's start, but it is raised to the floor one
  // largest charge behind the system virtual time, so a coder that holds a
  // job for long cannot let the lag grow.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vtime_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (issue_q && issue_channel_q == channel_t'(c)) begin
          vtime_q[c] <= issue_vtime_q + issue_charge_q;
        end else if (!backlog_q[c] && vtime_before(vtime_q[c], system_q)) begin
          vtime_q[c] <= system_q;
        end else if (below_floor[c]) begin
          vtime_q[c] <= keep_floor_q;
        end
      end
    end
  end

  // System virtual time: raised to the start served and advanced by the
  // served work over the weight sum, over three cycles so that each holds
  // one multiply or one carry chain. The floor follows it exactly, one
  // largest charge behind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q    <= 1'b0;
      catch_q      <= 1'b0;
      system_q     <= '0;
      keep_floor_q <= '0 - VtimeW'(KeepBehind);
    end else begin
      advance_q <= issue_q;
      catch_q   <= advance_q;
      if (catch_q) begin
        if (vtime_before(system_q, catch_start_q)) begin
          system_q     <= catch_sum_q;
          keep_floor_q <= catch_floor_q;
        end else begin
          system_q     <= system_q + catch_amount_q;
          keep_floor_q <= keep_floor_q + catch_amount_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    advance_start_q  <= issue_vtime_q;
    advance_floor_q  <= issue_vtime_q - VtimeW'(KeepBehind);
    advance_amount_q <= VtimeW'((issue_work_q * sum_recip) >> DispatchCostShift);
    catch_start_q    <= advance_start_q;
    catch_amount_q   <= advance_amount_q;
    catch_sum_q      <= advance_start_q + advance_amount_q;
    catch_floor_q    <= advance_floor_q + advance_amount_q;
  end

  // Current job of the issued slot
  always_comb begin
    issue_header = '0;
    issue_owner  = '0;
    issue_index  = '0;
    issue_last   = '0;
    issue_top    = '0;
    issue_planes = '0;
    issue_work   = '0;
    issue_tag    = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (issue_slot_q == SlotIndexW'(s)) begin
        issue_header = header_q[s];
        issue_tag    = slot_tag_q[s];
        issue_owner  = owner_q[s];
        issue_index  = job_index_q[s];
        issue_last   = job_last_q[s];
        issue_top    = job_top_q[s];
        issue_planes = job_planes_q[s];
        issue_work   = job_work_q[s];
      end
    end
  end

  always_comb begin
    issue_job              = '0;
    issue_job.channel      = issue_owner;
    issue_job.context_id   = issue_header.context_id;
    issue_job.tile_index   = issue_header.tile_index;
    issue_job.block_index  = issue_header.block_index;
    issue_job.slot         = issue_slot_q;
    issue_job.tag          = issue_tag;
    issue_job.band         = issue_header.band;
    issue_job.width        = issue_header.width;
    issue_job.height       = issue_header.height;
    issue_job.num_planes   = issue_header.num_planes;
    issue_job.zero_planes  = issue_header.zero_planes;
    issue_job.job_index    = issue_index;
    issue_job.last_job     = issue_index == issue_last;
    issue_job.top_plane    = issue_top;
    issue_job.plane_count  = issue_planes;
    issue_job.layer_passes = issue_header.layer_passes;
    issue_job.work         = issue_work;
    issue_job.record_addr  = issue_header.record_addr;
  end

  // Jobs held by each coder, from issue to the done report. A coder's fetched
  // mark is set by its last fetch report and cleared by its next issue. The
  // report taken with an issue belongs to the older job, so the issue wins,
  // and the new job has not fetched.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q    <= '0;
      coder_jobs_q   <= '0;
      coder_fetched_q <= '0;
    end else begin
      for (int k = 0; k < NumCoders; k++) begin
        logic issued;
        logic finished;
        issued   = issue_q && issue_coder_q == CoderW'(k);
        finished = done1_q && done1_coder_q == CoderW'(k);
        if (issued) job_valid_q[k] <= 1'b1;
        else if (job_ready[k]) job_valid_q[k] <= 1'b0;
        if (issued && !finished) coder_jobs_q[k] <= coder_jobs_q[k] + 1'b1;
        else if (finished && !issued) coder_jobs_q[k] <= coder_jobs_q[k] - 1'b1;
        if (issued) coder_fetched_q[k] <= 1'b0;
        else if (fetch1_q && fetch1_coder_q == CoderW'(k)) coder_fetched_q[k] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumCoders; k++) begin
      if (issue_q && issue_coder_q == CoderW'(k)) job_q[k] <= issue_job;
    end
  end

  assign job_valid = job_valid_q & {NumCoders{rst_n}};
  assign job_data  = job_q;

endmodule
