// Per-frame budget enforcement. Once every block of a frame is coded, we read
// the frame context, form the weight of every subband from the step words,
// walk the frame's blocks and read their records twice. The first read
// builds each block's convex hull and a cost histogram over the slope bins,
// which together with the fixed costs gives the allotment, the frame's
// status and the cut bin. The second read rebuilds the hulls,
// keeps the groups above the cut bin and fills the cut bin in frame order,
// and sends the kept pass count of every block to the packet builder.
module fj_rate
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_rate_pkg::*;
  import fj_weight_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          fj_stream_if.dst    frame_coded,
          fj_ctx_rd_if.reader ctx_rd,
          fj_mem_rd_if.client mem_rd,
          fj_stream_if.src    frame_decided,
          fj_stream_if.src    block_keep,
          fj_pulse_if.src     feedback,
          fj_pulse_if.src     poison,
          fj_stream_if.mon    completion,
          fj_event_if.mon     unit_event   [NumEventSources]
);

  localparam int unsigned NumReadWords = 17;
  localparam int unsigned ReadIndexW = 5;
  localparam int unsigned FirstStepRead = 9;
  localparam int unsigned KeepDepth = 16;
  localparam int unsigned RemainingHighW = AllotW - 32;
  localparam int unsigned KeepCountW = $clog2(KeepDepth + 1);
  localparam int unsigned BytesW = 40;
  localparam int unsigned DivideW = CostW + 2;
  localparam int unsigned DivideStepW = 6;
  localparam int unsigned SumPartW = 12;
  localparam int unsigned PartW = 11;
  localparam int unsigned NumParts = 4;
  localparam int unsigned SelectW = $clog2(NumParts);
  localparam int unsigned PartIndexW = $clog2(NumParts + 1);
  localparam int unsigned WideW = PartW * NumParts;

  typedef enum logic [3:0] {
    T_IDLE,
    T_CONTEXT,
    T_SETUP,
    T_READ1,
    T_PACKETS,
    T_FIXED,
    T_MARGIN,
    T_ALLOT,
    T_CHECK,
    T_SEARCH,
    T_DECIDE,
    T_READ2,
    T_KEPT,
    T_DIVIDEND,
    T_DIVIDE,
    T_FEEDBACK
  } rate_state_e;

  rate_state_e                                            state_q;

  // Frame
  frame_coded_t                                           frame_q;
  logic                                                   ready_q;
  logic                                                   accept;

  // Frame context
  logic            [     ReadIndexW-1:0]                  issue_q;
  logic            [     ReadIndexW-1:0]                  receive_q;
  logic            [               31:0]                  format_word_q;
  logic            [         CoordW-1:0]                  frame_width_q;
  logic            [         CoordW-1:0]                  frame_height_q;
  logic            [     TileWidthW-1:0]                  tile_width_q;
  logic            [    TileHeightW-1:0]                  tile_height_q;
  logic            [               11:0]                  image_x_q;
  logic            [               11:0]                  image_y_q;
  logic            [               11:0]                  tile_x_q;
  logic            [               11:0]                  tile_y_q;
  logic            [        MaxLevels:0][            7:0] precincts_q;
  logic            [               31:0]                  budget_q;
  logic            [               31:0]                  sequence_q;
  step_table_t                                            steps_q;
  weight_table_t                                          weights_q;
  logic            [                2:0]                  step_index;

  // Decoded configuration
  format_e                                                format;
  filter_e                                                filter;
  logic            [         LevelW-1:0]                  levels;
  logic                                                   block_32;
  logic            [         LayerW-1:0]                  layers_m1;
  order_e                                                 order;
  logic                                                   tile_parts;
  logic                                                   precincts_coded;

  // Walk and reads
  logic                                                   geometry_start;
  logic                                                   walk_valid;
  logic                                                   walk_ready;
  rate_block_t                                            walk_block;
  logic            [          CostW-1:0]                  empty_units;
  logic            [               31:0]                  precinct_count;
  logic            [     PartCountW-1:0]                  part_count;
  logic            [          CostW-1:0]                  empty_units_q;
  logic            [               31:0]                  precinct_count_q;
  logic            [     PartCountW-1:0]                  part_count_q;
  logic                                                   item_valid;
  logic                                                   item_ready;
  pass_item_t                                             item;

  // Hull groups
  logic                                                   trimmed_q;
  logic                                                   trimmed;
  logic                                                   walk_allow;
  logic                                                   group_valid;
  logic                                                   group_has;
  logic                                                   group_final;
  rate_group_t                                            group;
  // The walk block's record address and the last pass entry are not needed
  // once the block is walked
  /* verilator lint_off UNUSEDSIGNAL */
  pass_item_t                                             info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [          PassW-1:0]                  info_passes;
  logic            [        LenSumW-1:0]                  info_length;
  logic                                                   frame_end;

  // Frame totals, summed in parts with registered carries
  logic            [          CostW-1:0]                  full_cost;
  logic            [         BytesW-1:0]                  coded_length;
  logic                                                   add_cost;
  logic                                                   add_length;
  logic                                                   overflow_q;
  logic                                                   error_q;

  // Costs and decision. The per-frame sums run to WideW bits, one part a
  // cycle, and only their low bits are read.
  logic            [         BytesW-1:0]                  main_bytes_q;
  logic            [         BytesW-1:0]                  packets_q;
  logic            [         BytesW-1:0]                  tile_bytes_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [          WideW-1:0]                  fixed_q;
  logic            [          WideW-1:0]                  margin_q;
  logic            [          WideW-1:0]                  allotment_q;
  logic            [          WideW-1:0]                  kept_units_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [         AllotW-1:0]                  allotment;
  logic            [     PartIndexW-1:0]                  part_q;
  logic            [        SelectW-1:0]                  part_select;
  logic                                                   part_last;
  logic                                                   part_state;
  logic            [          WideW-1:0]                  sum_a;
  logic            [          WideW-1:0]                  sum_b;
  logic            [          WideW-1:0]                  sum_c;
  logic            [                1:0]                  sum_first_carry;
  logic            [          PartW-1:0]                  sum_a_q;
  logic            [          PartW-1:0]                  sum_b_q;
  logic            [          PartW-1:0]                  sum_c_q;
  logic            [                1:0]                  sum_first_carry_q;
  logic                                                   sum_first_q;
  logic                                                   sum_valid_q;
  logic            [                1:0]                  sum_carry_q;
  logic            [          PartW+1:0]                  part_sum;
  status_e                                                status_q;
  logic                                                   read_error_q;
  logic                                                   late_error;
  logic                                                   late_error_q;
  status_e                                                feedback_status;
  logic                                                   search;
  logic                                                   cut_found;
  logic            [           BinW-1:0]                  cut_bin;
  logic            [          CostW-1:0]                  cut_above;
  logic            [           BinW-1:0]                  cut_bin_q;
  logic            [ RemainingHighW-1:0]                  remaining_high_q;
  logic            [               31:0]                  remaining_low_q;
  logic            [          PassW-1:0]                  kept_q;
  logic            [          PassW-1:0]                  kept_next;
  logic                                                   fill_next;
  logic            [               32:0]                  fill_low;
  logic            [          CostW-1:0]                  start_cost;
  logic            [               32:0]                  start_low;
  logic            [ RemainingHighW-1:0]                  start_high;
  logic                                                   start_borrow_q;

  // Clip flags of every frame context
  logic            [    NumChannels-1:0][NumContexts-1:0] clip_q;
  logic            [NumEventSources-1:0]                  clip_seen_q;
  frame_ref_t      [NumEventSources-1:0]                  clip_frame_q;
  logic                                                   decided_transfer;

  // Outputs
  frame_decision_t                                        decision;
  frame_ref_t                                             poison_q;
  block_keep_t                                            keep_out;
  logic                                                   keep_out_valid;
  logic                                                   decided_valid_q;
  logic                                                   keep_in_valid;
  block_keep_t                                            keep_in;
  logic            [     KeepCountW-1:0]                  keep_count;
  logic                                                   keep_empty;
  // The keep queue has room for every block the walk can finish, so its
  // input ready and fill flags are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   keep_in_ready;
  logic                                                   keep_full;
  logic                                                   keep_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   feedback_valid_q;
  rate_feedback_t                                         feedback_q;
  rate_feedback_t                                         formed_q;
  logic                                                   formed_valid_q;
  logic                                                   formed_taken;
  logic                                                   poison_valid_q;

  // Division of the kept units by seven, rounded up
  logic            [          WideW-1:0]                  dividend_q;
  // The quotient's top bit and the remainder's top bit stay zero, because
  // the kept units fit CostW + 1 bits and the remainder is below seven
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [        DivideW-1:0]                  quotient_q;
  logic            [                3:0]                  remainder_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    DivideStepW-1:0]                  divide_step_q;
  logic            [                3:0]                  remainder_shift;

  // Coded bytes of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [          WideW-1:0]                  coded_total_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   coded_total_carry_q;
  logic            [            PartW:0]                  coded_total_part;
  logic            [          WideW-1:0]                  coded_length_wide;

  // Feedback held until the frame's completion entry
  logic                                                   done_transfer;
  logic                                                   done_axi;
  logic                                                   early_now;
  logic                                                   early_q;
  logic                                                   early_axi_q;
  logic                                                   pending_pop;
  logic                                                   pending_push;
  logic                                                   direct_send;
  logic            [    NumChannels-1:0]                  pending_valid;
  logic            [    NumChannels-1:0]                  pending_push_channel;
  logic            [    NumChannels-1:0]                  pending_pop_channel;
  rate_feedback_t  [    NumChannels-1:0]                  pending_head;
  // Only the channel and status of a completion matter here
  /* verilator lint_off UNUSEDSIGNAL */
  completion_t                                            done;
  /* verilator lint_on UNUSEDSIGNAL */
  // Each channel has at most two frames between decision and completion, so
  // the pending queues never fill. Their counts go to the checker alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    NumChannels-1:0][            1:0] pending_count;
  logic            [    NumChannels-1:0]                  pending_in_ready;
  logic            [    NumChannels-1:0]                  pending_full;
  logic            [    NumChannels-1:0]                  pending_empty;
  logic            [    NumChannels-1:0]                  pending_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign accept = frame_coded.valid && ready_q;
  assign frame_end = group_valid && group_final && info.block.frame_last;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= T_IDLE;
    end else begin
      case (state_q)
        T_IDLE: if (accept) state_q <= T_CONTEXT;
        T_CONTEXT:
        if (ctx_rd.rsp_valid && receive_q == ReadIndexW'(NumReadWords - 1)) state_q <= T_SETUP;
        T_SETUP: state_q <= frame_q.poisoned ? T_CHECK : T_READ1;
        T_READ1: if (frame_end) state_q <= T_PACKETS;
        T_PACKETS: state_q <= T_FIXED;
        T_FIXED: if (part_last) state_q <= T_MARGIN;
        T_MARGIN: if (part_last) state_q <= T_ALLOT;
        T_ALLOT: if (part_last) state_q <= T_CHECK;
        T_CHECK: begin
          if (frame_q.poisoned || error_q || allotment < 0 || !trimmed) state_q <= T_DECIDE;
          else state_q <= T_SEARCH;
        end
        T_SEARCH: if (cut_found) state_q <= T_DECIDE;
        T_DECIDE: begin
          if (frame_decided.ready) state_q <= status_q == STATUS_OK ? T_READ2 : T_FEEDBACK;
        end
        T_READ2: if (frame_end) state_q <= T_KEPT;
        T_KEPT: if (part_last) state_q <= T_DIVIDEND;
        T_DIVIDEND: if (part_last) state_q <= T_DIVIDE;
        T_DIVIDE: if (divide_step_q == DivideStepW'(DivideW)) state_q <= T_FEEDBACK;
        T_FEEDBACK: if (formed_taken) state_q <= T_IDLE;
        default: state_q <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= state_q == T_IDLE && !accept;
    end
  end

  // Valid and ready outputs are gated with the reset, so they are low in
  // its first cycle too
  assign frame_coded.ready = rst_n && ready_q;

  always_ff @(posedge clk) begin
    if (accept) frame_q <= frame_coded_t'(frame_coded.data);
  end

  // Frame-context reads
  function automatic logic [ContextWordW-1:0] read_word(input logic [ReadIndexW-1:0] index);
    case (index)
      5'd0:    read_word = FcFormat;
      5'd1:    read_word = FcFrameSize;
      5'd2:    read_word = FcTileSize;
      5'd3:    read_word = FcImageOffset;
      5'd4:    read_word = FcTileOffset;
      5'd5:    read_word = FcPrecinct0;
      5'd6:    read_word = FcPrecinct1;
      5'd7:    read_word = FcBudget;
      5'd8:    read_word = FcSeq;
      default: read_word = FcQstep0 + ContextWordW'(index - ReadIndexW'(FirstStepRead));
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == T_IDLE) begin
      issue_q   <= '0;
      receive_q <= '0;
    end else if (state_q == T_CONTEXT) begin
      if (ctx_rd.req_valid && ctx_rd.req_ready) issue_q <= issue_q + 1'b1;
      if (ctx_rd.rsp_valid) receive_q <= receive_q + 1'b1;
    end
  end

  assign ctx_rd.req_valid   = rst_n && state_q == T_CONTEXT && issue_q < ReadIndexW'(NumReadWords);
  assign ctx_rd.req_channel = frame_q.channel;
  assign ctx_rd.req_context = frame_q.context_id;
  assign ctx_rd.req_word    = read_word(issue_q);

  always_ff @(posedge clk) begin
    if (state_q == T_CONTEXT && ctx_rd.rsp_valid) begin
      case (receive_q)
        5'd0: format_word_q <= ctx_rd.rsp_data;
        5'd1: begin
          frame_width_q  <= ctx_rd.rsp_data[RegCfgFrameSizeWidthLsb+:CoordW];
          frame_height_q <= ctx_rd.rsp_data[RegCfgFrameSizeHeightLsb+:CoordW];
        end
        5'd2: begin
          tile_width_q  <= ctx_rd.rsp_data[RegCfgTileSizeWidthLsb+:TileWidthW];
          tile_height_q <= ctx_rd.rsp_data[RegCfgTileSizeHeightLsb+:TileHeightW];
        end
        5'd3: begin
          image_x_q <= ctx_rd.rsp_data[RegCfgImageOffsetXLsb+:12];
          image_y_q <= ctx_rd.rsp_data[RegCfgImageOffsetYLsb+:12];
        end
        5'd4: begin
          tile_x_q <= ctx_rd.rsp_data[RegCfgTileOffsetXLsb+:12];
          tile_y_q <= ctx_rd.rsp_data[RegCfgTileOffsetYLsb+:12];
        end
        5'd5: precincts_q[3:0] <= ctx_rd.rsp_data;
        5'd6: precincts_q[MaxLevels:4] <= ctx_rd.rsp_data[15:0];
        5'd7: budget_q <= ctx_rd.rsp_data;
        5'd8: sequence_q <= ctx_rd.rsp_data;
        default: begin
          steps_q[2*StepKeepW*step_index+:StepKeepW] <= {
            ctx_rd.rsp_data[StepW-1-:StepExponentW], ctx_rd.rsp_data[StepMantissaW-1-:5]
          };
          steps_q[(2*step_index+1)*StepKeepW+:StepKeepW] <= {
            ctx_rd.rsp_data[2*StepW-1-:StepExponentW], ctx_rd.rsp_data[StepW+StepMantissaW-1-:5]
          };
        end
      endcase
    end
  end

  assign step_index = 3'(receive_q - ReadIndexW'(FirstStepRead));

  // Subband weights, formed once the step words are in: the step's part in
  // the setup cycle and the sum with the subband energy in the next. The
  // walk's first block reaches the hulls many cycles later. The reversible
  // path leaves every weight at zero.
  logic setup_q;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= state_q == T_SETUP;
  end

  for (genvar b = 0; b < NumSubbands; b++) begin : g_weight
    localparam logic [1:0] BandGain = b == 0 ? 2'd0 : (b % 3 == 0 ? 2'd2 : 2'd1);

    logic signed [WeightW-1:0] step_part_q;

    always_ff @(posedge clk) begin
      if (state_q == T_SETUP) begin
        step_part_q <= step_weight(BandGain, steps_q[StepKeepW*b+:StepKeepW]);
      end
      if (setup_q) begin
        if (filter == FILTER_53) weights_q[b] <= '0;
        else weights_q[b] <= subband_energy(levels, SubbandW'(b)) + step_part_q;
      end
    end
  end

  assign format    = format_e'(format_word_q[RegCfgFormatFormatLsb+:RegCfgFormatFormatWidth]);
  assign filter    = filter_e'(format_word_q[RegCfgFormatFilterLsb]);
  assign levels    = format_word_q[RegCfgFormatLevelsLsb+:RegCfgFormatLevelsWidth];
  assign block_32  = format_word_q[RegCfgFormatBlock32Lsb];
  assign layers_m1 = format_word_q[RegCfgFormatLayersM1Lsb+:RegCfgFormatLayersM1Width];
  assign order = order_e'(format_word_q[RegCfgFormatOrderLsb+:RegCfgFormatOrderWidth]);
  assign tile_parts = format_word_q[RegCfgFormatTilePartsLsb];

  always_comb begin
    precincts_coded = 1'b0;
    for (int unsigned r = 0; r <= MaxLevels; r++) begin
      if (LevelW'(r) <= levels && (precincts_q[r][3:0] != 4'hf || precincts_q[r][7:4] != 4'hf)) begin
        precincts_coded = 1'b1;
      end
    end
  end

  // Frame walk, once per record read
  assign geometry_start = (state_q == T_SETUP && !frame_q.poisoned) ||
      (state_q == T_DECIDE && frame_decided.ready && status_q == STATUS_OK);

  fj_rate_geometry u_geometry (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (geometry_start),
      .format        (format),
      .levels        (levels),
      .block_32      (block_32),
      .layers_m1     (layers_m1),
      .order         (order),
      .tile_parts    (tile_parts),
      .precincts     (precincts_q),
      .frame_width   (frame_width_q),
      .frame_height  (frame_height_q),
      .tile_width    (tile_width_q),
      .tile_height   (tile_height_q),
      .image_x       (image_x_q),
      .image_y       (image_y_q),
      .tile_x        (tile_x_q),
      .tile_y        (tile_y_q),
      .coded_base    (frame_q.coded_base),
      .block_valid   (walk_valid),
      .block_ready   (walk_ready),
      .block         (walk_block),
      .empty_units   (empty_units),
      .precinct_count(precinct_count),
      .part_count    (part_count)
  );

  fj_rate_reader u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .block_valid(walk_valid),
      .block_ready(walk_ready),
      .block      (walk_block),
      .mem_rd     (mem_rd),
      .item_valid (item_valid),
      .item_ready (item_ready),
      .item       (item)
  );

  // Walks start at most every other cycle and push their keep WalkDepth + 1
  // cycles after their last step (the walk and the pool's output register),
  // so WalkDepth + 1 free entries cover every walk still in the pipeline
  assign walk_allow = state_q == T_READ1 || keep_count < KeepCountW'(KeepDepth - WalkDepth - 2);

  fj_rate_hull_pool u_hulls (
      .clk        (clk),
      .rst_n      (rst_n),
      .item_valid (item_valid),
      .item_ready (item_ready),
      .item       (item),
      .layers_m1  (layers_m1),
      .weights    (weights_q),
      .hist_mode  (state_q == T_READ1),
      .walk_allow (walk_allow),
      .group_valid(group_valid),
      .group_has  (group_has),
      .group_final(group_final),
      .group      (group),
      .info       (info),
      .info_passes(info_passes),
      .info_length(info_length)
  );

  // The walk's totals are final well before the frame's last group, so we
  // take them into local registers there and keep the geometry's wires out
  // of the sums that follow. The second walk gives the same totals.
  always_ff @(posedge clk) begin
    if (state_q == T_READ1 && frame_end) begin
      empty_units_q    <= empty_units;
      precinct_count_q <= precinct_count;
      part_count_q     <= part_count;
    end
  end

  // First read: frame totals
  assign add_cost   = state_q == T_READ1 && group_valid && group_has;
  assign add_length = state_q == T_READ1 && group_valid && group_final;

  fj_rate_sum #(
      .WIDTH     (CostW),
      .ADD_WIDTH (CostW),
      .PART_WIDTH(SumPartW)
  ) u_full_cost (
      .clk      (clk),
      .clear    (state_q == T_SETUP),
      .add_valid(add_cost),
      .add_value(group.cost),
      .sum      (full_cost)
  );

  fj_rate_sum #(
      .WIDTH     (BytesW),
      .ADD_WIDTH (LenSumW),
      .PART_WIDTH(SumPartW)
  ) u_coded_length (
      .clk      (clk),
      .clear    (state_q == T_SETUP),
      .add_valid(add_length),
      .add_value(info_length),
      .sum      (coded_length)
  );

  always_ff @(posedge clk) begin
    if (state_q == T_SETUP) begin
      overflow_q <= 1'b0;
      error_q    <= 1'b0;
    end else if (add_length) begin
      overflow_q <= overflow_q || info.overflow;
      error_q    <= error_q || info.error;
    end
  end

  fj_rate_hist u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == T_SETUP),
      .add_valid(state_q == T_READ1 && group_valid && group_has),
      .add_bin  (group.bin),
      .add_cost (group.cost),
      .search   (search),
      .allotment(allotment),
      .found    (cut_found),
      .cut_bin  (cut_bin),
      .above    (cut_above)
  );

  // Fixed costs: SOC, SIZ, COD and QCD, EOC, SOT and SOD per tile-part, and
  // one byte per packet
  always_ff @(posedge clk) begin
    if (state_q == T_PACKETS) begin
      main_bytes_q <= BytesW'(2 + 40 + 14 + 5) + (format == FORMAT_MONO ? BytesW'(3) : BytesW'(9)) +
          (precincts_coded ? BytesW'(levels) + BytesW'(1) : '0) +
          (BytesW'(levels) * BytesW'(3) + BytesW'(1)) * (filter == FILTER_53 ? BytesW'(1) : BytesW'(2));
      packets_q <= BytesW'(precinct_count_q) * (BytesW'(layers_m1) + BytesW'(1));
      tile_bytes_q <= BytesW'(part_count_q) * BytesW'(14);
    end
    if (state_q == T_CHECK) trimmed_q <= trimmed;
  end

  // Per-frame sums: the fixed costs, the margin (budget less fixed costs),
  // the allotment (seven times the margin less the empty-block units), the
  // kept units (allotment less what is left) and the dividend (empty and
  // kept units plus six). Each state adds three operands in parts of PartW
  // bits from the low part up, one part a cycle, with the carry between
  // parts registered. The parts of the operands are picked into registers a
  // cycle ahead of their add, so a state lasts NumParts + 1 cycles.
  // Subtrahends go in inverted, with their ones in the first carry.
  assign part_state  = state_q inside {T_FIXED, T_MARGIN, T_ALLOT, T_KEPT, T_DIVIDEND};
  assign part_last   = part_q == PartIndexW'(NumParts);
  assign part_select = SelectW'(part_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q      <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      part_q      <= !part_state || part_last ? '0 : part_q + 1'b1;
      sum_valid_q <= part_state && !part_last;
    end
  end

  always_comb begin
    sum_a           = '0;
    sum_b           = '0;
    sum_c           = '0;
    sum_first_carry = '0;
    case (state_q)
      T_FIXED: begin
        sum_a           = WideW'(main_bytes_q);
        sum_b           = WideW'(tile_bytes_q);
        sum_c           = WideW'(packets_q);
        sum_first_carry = 2'd2;
      end
      T_MARGIN: begin
        sum_a           = WideW'(budget_q);
        sum_b           = ~WideW'(fixed_q[BytesW-1:0]);
        sum_first_carry = 2'd1;
      end
      T_ALLOT: begin
        sum_a           = margin_q << 3;
        sum_b           = ~margin_q;
        sum_c           = ~WideW'(empty_units_q);
        sum_first_carry = 2'd2;
      end
      T_KEPT: begin
        sum_a           = allotment_q;
        sum_b           = ~WideW'({remaining_high_q, remaining_low_q});
        sum_first_carry = 2'd1;
      end
      T_DIVIDEND: begin
        sum_a = WideW'(empty_units_q);
        sum_b = WideW'($signed(kept_units_q[AllotW-1:0]));
        sum_c = WideW'(UnitsPerByte - 1);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    sum_a_q           <= sum_a[PartW*part_select+:PartW];
    sum_b_q           <= sum_b[PartW*part_select+:PartW];
    sum_c_q           <= sum_c[PartW*part_select+:PartW];
    sum_first_carry_q <= sum_first_carry;
    sum_first_q       <= part_select == '0;
  end

  assign part_sum = (PartW + 2)'(sum_a_q) + (PartW + 2)'(sum_b_q) + (PartW + 2)'(sum_c_q) +
      (PartW + 2)'(sum_first_q ? sum_first_carry_q : sum_carry_q);

  // Each part enters its result at the top and the parts before it move
  // down, so after the last part every result sits in place
  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      sum_carry_q <= part_sum[PartW+1:PartW];
      if (state_q == T_FIXED) fixed_q <= {part_sum[PartW-1:0], fixed_q[WideW-1:PartW]};
      if (state_q == T_MARGIN) margin_q <= {part_sum[PartW-1:0], margin_q[WideW-1:PartW]};
      if (state_q == T_ALLOT) allotment_q <= {part_sum[PartW-1:0], allotment_q[WideW-1:PartW]};
      if (state_q == T_KEPT) kept_units_q <= {part_sum[PartW-1:0], kept_units_q[WideW-1:PartW]};
    end
  end

  // The allotment and the margin before it wrap at AllotW bits
  assign allotment = allotment_q[AllotW-1:0];

  assign trimmed   = $signed(AllotW'(full_cost)) > allotment;

  // Status
  always_ff @(posedge clk) begin
    if (state_q == T_CHECK) begin
      read_error_q <= !frame_q.poisoned && error_q;
      if (frame_q.poisoned || error_q) status_q <= STATUS_AXI;
      else if (allotment < 0) status_q <= STATUS_BUDGET;
      else status_q <= STATUS_OK;
    end
  end

  assign search = state_q == T_CHECK && !frame_q.poisoned && !error_q && allotment >= 0 && trimmed;

  // Second read: groups above the cut bin, then the groups of the cut bin in
  // frame order that fit what is left of the allotment and follow their
  // block's kept passes. Bins never rise along a block, so one walk meets the
  // groups above the cut bin first and the cut bin's after them.
  // What is left of the allotment is kept as a high part and 32 low bits,
  // so a fill needs only a 32-bit subtract and a borrow.
  assign fill_low = {1'b0, remaining_low_q} - 33'(group.cost);

  always_comb begin
    kept_next = kept_q;
    fill_next = 1'b0;
    if (!trimmed_q) begin
      kept_next = info_passes;
    end else if (group_valid && group_has) begin
      if (group.bin > cut_bin_q) begin
        kept_next = group.end_pass;
      end else if (group.bin == cut_bin_q && !(fill_low[32] && remaining_high_q == '0) &&
                   kept_q == group.first_pass) begin
        kept_next = group.end_pass;
        fill_next = 1'b1;
      end
    end
  end

  // What is left starts as the allotment less the full cost, or less the
  // cost above the cut bin. The low 32 bits and their borrow come first and
  // the borrow reaches the high part a cycle later, in the first cycle of
  // the decision, long before the second read starts to fill.
  assign start_cost = state_q == T_CHECK ? full_cost : cut_above;
  assign start_low  = {1'b0, allotment[31:0]} - {1'b0, start_cost[31:0]};
  assign start_high = allotment[AllotW-1:32] - RemainingHighW'(start_cost[CostW-1:32]);

  always_ff @(posedge clk) begin
    if (!rst_n) start_borrow_q <= 1'b0;
    else
      start_borrow_q <= (state_q == T_CHECK || (state_q == T_SEARCH && cut_found)) && start_low[32];
  end

  always_ff @(posedge clk) begin
    if (state_q == T_CHECK || (state_q == T_SEARCH && cut_found)) begin
      remaining_high_q <= start_high;
      remaining_low_q  <= start_low[31:0];
    end else if (start_borrow_q) begin
      remaining_high_q <= remaining_high_q - 1'b1;
    end else if (state_q == T_READ2 && fill_next) begin
      remaining_low_q <= fill_low[31:0];
      if (fill_low[32]) remaining_high_q <= remaining_high_q - 1'b1;
    end
    if (state_q == T_CHECK) cut_bin_q <= '0;
    else if (state_q == T_SEARCH && cut_found) cut_bin_q <= cut_bin;
  end

  always_ff @(posedge clk) begin
    if (state_q == T_DECIDE) kept_q <= '0;
    else if (state_q == T_READ2 && group_valid) kept_q <= group_final ? '0 : kept_next;
  end

  // Clip flags. Every clip event of a frame comes before the frame is
  // decided, because the frame's last block is read back only after its
  // spill writes have completed. The flag of a frame context is therefore
  // cleared when its decision is taken, and collects the next frame's events.
  for (genvar i = 0; i < NumEventSources; i++) begin : g_clip_event
    always_ff @(posedge clk) begin
      if (!rst_n) clip_seen_q[i] <= 1'b0;
      else clip_seen_q[i] <= unit_event[i].valid && unit_event[i].data.events.clip;
    end

    always_ff @(posedge clk) begin
      if (unit_event[i].valid) begin
        clip_frame_q[i].channel    <= unit_event[i].data.channel;
        clip_frame_q[i].context_id <= unit_event[i].data.context_id;
      end
    end
  end

  assign decided_transfer = decided_valid_q && frame_decided.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_q <= '0;
    end else begin
      if (decided_transfer) clip_q[frame_q.channel][frame_q.context_id] <= 1'b0;
      for (int unsigned i = 0; i < NumEventSources; i++) begin
        if (clip_seen_q[i]) clip_q[clip_frame_q[i].channel][clip_frame_q[i].context_id] <= 1'b1;
      end
    end
  end

  // Decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_valid_q <= 1'b0;
    end else if (decided_transfer) begin
      decided_valid_q <= 1'b0;
    end else if ((state_q == T_CHECK && !search) || (state_q == T_SEARCH && cut_found)) begin
      decided_valid_q <= 1'b1;
    end
  end

  always_comb begin
    decision                = '0;
    decision.channel        = frame_q.channel;
    decision.context_id     = frame_q.context_id;
    decision.tile_count     = frame_q.tile_count;
    decision.coded_base     = frame_q.coded_base;
    decision.status         = status_q;
    decision.coder_overflow = !frame_q.poisoned && overflow_q;
    decision.clip           = clip_q[frame_q.channel][frame_q.context_id];
  end

  assign frame_decided.data = decision;

  assign frame_decided.valid = rst_n && decided_valid_q;

  // Kept passes of each block
  assign keep_in_valid = state_q == T_READ2 && group_valid && group_final;
  assign block_keep.data = keep_out;
  assign block_keep.valid = rst_n && keep_out_valid;

  always_comb begin
    keep_in             = '0;
    keep_in.channel     = frame_q.channel;
    keep_in.context_id  = frame_q.context_id;
    keep_in.tile_index  = info.block.tile_index;
    keep_in.block_index = info.block.block_index;
    keep_in.kept        = late_error || late_error_q ? '0 : kept_next;
    keep_in.tile_last   = info.block.tile_last;
    keep_in.error       = late_error || late_error_q;
  end

  fj_fifo #(
      .WIDTH($bits(block_keep_t)),
      .DEPTH(KeepDepth)
  ) u_keep (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (keep_in_valid),
      .in_ready   (keep_in_ready),
      .in_data    (keep_in),
      .out_valid  (keep_out_valid),
      .out_ready  (block_keep.ready),
      .out_data   (keep_out),
      .count      (keep_count),
      .full       (keep_full),
      .empty      (keep_empty),
      .almost_full(keep_almost_full)
  );

  // Kept bytes: ceil((empty units + kept units) / 7) by shift and subtract
  assign remainder_shift = {remainder_q[2:0], dividend_q[DivideW-1]};

  always_ff @(posedge clk) begin
    if (state_q == T_READ2) begin
      quotient_q <= '0;
      remainder_q <= '0;
      divide_step_q <= '0;
    end else if (state_q == T_DIVIDEND && sum_valid_q) begin
      dividend_q <= {part_sum[PartW-1:0], dividend_q[WideW-1:PartW]};
    end else if (state_q == T_DIVIDE && divide_step_q != DivideStepW'(DivideW)) begin
      dividend_q    <= dividend_q << 1;
      divide_step_q <= divide_step_q + 1'b1;
      if (remainder_shift >= 4'(UnitsPerByte)) begin
        remainder_q <= remainder_shift - 4'(UnitsPerByte);
        quotient_q  <= {quotient_q[DivideW-2:0], 1'b1};
      end else begin
        remainder_q <= remainder_shift;
        quotient_q  <= {quotient_q[DivideW-2:0], 1'b0};
      end
    end
  end

  // Coded bytes of the frame, formed part by part beside the margin, from
  // the fixed costs and the summed pass lengths
  assign coded_length_wide = WideW'(coded_length);
  assign coded_total_part = (PartW + 1)'(fixed_q[PartW*part_select+:PartW]) +
      (PartW + 1)'(coded_length_wide[PartW*part_select+:PartW]) +
      (PartW + 1)'(part_select != '0 && coded_total_carry_q);

  always_ff @(posedge clk) begin
    if (state_q == T_MARGIN && !part_last) begin
      coded_total_q[PartW*part_select+:PartW] <= coded_total_part[PartW-1:0];
      coded_total_carry_q                     <= coded_total_part[PartW];
    end
  end

  // Feedback, once per decided frame
  function automatic logic [31:0] saturate(input logic [BytesW-1:0] bytes);
    saturate = bytes > BytesW'(32'hffff_ffff) ? 32'hffff_ffff : bytes[31:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_q <= 1'b0;
    end else begin
      poison_valid_q <= (state_q == T_DECIDE && frame_decided.ready && read_error_q) ||
          (late_error && !late_error_q);
    end
  end

  // A record read of the second pass that fails comes after the decision
  // went out as OK. We then keep no pass of that block or of any later block
  // of the frame, so the codestream stays within its budget, mark those
  // blocks with the error flag so that packet building ends the frame with
  // AXI, poison the frame and report it with status AXI to the threshold
  // adaptation.
  assign late_error = state_q == T_READ2 && group_valid && group_final && info.error;

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == T_DECIDE) late_error_q <= 1'b0;
    else if (late_error) late_error_q <= 1'b1;
  end

  assign feedback_status = late_error_q ? STATUS_AXI : status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      formed_valid_q <= 1'b0;
    end else if (formed_taken) begin
      formed_valid_q <= 1'b0;
    end else if (state_q == T_FEEDBACK && keep_empty) begin
      formed_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == T_FEEDBACK && !formed_valid_q) begin
      formed_q.channel <= frame_q.channel;
      formed_q.sequence_number <= sequence_q;
      formed_q.status <= feedback_status;
      formed_q.coded_bytes <= feedback_status == STATUS_AXI ? '0 : saturate(
          coded_total_q[BytesW-1:0]
      );
      // The final bytes of a frame decided OK are within its 32-bit budget
      formed_q.final_bytes <= feedback_status == STATUS_OK ? fixed_q[31:0] + quotient_q[31:0] : '0;
    end
  end

  // Completions from the output unit. A frame whose codestream writes fail
  // completes with AXI long after we decided it, so its feedback waits here
  // and then goes out with AXI, which makes no threshold update.
  assign done          = completion_t'(completion.data);
  assign done_transfer = completion.valid && completion.ready;
  assign done_axi      = done.status == STATUS_AXI;

  for (genvar c = 0; c < NumChannels; c++) begin : g_pending
    assign pending_push_channel[c] = pending_push && formed_q.channel == channel_t'(c);
    assign pending_pop_channel[c]  = pending_pop && done.channel == channel_t'(c);

    fj_fifo #(
        .WIDTH($bits(rate_feedback_t)),
        .DEPTH(2)
    ) u_pending (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (pending_push_channel[c]),
        .in_ready   (pending_in_ready[c]),
        .in_data    (formed_q),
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
  assign direct_send  = formed_valid_q && (early_q || early_now) && !pending_pop;
  assign pending_push = formed_valid_q && !early_q && !early_now;
  assign formed_taken = direct_send || pending_push;

  function automatic rate_feedback_t finish(input rate_feedback_t formed, input logic axi);
    finish = formed;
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
    else if (direct_send) feedback_q <= finish(formed_q, early_q ? early_axi_q : done_axi);
  end

  assign feedback.valid = rst_n && feedback_valid_q;
  assign feedback.data  = feedback_q;

  always_ff @(posedge clk) begin
    if (state_q == T_DECIDE) begin
      poison_q.channel    <= frame_q.channel;
      poison_q.context_id <= frame_q.context_id;
    end
  end

  assign poison.data  = poison_q;

  assign poison.valid = rst_n && poison_valid_q;

endmodule
