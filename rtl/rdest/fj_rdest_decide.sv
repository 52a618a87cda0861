// Pass and job decision, one block at a time from the heads of the two port
// queues. For each block we read its frame's sequence number and step word
// from the frame context, load the frame's settings and threshold on its
// first block (with the load of the frame before, from that frame's context,
// while it has not fed back), and form the subband weight. We then walk its
// planes from the top, one per cycle, through an eight-stage pipeline that
// forms n_ref, the estimated length and work, both log2 values and the slope.
// The last stage records, for each layer, the lowest plane that reaches its
// threshold, and cuts every plane into jobs under the job cap while keeping a
// copy of the open job as of the last plane known to be coded.
module fj_rdest_decide
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_rdest_pkg::*;
  import fj_weight_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // port queues
    input  logic               [NumFillPorts-1:0]            head_valid,
    input  logic               [NumFillPorts-1:0][SlotW-1:0] head_slot,
    output logic               [NumFillPorts-1:0]            head_pop,
    // slot table
    output logic               [       SlotW-1:0]            read_slot,
    input  block_info_t                                      read_info,
    input  logic               [      PlaneW-1:0]            read_planes,
    output logic               [      PlaneW-2:0]            read_plane,
    input  plane_stat_t                                      read_stat,
    // frame contexts
           fj_ctx_rd_if.reader                               ctx_rd,
    // frame settings and thresholds
    output channel_t                                         lookup_channel,
    output context_t                                         lookup_context,
    input  logic                                             lookup_valid,
    input  frame_params_t                                    lookup_params,
    output logic                                             snap_valid,
    output channel_t                                         snap_channel,
    output context_t                                         snap_context,
    output frame_params_t                                    snap_params,
    output logic                                             snap_load,
    output logic               [   SequenceW-1:0]            snap_previous,
    output logic                                             prior_load,
    output logic signed        [  ThresholdW-1:0]            prior_value,
    input  logic                                             prior_needed,
    input  logic                                             snap_ready,
    input  logic                                             snap_wait,
    input  logic                                             feedback_applied,
    // decided blocks
    output logic                                             out_valid,
    input  logic                                             out_ready,
    output block_ready_t                                     out_data
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_INFO,
    ST_READ,
    ST_CHECK,
    ST_LOAD,
    ST_PRIOR,
    ST_SNAP,
    ST_SETUP,
    ST_WALK,
    ST_DRAIN,
    ST_FINAL,
    ST_OFFER
  } state_e;

  localparam int unsigned ReadWords = 2;
  localparam int unsigned LoadWords = 7;
  localparam int unsigned PriorWords = 3;
  localparam int unsigned WordIndexW = 3;
  localparam int unsigned WalkStages = 8;
  localparam int unsigned MbW = 6;
  localparam logic [WorkW-1:0] WorkMax = '1;

  state_e                                            state_q;

  // Block under decision
  logic            [          PortW-1:0]             port_q;
  logic            [          PortW-1:0]             last_port_q;
  logic            [   NumFillPorts-1:0]             port_wait_q;
  logic            [          SlotW-1:0]             slot_q;
  // The block's tile_last_block and component, and the frame's sequence
  // number and budget are not needed for the decision
  /* verilator lint_off UNUSEDSIGNAL */
  block_info_t                                       info_q;
  frame_params_t                                     params_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   ContextDataW-1:0]             step_word_q;
  logic            [         PlaneW-1:0]             planes_q;
  logic            [          AreaW-1:0]             area_q;
  logic            [       SubbandW-1:0]             subband_q;

  // Port choice
  logic            [   NumFillPorts-1:0]             eligible;
  logic            [          PortW-1:0]             pick;

  // Frame-context reads
  logic            [     WordIndexW-1:0]             request_index_q;
  logic            [     WordIndexW-1:0]             response_index_q;
  logic            [     WordIndexW-1:0]             burst_words;
  logic                                              bursting;
  logic                                              burst_done;
  logic            [   ContextWordW-1:0]             request_word;
  logic            [   ContextWordW-1:0]             response_word;
  logic            [   ContextDataW-1:0]             sequence_word_q;
  // The frame's settings and the threshold words of the frame before, of
  // which only the fields below are read
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                                   geometry_q;
  frame_coding_t                                     coding_q;
  frame_coding_t                                     prior_q;
  // verilator lint_on UNUSEDSIGNAL

  // Frame before, while it is in flight
  logic            [      SequenceW-1:0]             previous_sequence_q;
  logic                                              prior_valid_q;

  // Per-block settings
  logic signed     [LayerThresholdW-1:0]             layer_threshold_q   [     MaxLayers];
  logic signed     [        WeightW-1:0]             weight_q;
  logic signed     [        WeightW-1:0]             step_weight_q;
  logic signed     [        WeightW-1:0]             energy_q;
  // Only the top five mantissa bits reach the weight
  /* verilator lint_off UNUSEDSIGNAL */
  quant_step_t                                       step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [            MbW-1:0]             gain_less_exponent;
  logic signed     [          RoomW-1:0]             cap_less_area_q;
  logic            [         PlaneW-1:0]             zero_planes_q;
  logic                                              reversible_q;
  logic                                              cap_zero_q;
  logic            [            MbW-1:0]             band_gain;
  logic            [            MbW-1:0]             band_exponent;
  logic            [            MbW-1:0]             magnitude_bits;

  // Walk issue
  logic            [         PlaneW-2:0]             walk_plane_q;

  // Walk pipeline
  logic            [     WalkStages-1:1]             stage_valid_q;
  logic            [         PlaneW-2:0]             plane_q             [1:WalkStages-1];
  logic            [     WalkStages-1:1]             stage_last_q;
  logic            [         CountW-1:0]             nsig1_q;
  logic signed     [     PlaneDistW-1:0]             dist1_q;
  logic            [         CountW-1:0]             above_q;
  logic            [         CountW-1:0]             nsig2_q;
  logic            [         CountW-1:0]             nref2_q;
  logic            [         CountW-1:0]             nzero2_q;
  logic signed     [     PlaneDistW-1:0]             dist2_q;
  logic            [          BitsW-1:0]             bits3_q;
  logic            [     PlaneWorkW-1:0]             work3_q;
  logic signed     [     PlaneDistW-1:0]             dist3_q;
  logic            [          BitsW-1:0]             bits4_q;
  logic            [     PlaneDistW-1:0]             dist4_q;
  logic                                              positive4_q;
  logic            [      ExponentW-1:0]             dist_exponent4_q;
  logic            [      ExponentW-1:0]             bits_exponent4_q;
  logic            [     PlaneWorkW-1:0]             work4_q;
  logic            [          Log2W-1:0]             dist_log5_q;
  logic            [          Log2W-1:0]             bits_log5_q;
  logic                                              positive5_q;
  logic            [     PlaneWorkW-1:0]             work5_q;
  logic signed     [         SlopeW-1:0]             slope6_q;
  logic            [     PlaneWorkW-1:0]             work6_q;
  logic            [      MaxLayers-1:0]             pass7_q;
  logic            [     PlaneWorkW-1:0]             work7_q;
  logic            [      JobTotalW-1:0]             area_work7_q;
  logic signed     [          RoomW-1:0]             fresh_room7_q;

  // Layers and jobs
  logic            [      MaxLayers-1:0]             in_use_q;
  logic            [         PlaneW-1:0]             layer_planes_q      [     MaxLayers];
  logic            [         PlaneW-1:0]             walk_position;
  logic                                              any_pass;
  logic                                              above_passed_q;
  logic                                              keep;
  logic            [           JobW-1:0]             job_index_q;
  logic            [         PlaneW-1:0]             job_planes_q;
  logic            [      JobTotalW-1:0]             job_total_q;
  logic signed     [          RoomW-1:0]             room_q;
  logic            [        MaxJobs-1:0][PlaneW-1:0] job_plane_count_q;
  logic            [        MaxJobs-1:0][ WorkW-1:0] job_work_q;
  logic            [           JobW-1:0]             job_count_q;
  logic signed     [          RoomW-1:0]             room_after;
  logic                                              job_over;
  logic            [           JobW-1:0]             next_job_index;
  logic            [         PlaneW-1:0]             next_job_planes;
  logic            [      JobTotalW-1:0]             next_job_total;
  logic            [           JobW-1:0]             kept_job_index_q;
  logic            [         PlaneW-1:0]             kept_job_planes_q;
  logic            [      JobTotalW-1:0]             kept_job_total_q;
  logic            [      MaxLayers-1:0][ PassW-1:0] layer_passes;

  // Port choice, round robin over the ports whose head may go
  assign eligible = head_valid & ~port_wait_q;
  assign pick = eligible[!last_port_q] ? !last_port_q : last_port_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_port_q <= '0;
      port_wait_q <= '0;
    end else begin
      if (state_q == ST_IDLE && eligible != '0) last_port_q <= pick;
      if (feedback_applied) port_wait_q <= '0;
      else if (state_q == ST_SNAP && snap_ready && snap_wait) port_wait_q[port_q] <= 1'b1;
    end
  end

  // Block state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: if (eligible != '0) state_q <= ST_INFO;
        ST_INFO: state_q <= ST_READ;
        ST_READ: if (burst_done) state_q <= ST_CHECK;
        ST_CHECK: begin
          if (lookup_valid && lookup_params.sequence_number == sequence_word_q) begin
            state_q <= ST_SETUP;
          end else begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: if (burst_done) state_q <= prior_needed && !snap_load ? ST_PRIOR : ST_SNAP;
        ST_PRIOR: if (burst_done) state_q <= ST_SNAP;
        ST_SNAP: begin
          if (snap_ready) state_q <= snap_wait ? ST_IDLE : ST_CHECK;
        end
        ST_SETUP: state_q <= planes_q == '0 ? ST_FINAL : ST_WALK;
        ST_WALK: if (walk_plane_q == '0) state_q <= ST_DRAIN;
        ST_DRAIN:
        if (stage_valid_q[WalkStages-1] && stage_last_q[WalkStages-1]) state_q <= ST_FINAL;
        ST_FINAL: state_q <= ST_OFFER;
        ST_OFFER: if (out_ready) state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      port_q <= pick;
      slot_q <= head_slot[pick];
    end
    if (state_q == ST_INFO) begin
      info_q   <= read_info;
      planes_q <= read_planes;
    end
    if (state_q == ST_READ) begin
      area_q    <= AreaW'(info_q.width * info_q.height);
      subband_q <= subband_of(info_q.resolution, info_q.band);
    end
    if (state_q == ST_CHECK) params_q <= lookup_params;
  end

  assign read_slot = slot_q;
  assign head_pop  = (state_q == ST_OFFER && out_ready) ? NumFillPorts'(1) << port_q : '0;

  // Frame-context reads, issued in order and answered in order
  always_comb begin
    case (state_q)
      ST_LOAD:  burst_words = WordIndexW'(LoadWords);
      ST_PRIOR: burst_words = WordIndexW'(PriorWords);
      default:  burst_words = WordIndexW'(ReadWords);
    endcase
  end

  assign burst_done = response_index_q == burst_words;

  function automatic logic [ContextWordW-1:0] burst_word(
      input state_e state, input logic [WordIndexW-1:0] index, input logic [SubbandW-1:0] subband);
    burst_word = FcSeq;
    if (state == ST_READ) begin
      if (index != '0) burst_word = FcQstep0 + ContextWordW'(subband >> 1);
    end else if (state == ST_PRIOR) begin
      case (index)
        3'd0:    burst_word = FcSeq;
        3'd1:    burst_word = FcThreshold;
        default: burst_word = FcFlags;
      endcase
    end else begin
      case (index)
        3'd0:    burst_word = FcFormat;
        3'd1:    burst_word = FcQuant;
        3'd2:    burst_word = FcThreshold;
        3'd3:    burst_word = FcLayerOffset;
        3'd4:    burst_word = FcSched;
        3'd5:    burst_word = FcBudget;
        default: burst_word = FcFlags;
      endcase
    end
  endfunction

  assign request_word = burst_word(
      state_q, request_index_q, subband_of(info_q.resolution, info_q.band)
  );
  assign response_word = burst_word(
      state_q, response_index_q, subband_of(info_q.resolution, info_q.band)
  );

  assign bursting = state_q == ST_READ || state_q == ST_LOAD || state_q == ST_PRIOR;
  assign ctx_rd.req_valid = bursting && request_index_q != burst_words;
  assign ctx_rd.req_channel = info_q.channel;
  assign ctx_rd.req_context = state_q == ST_PRIOR ? !info_q.context_id : info_q.context_id;
  assign ctx_rd.req_word = request_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_index_q  <= '0;
      response_index_q <= '0;
    end else if (bursting && !burst_done) begin
      if (ctx_rd.req_valid && ctx_rd.req_ready) request_index_q <= request_index_q + 1'b1;
      if (ctx_rd.rsp_valid) response_index_q <= response_index_q + 1'b1;
    end else begin
      request_index_q  <= '0;
      response_index_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_rd.rsp_valid) begin
      if (state_q == ST_READ) begin
        if (response_index_q == '0) sequence_word_q <= ctx_rd.rsp_data;
        else step_word_q <= ctx_rd.rsp_data;
      end else if (state_q == ST_PRIOR) begin
        prior_q <= coding_load(prior_q, response_word, ctx_rd.rsp_data);
      end else begin
        geometry_q <= geometry_load(geometry_q, response_word, ctx_rd.rsp_data);
        coding_q   <= coding_load(coding_q, response_word, ctx_rd.rsp_data);
      end
    end
  end

  // Frame before. We read its context only while it has not fed back, so the
  // words are still its own, and check its sequence number in case it was
  // rejected at its start and never held that context.
  always_ff @(posedge clk) begin
    if (state_q == ST_CHECK) previous_sequence_q <= sequence_word_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prior_valid_q <= 1'b0;
    else if (state_q == ST_CHECK) prior_valid_q <= 1'b0;
    else if (state_q == ST_PRIOR && burst_done) prior_valid_q <= 1'b1;
  end

  assign prior_load = prior_valid_q && prior_q.sequence_number == previous_sequence_q &&
      prior_q.applied && prior_q.threshold_load;
  assign prior_value = prior_q.threshold;
  assign snap_previous = previous_sequence_q;

  // Snapshot request with the settings of the frame's first block
  assign lookup_channel = info_q.channel;
  assign lookup_context = info_q.context_id;
  assign snap_valid = state_q == ST_SNAP;
  assign snap_channel = info_q.channel;
  assign snap_context = info_q.context_id;
  assign snap_load = coding_q.applied && coding_q.threshold_load;

  always_comb begin
    snap_params.sequence_number = sequence_word_q;
    snap_params.budget = coding_q.budget;
    snap_params.threshold = coding_q.threshold;
    snap_params.layer_offset = coding_q.layer_offset;
    snap_params.layers_m1 = geometry_q.last_layer;
    snap_params.levels = geometry_q.levels;
    snap_params.filter = geometry_q.filter;
    snap_params.mct = geometry_q.mct;
    snap_params.depth = geometry_q.depth;
    snap_params.guard = coding_q.guard;
    snap_params.job_cap = coding_q.job_cap;
  end

  // Per-block settings
  always_comb begin
    case (info_q.band)
      BAND_LL: band_gain = MbW'(0);
      BAND_HH: band_gain = MbW'(2);
      default: band_gain = MbW'(1);
    endcase
    step = word_step(step_word_q, subband_q[0]);
    gain_less_exponent = band_gain - MbW'(step.exponent);
    if (params_q.filter == FILTER_53) begin
      band_exponent = MbW'(params_q.depth) + band_gain + MbW'(params_q.mct == MCT_RCT);
    end else begin
      band_exponent = MbW'(step.exponent);
    end
    magnitude_bits = MbW'(params_q.guard) + band_exponent - 1'b1;
  end

  // Subband weight, 512 (g - e) + 2 T[u >> 6] once the step word is in, then
  // G, then the sum. The walk reads it five cycles after it starts.
  always_ff @(posedge clk) begin
    if (state_q == ST_CHECK) begin
      step_weight_q <= (WeightW'(gain_less_exponent) <<< 9) +
          WeightW'({log2_fraction(step.mantissa[QuantMantissaW-1-:5]), 1'b0});
    end
    if (state_q == ST_SETUP) energy_q <= subband_energy(params_q.levels, subband_q);
    if (state_q == ST_WALK) weight_q <= reversible_q ? '0 : energy_q + step_weight_q;
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (LayerW'(l) < params_q.layers_m1) begin
          layer_threshold_q[l] <= LayerThresholdW'($signed(params_q.threshold)) +
              LayerThresholdW'({params_q.layer_offset[l], 4'b0});
        end else begin
          layer_threshold_q[l] <= LayerThresholdW'($signed(params_q.threshold));
        end
      end
      reversible_q <= params_q.filter == FILTER_53;
      cap_zero_q <= params_q.job_cap == '0;
      cap_less_area_q <= RoomW'(params_q.job_cap) - RoomW'(area_q);
      zero_planes_q <= PlaneW'(magnitude_bits - MbW'(planes_q));
    end
  end

  // Walk issue, top plane first
  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) walk_plane_q <= (PlaneW - 1)'(planes_q - 1'b1);
    else if (state_q == ST_WALK) walk_plane_q <= walk_plane_q - 1'b1;
  end

  assign read_plane = walk_plane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[WalkStages-2:1], state_q == ST_WALK};
    end
  end

  always_ff @(posedge clk) begin
    plane_q[1] <= walk_plane_q;
    stage_last_q[1] <= walk_plane_q == '0;
    for (int s = 2; s < WalkStages; s++) begin
      plane_q[s] <= plane_q[s-1];
      stage_last_q[s] <= stage_last_q[s-1];
    end
  end

  // 1: table read
  always_ff @(posedge clk) begin
    nsig1_q <= read_stat.significant;
    dist1_q <= read_stat.distortion;
  end

  // 2: n_ref from the planes above, n_zero from the rest
  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) above_q <= '0;
    else if (stage_valid_q[1]) above_q <= above_q + nsig1_q;
    nsig2_q  <= nsig1_q;
    nref2_q  <= above_q;
    nzero2_q <= area_q - nsig1_q - above_q;
    dist2_q  <= dist1_q;
  end

  // 3: estimated length in sixteenths of a bit, and work
  always_ff @(posedge clk) begin
    bits3_q <= (BitsW'(nsig2_q) << 6) - (BitsW'(nsig2_q) << 3) + (BitsW'(nref2_q) << 4) +
        (BitsW'(nzero2_q) << 2);
    work3_q <= (PlaneWorkW'(nsig2_q) << 1) + PlaneWorkW'(nref2_q) + PlaneWorkW'(nzero2_q >> 2);
    dist3_q <= dist2_q;
  end

  // 4: top bits
  always_ff @(posedge clk) begin
    bits4_q <= bits3_q;
    dist4_q <= dist3_q;
    positive4_q <= dist3_q > 0;
    dist_exponent4_q <= top_bit(Log2InW'(unsigned'(dist3_q)));
    bits_exponent4_q <= top_bit(Log2InW'(bits3_q));
    work4_q <= work3_q;
  end

  // 5: log2 values
  always_ff @(posedge clk) begin
    dist_log5_q <= log2_value(Log2InW'(dist4_q), dist_exponent4_q);
    bits_log5_q <= log2_value(Log2InW'(bits4_q), bits_exponent4_q);
    positive5_q <= positive4_q;
    work5_q <= work4_q;
  end

  // 6: slope
  always_ff @(posedge clk) begin
    if (positive5_q) begin
      slope6_q <= SlopeW'(dist_log5_q) - SlopeW'(bits_log5_q) +
          SlopeW'({plane_q[5], 9'b0}) + SlopeW'(weight_q);
    end else begin
      slope6_q <= SlopeFloor;
    end
    work6_q <= work5_q;
  end

  // 7: layer tests and the job terms that do not depend on the running job
  always_ff @(posedge clk) begin
    for (int l = 0; l < MaxLayers; l++) begin
      pass7_q[l] <= in_use_q[l] && (reversible_q || slope6_q >= SlopeW'(layer_threshold_q[l]));
    end
    work7_q <= work6_q;
    area_work7_q <= JobTotalW'(area_q) + JobTotalW'(work6_q);
    fresh_room7_q <= cap_less_area_q - RoomW'(work6_q);
  end

  // 8: layer counts and the job cut. A layer's count is the position of the
  // lowest plane so far that reaches its threshold. The coded planes end one
  // below the lowest plane that reaches any layer, which is known only when
  // the walk ends, so we cut every plane into jobs and keep a copy of the open
  // job after each plane that is surely coded. ST_FINAL closes the kept job
  // and clears the jobs after it.
  assign walk_position = planes_q - PlaneW'(plane_q[WalkStages-1]);
  assign any_pass = pass7_q != '0;
  assign keep = above_passed_q || any_pass;
  assign room_after = room_q - RoomW'(work7_q);
  assign job_over = !cap_zero_q && job_planes_q != '0 && room_after < 0;

  always_comb begin
    if (job_over) begin
      next_job_index  = job_index_q + 1'b1;
      next_job_planes = PlaneW'(1);
      next_job_total  = area_work7_q;
    end else begin
      next_job_index  = job_index_q;
      next_job_planes = job_planes_q + 1'b1;
      next_job_total  = job_total_q + JobTotalW'(work7_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) begin
      for (int l = 0; l < MaxLayers; l++) begin
        in_use_q[l] <= LayerW'(l) <= params_q.layers_m1;
        layer_planes_q[l] <= '0;
      end
      above_passed_q <= 1'b1;
      job_index_q <= '0;
      job_planes_q <= '0;
      job_total_q <= JobTotalW'(area_q);
      room_q <= RoomW'(params_q.job_cap) - RoomW'(area_q);
      kept_job_index_q <= '0;
      kept_job_planes_q <= '0;
      kept_job_total_q <= JobTotalW'(area_q);
      job_plane_count_q <= '0;
      job_work_q <= '0;
    end else if (stage_valid_q[WalkStages-1]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (pass7_q[l]) layer_planes_q[l] <= walk_position;
      end
      above_passed_q <= any_pass;
      if (job_over) begin
        job_plane_count_q[job_index_q] <= job_planes_q;
        job_work_q[job_index_q] <= job_total_q > JobTotalW'(WorkMax) ? WorkMax :
            WorkW'(job_total_q);
      end
      job_index_q <= next_job_index;
      job_planes_q <= next_job_planes;
      job_total_q <= next_job_total;
      room_q <= job_over ? fresh_room7_q : room_after;
      if (keep) begin
        kept_job_index_q  <= next_job_index;
        kept_job_planes_q <= next_job_planes;
        kept_job_total_q  <= next_job_total;
      end
    end else if (state_q == ST_FINAL) begin
      for (int j = 0; j < MaxJobs; j++) begin
        if (JobW'(j) == kept_job_index_q) begin
          job_plane_count_q[j] <= kept_job_planes_q;
          job_work_q[j] <= kept_job_total_q > JobTotalW'(WorkMax) ? WorkMax :
              WorkW'(kept_job_total_q);
        end else if (JobW'(j) > kept_job_index_q) begin
          job_plane_count_q[j] <= '0;
          job_work_q[j] <= '0;
        end
      end
      job_count_q <= kept_job_index_q + 1'b1;
    end
  end

  // Cumulative passes per layer, never fewer than the layer before
  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      logic [PassW-1:0] own;
      own = passes_of(layer_planes_q[l]);
      if (l == 0) layer_passes[l] = own;
      else if (LayerW'(l) > params_q.layers_m1 || own < layer_passes[l-1]) begin
        layer_passes[l] = layer_passes[l-1];
      end else begin
        layer_passes[l] = own;
      end
    end
  end

  // Decided block
  assign out_valid = state_q == ST_OFFER;

  always_comb begin
    out_data.channel         = info_q.channel;
    out_data.context_id      = info_q.context_id;
    out_data.tile_index      = info_q.tile_index;
    out_data.block_index     = info_q.block_index;
    out_data.slot            = info_q.slot;
    out_data.band            = info_q.band;
    out_data.width           = info_q.width;
    out_data.height          = info_q.height;
    out_data.num_planes      = planes_q;
    out_data.zero_planes     = zero_planes_q;
    out_data.layer_passes    = layer_passes;
    out_data.job_count       = job_count_q;
    out_data.job_plane_count = job_plane_count_q;
    out_data.job_work        = job_work_q;
    out_data.record_addr     = info_q.record_addr;
  end

endmodule
