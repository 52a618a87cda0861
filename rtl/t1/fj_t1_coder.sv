// One block coder's context formation. It reads a job's slot one stripe
// column at a time and forms the contexts of every plane of the job for one
// coefficient per cycle: the significance propagation of a column is formed
// one column ahead, and each coefficient then yields the decisions of all its
// passes at once. The decisions go to one FIFO per lane, and the scan stalls
// while a lane that takes decisions is too full for a coefficient's worth.
// Two job banks let the next job be taken, prepared and fetched while the
// current one scans, so jobs follow each other through the scan without a
// restart.
module fj_t1_coder
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    fj_stream_if.dst    job,
    fj_slot_rd_if.coder slot,
    fj_sym_if.t1        sym,
    fj_pulse_if.src     fetched
);

  // Job banks. Jobs go into the banks in turn and leave them in the same
  // order, once scanned, handed to the MQ coder and their lanes emptied.
  logic           [    NumBanks-1:0]                    loaded_q;
  logic           [    NumBanks-1:0]                    prepared_q;
  logic           [    NumBanks-1:0]                    fetched_q;
  logic           [    NumBanks-1:0]                    handed_q;
  logic           [    NumBanks-1:0]                    scanned_q;
  job_t                                                 bank_job_q      [NumBanks];
  logic                                                 load_bank_q;
  logic                                                 prepare_q;
  logic                                                 prepare_bank_q;
  logic                                                 fetch_bank_q;
  logic                                                 handoff_bank_q;
  logic                                                 oldest_q;
  // Read by the testbench monitors only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 scanning;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job parameters of each bank
  logic                                                 has_top_q       [NumBanks];
  logic           [       PassW-1:0]                    pass_count_q    [NumBanks];
  logic           [       PassW-1:0]                    first_index_q   [NumBanks];
  logic           [   MaxPlanes-1:0]                    spp_ok_q        [NumBanks];
  logic           [   MaxPlanes-1:0]                    cleanup_ok_q    [NumBanks];
  logic           [StripeCountW-1:0]                    stripes_q       [NumBanks];
  logic           [      ShiftW-1:0]                    shift_q         [NumBanks];
  logic           [        MagW-1:0]                    mask_top_q      [NumBanks];
  logic           [        MagW-1:0]                    mask_next_q     [NumBanks];
  logic           [   MaxPasses-1:0]                    lane_active_q   [NumBanks];
  logic           [       SlotW-1:0]                    bank_slot       [NumBanks];
  logic           [   BlockDimW-1:0]                    bank_width      [NumBanks];
  logic           [   BlockDimW-1:0]                    bank_height     [NumBanks];

  // Datapath
  logic                                                 column_valid;
  raw_column_t                                          column;
  logic                                                 column_pop;
  logic                                                 scan_enable;
  neighbourhood_t                                       view_q;
  group_t         [   MaxPasses-1:0]                    lane_group;
  logic signed    [NumPassSlots-1:0][ContributionW-1:0] contribution;
  logic                                                 final_q;
  logic                                                 out_bank;
  logic                                                 job_end;

  // Lanes
  logic           [   MaxPasses-1:0]                    lane_room;
  logic           [   MaxPasses-1:0]                    lane_close_room;
  logic           [   MaxPasses-1:0]                    lane_valid;
  logic           [   MaxPasses-1:0]                    lane_last;
  logic           [   MaxPasses-1:0]                    lane_none;
  symbol_t        [   MaxPasses-1:0]                    lane_symbol;
  logic           [   MaxPasses-1:0]                    lane_ready;
  logic           [   MaxPasses-1:0]                    lane_writes;
  logic           [   MaxPasses-1:0]                    lane_close;
  logic           [    NumBanks-1:0]                    stats_busy;

  // Port copies
  logic                                                 job_valid;
  logic                                                 job_ready;
  logic                                                 job_take;
  logic                                                 handoff_valid;
  logic                                                 handoff_ready;
  logic                                                 handoff_taken;
  logic                                                 fetch_idle;
  logic                                                 fetch_start;
  logic                                                 fetch_end;
  logic                                                 fetch_end_bank;
  logic                                                 report_valid_q;
  job_fetched_t                                         report_q;
  logic                                                 stat_valid;
  logic                                                 stat_ready;
  logic                                                 stat_last;
  pass_stat_t                                           stat;

  // Job intake. The ready is a register that takes the next bank state, and is
  // low in reset.
  logic           [    NumBanks-1:0]                    loaded_next;
  logic                                                 load_bank_next;
  logic                                                 job_ready_q;

  assign job_valid = job.valid;
  assign job_ready = job_ready_q;
  assign job.ready = job_ready;
  assign job_take  = job_valid && job_ready;
  assign scanning  = loaded_q != '0;

  always_ff @(posedge clk) begin
    if (job_take) bank_job_q[load_bank_q] <= job.data;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_view
    assign bank_slot[b]   = bank_job_q[b].slot;
    assign bank_width[b]  = bank_job_q[b].width;
    assign bank_height[b] = bank_job_q[b].height;
  end

  // Parameters derived once per job, in the cycle after it is taken
  logic [PlaneW-1:0] prepared_top_plane;
  logic [PlaneW-1:0] prepared_planes;
  logic [PlaneW-1:0] prepared_count;
  logic              prepared_top;
  logic [ PassW-1:0] prepared_three;
  logic [ PassW-1:0] prepared_passes;

  assign prepared_top_plane = bank_job_q[prepare_bank_q].top_plane;
  assign prepared_planes = bank_job_q[prepare_bank_q].num_planes;
  assign prepared_count = bank_job_q[prepare_bank_q].plane_count;
  assign prepared_top = prepared_top_plane == prepared_planes - 1'b1;
  assign prepared_three = {prepared_count, 1'b0} + {1'b0, prepared_count};
  assign prepared_passes = prepared_top ? prepared_three - PassW'(2) : prepared_three;

  always_ff @(posedge clk) begin
    if (prepare_q) begin
      logic [MaxPlanes-1:0] in_job;
      in_job = ~({MaxPlanes{1'b1}} >> prepared_count);
      has_top_q[prepare_bank_q] <= prepared_top;
      pass_count_q[prepare_bank_q] <= prepared_passes;
      first_index_q[prepare_bank_q] <= prepared_top ? '0 :
          PassW'(1) + PassW'(3) * PassW'(prepared_planes - prepared_top_plane - PlaneW'(2));
      spp_ok_q[prepare_bank_q] <= in_job & ~{prepared_top, {(MaxPlanes - 1) {1'b0}}};
      cleanup_ok_q[prepare_bank_q] <= in_job;
      stripes_q[prepare_bank_q] <= (prepared_count == '0) ? '0 :
          StripeCountW'((bank_job_q[prepare_bank_q].height + BlockDimW'(3)) >> 2);
      shift_q[prepare_bank_q] <= ShiftW'(MaxPlanes - 1) - prepared_top_plane[ShiftW-1:0];
      mask_top_q[prepare_bank_q] <= {MagW{1'b1}} << (prepared_top_plane + PlaneW'(1));
      mask_next_q[prepare_bank_q] <= {MagW{1'b1}} << (prepared_top_plane + PlaneW'(2));
      for (int i = 0; i < MaxPasses; i++) begin
        lane_active_q[prepare_bank_q][i] <= PassW'(i) < prepared_passes;
      end
    end
  end

  // Bank sequence
  logic                 free_bank;
  logic [MaxPasses-1:0] lane_pending_q[NumBanks];

  assign fetch_start = fetch_idle && loaded_q[fetch_bank_q] && prepared_q[fetch_bank_q] &&
      !fetched_q[fetch_bank_q];
  assign handoff_valid = loaded_q[handoff_bank_q] && !handed_q[handoff_bank_q];
  assign handoff_ready = sym.job_ready;
  assign handoff_taken = handoff_valid && handoff_ready;
  assign free_bank = loaded_q[oldest_q] && scanned_q[oldest_q] && handed_q[oldest_q] &&
      lane_pending_q[oldest_q] == '0 && !stats_busy[oldest_q];
  assign load_bank_next = load_bank_q ^ job_take;

  always_comb begin
    loaded_next = loaded_q;
    if (job_take) loaded_next[load_bank_q] = 1'b1;
    if (free_bank) loaded_next[oldest_q] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= '0;
      prepared_q <= '0;
      fetched_q <= '0;
      handed_q <= '0;
      scanned_q <= '0;
      load_bank_q <= 1'b0;
      prepare_q <= 1'b0;
      prepare_bank_q <= 1'b0;
      fetch_bank_q <= 1'b0;
      handoff_bank_q <= 1'b0;
      oldest_q <= 1'b0;
      job_ready_q <= 1'b0;
    end else begin
      prepare_q <= job_take;
      loaded_q <= loaded_next;
      load_bank_q <= load_bank_next;
      job_ready_q <= !loaded_next[load_bank_next];
      if (job_take) prepare_bank_q <= load_bank_q;
      if (prepare_q) prepared_q[prepare_bank_q] <= 1'b1;
      if (fetch_start) begin
        fetched_q[fetch_bank_q] <= 1'b1;
        fetch_bank_q <= !fetch_bank_q;
      end
      if (handoff_taken) begin
        handed_q[handoff_bank_q] <= 1'b1;
        handoff_bank_q <= !handoff_bank_q;
      end
      if (job_end) scanned_q[out_bank] <= 1'b1;
      if (free_bank) begin
        prepared_q[oldest_q] <= 1'b0;
        fetched_q[oldest_q] <= 1'b0;
        handed_q[oldest_q] <= 1'b0;
        scanned_q[oldest_q] <= 1'b0;
        oldest_q <= !oldest_q;
      end
    end
  end

  assign sym.job_valid = handoff_valid;
  assign sym.job = bank_job_q[handoff_bank_q];

  // Slot reads and column assembly
  fj_t1_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (fetch_start),
      .start_bank  (fetch_bank_q),
      .slot_id     (bank_slot),
      .width       (bank_width),
      .height      (bank_height),
      .stripes     (stripes_q),
      .shift       (shift_q),
      .mask_top    (mask_top_q),
      .mask_next   (mask_next_q),
      .idle        (fetch_idle),
      .fetched     (fetch_end),
      .fetched_bank(fetch_end_bank),
      .slot        (slot),
      .column_valid(column_valid),
      .column      (column),
      .column_pop  (column_pop)
  );

  // Last fetch report, which lets fj_sched free the slot or offer the
  // block's next job while this one is still scanned and coded
  always_ff @(posedge clk) begin
    if (!rst_n) report_valid_q <= 1'b0;
    else report_valid_q <= fetch_end;
  end

  always_ff @(posedge clk) begin
    if (fetch_end) begin
      report_q.slot     <= bank_job_q[fetch_end_bank].slot;
      report_q.tag      <= bank_job_q[fetch_end_bank].tag;
      report_q.last_job <= bank_job_q[fetch_end_bank].last_job;
    end
  end

  assign fetched.valid = report_valid_q;
  assign fetched.data  = report_q;

  // Scan stall: every lane that takes decisions must have room for a whole
  // coefficient, and a lane that closes a pass with no decision must have room
  // for its none entry
  always_comb begin
    for (int i = 0; i < MaxPasses; i++) lane_writes[i] = lane_group[i].count != '0;
  end

  assign lane_close = final_q ? lane_active_q[out_bank] : '0;
  assign scan_enable = (lane_writes & ~lane_room) == '0 && (lane_close & ~lane_close_room) == '0;
  assign job_end = scan_enable && final_q;

  fj_t1_scan u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (scan_enable),
      .spp_ok      (spp_ok_q),
      .cleanup_ok  (cleanup_ok_q),
      .column_valid(column_valid),
      .column      (column),
      .column_pop  (column_pop),
      .view_q      (view_q)
  );

  fj_t1_context u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (scan_enable),
      .band          (bank_job_q[view_q.bank].band),
      .has_top       (has_top_q[view_q.bank]),
      .spp_ok        (spp_ok_q[view_q.bank]),
      .cleanup_ok    (cleanup_ok_q[view_q.bank]),
      .view          (view_q),
      .lane_group_q  (lane_group),
      .contribution_q(contribution),
      .final_q       (final_q),
      .bank_q        (out_bank)
  );

  // Lane FIFOs: lanes 3k + 1 carry propagation or refinement passes, the others may carry cleanups
  for (genvar i = 0; i < MaxPasses; i++) begin : g_lane
    fj_t1_lane_fifo #(
        .MaxWrite((i % 3 == 1) ? 2 : GroupSize)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (scan_enable),
        .group     (lane_group[i]),
        .close     (job_end && lane_close[i]),
        .room      (lane_room[i]),
        .close_room(lane_close_room[i]),
        .out_valid (lane_valid[i]),
        .out_ready (lane_ready[i]),
        .out_symbol(lane_symbol[i]),
        .out_last  (lane_last[i]),
        .out_none  (lane_none[i])
    );
  end

  // A lane may hold the end of one job's pass and the start of the next job's
  // pass behind it. Its head belongs to the older bank until that bank's pass
  // has left, and is offered only once the MQ coder holds the head's job.
  logic [MaxPasses-1:0] head_bank;
  logic [MaxPasses-1:0] lane_open;

  always_comb begin
    for (int i = 0; i < MaxPasses; i++) begin
      head_bank[i] = lane_pending_q[oldest_q][i] ? oldest_q : !oldest_q;
      lane_open[i] = lane_pending_q[head_bank[i]][i] && handed_q[head_bank[i]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_pending_q <= '{default: '0};
    end else begin
      for (int i = 0; i < MaxPasses; i++) begin
        if (lane_valid[i] && lane_ready[i] && lane_last[i]) lane_pending_q[head_bank[i]][i] <= 1'b0;
      end
      if (prepare_q) begin
        for (int i = 0; i < MaxPasses; i++) begin
          lane_pending_q[prepare_bank_q][i] <= PassW'(i) < prepared_passes;
        end
      end
    end
  end

  assign lane_ready = sym.sym_ready & lane_open;
  assign sym.sym_valid = lane_valid & lane_open;
  assign sym.sym = lane_symbol;
  assign sym.sym_last = lane_last;
  assign sym.sym_none = lane_none;

  // Pass statistics
  fj_t1_stats u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .accumulate  (scan_enable),
      .contribution(contribution),
      .begin_stats (job_end),
      .begin_bank  (out_bank),
      .has_top     (has_top_q[out_bank]),
      .top_plane   (bank_job_q[out_bank].top_plane),
      .first_index (first_index_q[out_bank]),
      .pass_count  (pass_count_q[out_bank]),
      .handed      (handed_q),
      .stat_valid  (stat_valid),
      .stat        (stat),
      .stat_last   (stat_last),
      .stat_ready  (stat_ready),
      .busy        (stats_busy)
  );

  assign stat_ready = sym.stat_ready;
  assign sym.stat_valid = stat_valid;
  assign sym.stat = stat;
  assign sym.stat_last = stat_last;

endmodule
