// One block coder's context formation. It takes one job at a time, reads the
// job's slot one stripe column at a time and forms the contexts of every
// plane of the job for one coefficient per cycle: the significance
// propagation of a column is formed one column ahead, and each coefficient
// then yields the decisions of all its passes at once. The decisions go to
// one FIFO per lane, and the whole scan stalls while any lane of the job is
// too full to take a coefficient's worth of symbols.
module fj_t1_coder
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    fj_stream_if.dst    job,
    fj_slot_rd_if.coder slot,
    fj_sym_if.t1        sym
);

  typedef enum logic [1:0] {
    CODER_IDLE,
    CODER_PREPARE,
    CODER_SCAN,
    CODER_FINISH
  } coder_state_e;

  coder_state_e state;
  job_t         job_q;
  logic         start;
  logic         wrap;
  logic         scanning;

  assign scanning = state == CODER_SCAN;

  // Job parameters
  logic                                                 has_top;
  logic           [       PassW-1:0]                    pass_count;
  logic           [       PassW-1:0]                    first_index;
  logic           [   MaxPlanes-1:0]                    spp_ok;
  logic           [   MaxPlanes-1:0]                    cleanup_ok;
  logic           [StripeCountW-1:0]                    stripes;
  logic           [      ShiftW-1:0]                    shift;
  logic           [        MagW-1:0]                    mask_top;
  logic           [        MagW-1:0]                    mask_next;
  logic           [   MaxPasses-1:0]                    lane_active;

  // Datapath
  logic                                                 column_valid;
  raw_column_t                                          column;
  logic                                                 column_pop;
  logic                                                 scan_enable;
  neighbourhood_t                                       view_q;
  group_t         [   MaxPasses-1:0]                    lane_group;
  logic signed    [NumPassSlots-1:0][ContributionW-1:0] contribution;
  logic                                                 final_q;

  // Lanes
  logic           [   MaxPasses-1:0]                    lane_room;
  logic           [   MaxPasses-1:0]                    lane_closing;
  logic           [   MaxPasses-1:0]                    lane_valid;
  logic           [   MaxPasses-1:0]                    lane_last;
  logic           [   MaxPasses-1:0]                    lane_none;
  symbol_t        [   MaxPasses-1:0]                    lane_symbol;
  logic           [   MaxPasses-1:0]                    lane_ready;
  logic                                                 stats_busy;

  // Port copies
  logic                                                 job_valid;
  logic                                                 job_ready;
  logic                                                 handoff_valid;
  logic                                                 handoff_ready;
  logic                                                 stat_valid;
  logic                                                 stat_ready;
  logic                                                 stat_last;
  pass_stat_t                                           stat;

  // Job intake and handoff to the MQ coders. The ready is low in reset.
  logic                                                 alive;

  always_ff @(posedge clk) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  assign job_valid = job.valid;
  assign job_ready = alive && state == CODER_IDLE;
  assign job.ready = job_ready;
  assign handoff_ready = sym.job_ready;
  assign sym.job_valid = handoff_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CODER_IDLE;
      start <= 1'b0;
      wrap <= 1'b0;
      handoff_valid <= 1'b0;
    end else begin
      start <= 1'b0;
      wrap  <= 1'b0;
      if (handoff_valid && handoff_ready) handoff_valid <= 1'b0;
      unique case (state)
        CODER_IDLE: begin
          if (job_valid && job_ready) begin
            state <= CODER_PREPARE;
            handoff_valid <= 1'b1;
          end
        end
        CODER_PREPARE: begin
          state <= CODER_SCAN;
          start <= 1'b1;
        end
        CODER_SCAN: begin
          if (scan_enable && final_q) begin
            state <= CODER_FINISH;
            wrap  <= 1'b1;
          end
        end
        CODER_FINISH: begin
          if (!wrap && lane_closing == '0 && !handoff_valid) state <= CODER_IDLE;
        end
        default: state <= CODER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) job_q <= job.data;
  end

  assign sym.job = job_q;

  // Parameters derived once per job
  always_ff @(posedge clk) begin
    if (state == CODER_PREPARE) begin
      logic                 top;
      logic [    PassW-1:0] three_planes;
      logic [MaxPlanes-1:0] in_job;
      top = job_q.top_plane == job_q.num_planes - 1'b1;
      three_planes = {job_q.plane_count, 1'b0} + {1'b0, job_q.plane_count};
      in_job = ~({MaxPlanes{1'b1}} >> job_q.plane_count);
      has_top <= top;
      pass_count <= top ? three_planes - PassW'(2) : three_planes;
      first_index <= top ? '0 :
          PassW'(1) + PassW'(3) * PassW'(job_q.num_planes - job_q.top_plane - PlaneW'(2));
      spp_ok <= in_job & ~{top, {(MaxPlanes - 1) {1'b0}}};
      cleanup_ok <= in_job;
      stripes <= (job_q.plane_count == '0) ? '0 : StripeCountW'((job_q.height + BlockDimW'(3)) >> 2);
      shift <= ShiftW'(MaxPlanes - 1) - job_q.top_plane[ShiftW-1:0];
      mask_top <= {MagW{1'b1}} << (job_q.top_plane + PlaneW'(1));
      mask_next <= {MagW{1'b1}} << (job_q.top_plane + PlaneW'(2));
      for (int i = 0; i < MaxPasses; i++) begin
        lane_active[i] <= PassW'(i) < (top ? three_planes - PassW'(2) : three_planes);
      end
    end
  end

  // Slot reads and column assembly
  fj_t1_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .slot_id     (job_q.slot),
      .width       (job_q.width),
      .height      (job_q.height),
      .stripes     (stripes),
      .shift       (shift),
      .mask_top    (mask_top),
      .mask_next   (mask_next),
      .slot        (slot),
      .column_valid(column_valid),
      .column      (column),
      .column_pop  (column_pop)
  );

  // Scan stall: every lane of the job must take a whole coefficient, and the
  // job's end waits until the previous job's statistics have gone out
  assign scan_enable = (lane_active & ~lane_room) == '0 && !(final_q && stats_busy);

  fj_t1_scan u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .advance     (scan_enable),
      .spp_ok      (spp_ok),
      .cleanup_ok  (cleanup_ok),
      .column_valid(column_valid),
      .column      (column),
      .column_pop  (column_pop),
      .view_q      (view_q)
  );

  fj_t1_context u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (scan_enable),
      .band          (job_q.band),
      .has_top       (has_top),
      .spp_ok        (spp_ok),
      .cleanup_ok    (cleanup_ok),
      .view          (view_q),
      .lane_group_q  (lane_group),
      .contribution_q(contribution),
      .final_q       (final_q)
  );

  // Lane FIFOs: lanes 3k + 1 carry propagation or refinement passes, the others may carry cleanups
  for (genvar i = 0; i < MaxPasses; i++) begin : g_lane
    fj_t1_lane_fifo #(
        .MaxWrite((i % 3 == 1) ? 2 : GroupSize)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start),
        .push      (scan_enable && scanning),
        .group     (lane_group[i]),
        .close     (wrap && lane_active[i]),
        .room      (lane_room[i]),
        .closing   (lane_closing[i]),
        .out_valid (lane_valid[i]),
        .out_ready (lane_ready[i]),
        .out_symbol(lane_symbol[i]),
        .out_last  (lane_last[i]),
        .out_none  (lane_none[i])
    );
  end

  // A lane opens when the MQ coder takes the job and closes behind the pass's
  // last symbol. The next job's scan may already fill the FIFOs behind that
  // symbol, and the MQ coder would code it into the pass it still holds.
  logic                 handed_off;
  logic                 handoff_taken;
  logic                 job_top;
  logic [    PassW-1:0] job_three;
  logic [    PassW-1:0] job_passes;
  logic [MaxPasses-1:0] lane_open_q;

  assign handed_off = !handoff_valid;
  assign handoff_taken = handoff_valid && handoff_ready;
  assign job_top = job_q.top_plane == job_q.num_planes - 1'b1;
  assign job_three = {job_q.plane_count, 1'b0} + {1'b0, job_q.plane_count};
  assign job_passes = (job_q.plane_count == '0) ? '0 :
      job_three - (job_top ? PassW'(2) : PassW'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_open_q <= '0;
    end else begin
      for (int i = 0; i < MaxPasses; i++) begin
        if (handoff_taken) lane_open_q[i] <= PassW'(i) < job_passes;
        else if (lane_valid[i] && lane_ready[i] && lane_last[i]) lane_open_q[i] <= 1'b0;
      end
    end
  end

  assign lane_ready = sym.sym_ready & lane_open_q;
  assign sym.sym_valid = lane_valid & lane_open_q;
  assign sym.sym = lane_symbol;
  assign sym.sym_last = lane_last;
  assign sym.sym_none = lane_none;

  // Pass statistics
  fj_t1_stats u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .accumulate  (scan_enable && scanning),
      .contribution(contribution),
      .begin_stats (wrap),
      .has_top     (has_top),
      .top_plane   (job_q.top_plane),
      .first_index (first_index),
      .pass_count  (pass_count),
      .stat_valid  (stat_valid),
      .stat        (stat),
      .stat_last   (stat_last),
      .stat_ready  (stat_ready),
      .busy        (stats_busy)
  );

  // Statistics go out once the MQ coder holds their job. The next job's
  // handoff comes only after that, so any handoff after the scan end is theirs.
  logic stats_job_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) stats_job_taken <= 1'b0;
    else if (wrap) stats_job_taken <= handed_off || handoff_taken;
    else if (handoff_taken) stats_job_taken <= 1'b1;
  end

  assign stat_ready = sym.stat_ready && stats_job_taken;
  assign sym.stat_valid = stat_valid && stats_job_taken;
  assign sym.stat = stat;
  assign sym.stat_last = stat_last;

endmodule
