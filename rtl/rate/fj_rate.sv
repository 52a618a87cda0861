// Per-frame budget enforcement. Once every block of a frame is coded, we read
// the frame context and walk the frame's blocks, reading their records up to
// three times. The first read builds each block's convex hull and a cost
// histogram over the slope bins, which with the fixed costs gives the
// allotment, the frame's status and the cut bin. The second read fills the
// cut bin in frame order and, when the frame is trimmed, refills the
// histogram with the groups it leaves, for a second cut bin. The third read
// fills that bin at exact block costs and sends the kept pass count of every
// block to the packet builder, which the second read does itself when the
// frame keeps every pass.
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

  localparam int unsigned KeepDepth = 32;
  localparam int unsigned SettleCycles = 5;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned KeepCountW = $clog2(KeepDepth + 1);
  localparam int unsigned SumPartW = 12;

  typedef enum logic [4:0] {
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
    T_SETTLE,
    T_SEARCH2,
    T_READ3,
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
  logic                                                   context_done;
  logic            [         CoordW-1:0]                  frame_width;
  logic            [         CoordW-1:0]                  frame_height;
  logic            [     TileWidthW-1:0]                  tile_width;
  logic            [    TileHeightW-1:0]                  tile_height;
  logic            [               11:0]                  image_x;
  logic            [               11:0]                  image_y;
  logic            [               11:0]                  tile_x;
  logic            [               11:0]                  tile_y;
  logic            [        MaxLevels:0][            7:0] precincts;
  logic            [               31:0]                  budget;
  logic            [               31:0]                  sequence_number;
  weight_table_t                                          weights;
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
  logic                                                   hist_read;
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

  // Per-frame sizes
  size_step_e                                             size_step;
  logic                                                   part_last;
  logic                                                   divide_done;
  logic signed     [         AllotW-1:0]                  allotment;
  logic            [               31:0]                  fixed_bytes;
  logic            [               31:0]                  kept_bytes;
  logic            [         BytesW-1:0]                  coded_bytes;

  // Decision
  status_e                                                status_q;
  logic                                                   read_error_q;
  logic                                                   late_error;
  logic                                                   late_error_q;
  status_e                                                feedback_status;
  logic                                                   search;
  logic                                                   search_first;
  logic                                                   search_second;
  logic signed     [         AllotW-1:0]                  search_left;
  logic                                                   cut_found;
  logic            [           BinW-1:0]                  cut_bin;
  logic            [          CostW-1:0]                  cut_above;
  logic            [           BinW-1:0]                  cut_bin_q;
  logic            [           BinW-1:0]                  second_cut_bin_q;
  logic            [        SettleW-1:0]                  settle_q;
  logic                                                   settle_done;
  logic                                                   second_all_q;
  logic            [          CostW-1:0]                  second_cost;
  logic            [          CostW-1:0]                  second_above;

  // Fills
  logic                                                   fill_read;
  logic                                                   load_first;
  logic                                                   load_second;
  logic            [          CostW-1:0]                  start_cost;
  logic                                                   hist_add_valid;
  logic            [           BinW-1:0]                  hist_add_bin;
  logic            [          CostW-1:0]                  hist_add_cost;
  logic                                                   fill_hist_valid;
  logic            [           BinW-1:0]                  fill_hist_bin;
  logic            [          CostW-1:0]                  fill_hist_cost;
  logic                                                   block_valid;
  logic                                                   block_final;
  // Only the block's place and error flag matter once it is filled
  /* verilator lint_off UNUSEDSIGNAL */
  pass_item_t                                             block_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [          PassW-1:0]                  block_kept;
  logic signed     [         AllotW-1:0]                  first_left;
  logic signed     [         AllotW-1:0]                  kept_left;
  logic                                                   keep_read;
  logic                                                   fill_end;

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
  rate_feedback_t                                         formed_q;
  logic                                                   formed_valid_q;
  logic                                                   formed_taken;
  logic                                                   poison_valid_q;



  assign accept = frame_coded.valid && ready_q;
  assign frame_end = group_valid && group_final && info.block.frame_last;
  assign fill_end = block_valid && block_final && block_info.block.frame_last;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= T_IDLE;
    end else begin
      case (state_q)
        T_IDLE: if (accept) state_q <= T_CONTEXT;
        T_CONTEXT: if (context_done) state_q <= T_SETUP;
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
        T_READ2: if (fill_end) state_q <= trimmed_q ? T_SETTLE : T_KEPT;
        T_SETTLE: if (settle_done) state_q <= second_all_q ? T_READ3 : T_SEARCH2;
        T_SEARCH2: if (cut_found) state_q <= T_READ3;
        T_READ3: if (fill_end) state_q <= T_KEPT;
        T_KEPT: if (part_last) state_q <= T_DIVIDEND;
        T_DIVIDEND: if (part_last) state_q <= T_DIVIDE;
        T_DIVIDE: if (divide_done) state_q <= T_FEEDBACK;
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

  // The ready is gated with the reset, so no frame is taken in its first
  // cycle. The valid outputs come straight from flops and are low from the
  // first edge in reset, which keeps the reset tree off the output paths.
  assign frame_coded.ready = rst_n && ready_q;

  always_ff @(posedge clk) begin
    if (accept) frame_q <= frame_coded_t'(frame_coded.data);
  end

  fj_rate_context u_context (
      .clk            (clk),
      .rst_n          (rst_n),
      .fetch          (state_q == T_CONTEXT),
      .setup          (state_q == T_SETUP),
      .channel        (frame_q.channel),
      .context_id     (frame_q.context_id),
      .ctx_rd         (ctx_rd),
      .done           (context_done),
      .frame_width    (frame_width),
      .frame_height   (frame_height),
      .tile_width     (tile_width),
      .tile_height    (tile_height),
      .image_x        (image_x),
      .image_y        (image_y),
      .tile_x         (tile_x),
      .tile_y         (tile_y),
      .precincts      (precincts),
      .budget         (budget),
      .sequence_number(sequence_number),
      .weights        (weights),
      .format         (format),
      .filter         (filter),
      .levels         (levels),
      .block_32       (block_32),
      .layers_m1      (layers_m1),
      .order          (order),
      .tile_parts     (tile_parts),
      .precincts_coded(precincts_coded)
  );

  // Frame walk, once per record read
  assign geometry_start = (state_q == T_SETUP && !frame_q.poisoned) ||
      (state_q == T_DECIDE && frame_decided.ready && status_q == STATUS_OK) ||
      load_second;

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
      .precincts     (precincts),
      .frame_width   (frame_width),
      .frame_height  (frame_height),
      .tile_width    (tile_width),
      .tile_height   (tile_height),
      .image_x       (image_x),
      .image_y       (image_y),
      .tile_x        (tile_x),
      .tile_y        (tile_y),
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

  // Walks start at most every other cycle and push their keep WalkDepth + 3
  // cycles after their last step (the walk, the pool's output register and
  // the two fill stages), so WalkDepth + 3 free entries cover every walk
  // still in the pipeline. Reads that send no keep run in histogram mode,
  // with a walk step every other cycle.
  assign hist_read  = state_q == T_READ1 || (state_q == T_READ2 && trimmed_q);
  assign walk_allow = hist_read || keep_count < KeepCountW'(KeepDepth - WalkDepth - 4);

  fj_rate_hull_pool u_hulls (
      .clk        (clk),
      .rst_n      (rst_n),
      .item_valid (item_valid),
      .item_ready (item_ready),
      .item       (item),
      .layers_m1  (layers_m1),
      .weights    (weights),
      .hist_mode  (hist_read),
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

  // The histogram holds every group of the first read, and once the cut bin
  // is found, the groups that the first fill leaves
  assign hist_add_valid = (state_q == T_READ1 && group_valid && group_has) || fill_hist_valid;
  assign hist_add_bin = state_q == T_READ1 ? group.bin : fill_hist_bin;
  assign hist_add_cost = state_q == T_READ1 ? group.cost : fill_hist_cost;
  assign search = search_first || search_second;
  assign search_left = state_q == T_SEARCH2 || state_q == T_SETTLE ? first_left : allotment;

  fj_rate_hist u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == T_SETUP || (geometry_start && state_q == T_DECIDE && trimmed_q)),
      .add_valid(hist_add_valid),
      .add_bin  (hist_add_bin),
      .add_cost (hist_add_cost),
      .search   (search),
      .allotment(search_left),
      .found    (cut_found),
      .cut_bin  (cut_bin),
      .above    (cut_above)
  );

  // Per-frame sizes, one step per state
  always_comb begin
    case (state_q)
      T_FIXED:    size_step = SIZE_FIXED;
      T_MARGIN:   size_step = SIZE_MARGIN;
      T_ALLOT:    size_step = SIZE_ALLOT;
      T_KEPT:     size_step = SIZE_KEPT;
      T_DIVIDEND: size_step = SIZE_DIVIDEND;
      T_DIVIDE:   size_step = SIZE_DIVIDE;
      default:    size_step = SIZE_IDLE;
    endcase
  end

  fj_rate_sizes u_sizes (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (size_step),
      .setup          (state_q == T_PACKETS),
      .divide_clear   (state_q == T_READ2),
      .part_last      (part_last),
      .divide_done    (divide_done),
      .empty_units    (empty_units_q),
      .precinct_count (precinct_count_q),
      .part_count     (part_count_q),
      .budget         (budget),
      .coded_length   (coded_length),
      .kept_left      (kept_left),
      .format         (format),
      .filter         (filter),
      .levels         (levels),
      .layers_m1      (layers_m1),
      .precincts_coded(precincts_coded),
      .allotment      (allotment),
      .fixed_bytes    (fixed_bytes),
      .kept_bytes     (kept_bytes),
      .coded_bytes    (coded_bytes)
  );

  assign trimmed = $signed(AllotW'(full_cost)) > allotment;

  always_ff @(posedge clk) begin
    if (state_q == T_CHECK) trimmed_q <= trimmed;
  end

  // Status
  always_ff @(posedge clk) begin
    if (state_q == T_CHECK) begin
      read_error_q <= !frame_q.poisoned && error_q;
      if (frame_q.poisoned || error_q) status_q <= STATUS_AXI;
      else if (allotment < 0) status_q <= STATUS_BUDGET;
      else status_q <= STATUS_OK;
    end
  end

  assign search_first = state_q == T_CHECK && !frame_q.poisoned && !error_q && allotment >= 0 && trimmed;
  assign settle_done = state_q == T_SETTLE && settle_q == SettleW'(SettleCycles);
  assign search_second = settle_done && !second_all_q;

  // The last adds of the histogram and of its total land a few cycles after
  // the fill's last block, so the second search waits for them. When the
  // second histogram fits in what is left, every group in it is kept and no
  // search is made.
  always_ff @(posedge clk) begin
    if (state_q != T_SETTLE) settle_q <= '0;
    else settle_q <= settle_q + 1'b1;
  end

  // Cleared with the decision, so the second read's unused choices carry
  // no value from an earlier frame
  always_ff @(posedge clk) begin
    if (!rst_n || state_q == T_CHECK) begin
      second_all_q <= 1'b0;
    end else if (state_q == T_SETTLE && settle_q == SettleW'(SettleCycles - 1)) begin
      second_all_q <= !($signed({1'b0, second_cost}) > first_left);
    end
  end

  fj_rate_sum #(
      .WIDTH     (CostW),
      .ADD_WIDTH (CostW),
      .PART_WIDTH(SumPartW)
  ) u_second_cost (
      .clk      (clk),
      .clear    (state_q == T_DECIDE),
      .add_valid(fill_hist_valid),
      .add_value(fill_hist_cost),
      .sum      (second_cost)
  );

  // Fills of the reads after the decision. What is left starts as the
  // allotment less the full cost, or less the cost above the cut bin.
  assign fill_read = state_q == T_READ2 || state_q == T_READ3;
  assign keep_read = (state_q == T_READ2 && !trimmed_q) || state_q == T_READ3;
  assign load_first = state_q == T_CHECK || (state_q == T_SEARCH && cut_found);
  assign load_second = (state_q == T_SEARCH2 && cut_found) || (settle_done && second_all_q);
  assign second_above = second_all_q ? second_cost : cut_above;
  assign start_cost = state_q == T_CHECK ? full_cost : cut_above;

  always_ff @(posedge clk) begin
    if (state_q == T_CHECK) cut_bin_q <= '0;
    else if (state_q == T_SEARCH && cut_found) cut_bin_q <= cut_bin;
    if (state_q == T_CHECK) second_cut_bin_q <= '0;
    else if (load_second) second_cut_bin_q <= second_all_q ? '0 : cut_bin;
  end

  fj_rate_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (fill_read),
      .trimmed       (trimmed_q),
      .second_read   (state_q == T_READ3),
      .load_first    (load_first),
      .load_second   (load_second),
      .restart       (load_second),
      .allotment     (allotment),
      .start_cost    (start_cost),
      .second_above  (second_above),
      .cut_bin       (cut_bin_q),
      .second_cut_bin(second_cut_bin_q),
      .second_all    (second_all_q),
      .group_valid   (group_valid),
      .group_has     (group_has),
      .group_final   (group_final),
      .group         (group),
      .info          (info),
      .info_passes   (info_passes),
      .hist_valid    (fill_hist_valid),
      .hist_bin      (fill_hist_bin),
      .hist_cost     (fill_hist_cost),
      .block_valid   (block_valid),
      .block_final   (block_final),
      .block_info    (block_info),
      .block_kept    (block_kept),
      .first_left    (first_left),
      .kept_left     (kept_left)
  );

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

  assign frame_decided.valid = decided_valid_q;

  // Kept passes of each block
  assign keep_in_valid = keep_read && block_valid && block_final;
  assign block_keep.data = keep_out;
  assign block_keep.valid = keep_out_valid;

  always_comb begin
    keep_in             = '0;
    keep_in.channel     = frame_q.channel;
    keep_in.context_id  = frame_q.context_id;
    keep_in.tile_index  = block_info.block.tile_index;
    keep_in.block_index = block_info.block.block_index;
    keep_in.kept        = late_error || late_error_q ? '0 : block_kept;
    keep_in.tile_last   = block_info.block.tile_last;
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

  // A record read after the decision that fails comes after the decision
  // went out as OK. We then keep no pass of that block or of any later block
  // of the frame, and of no block at all when the read that failed is the
  // second of a trimmed frame, whose keeps go out on the third. This keeps
  // the codestream within its budget. Those blocks carry the error flag so
  // that packet building ends the frame with AXI, and the frame is poisoned
  // and reported with status AXI to the threshold adaptation.
  assign late_error = fill_read && block_valid && block_final && block_info.error;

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
      formed_q.sequence_number <= sequence_number;
      formed_q.status <= feedback_status;
      formed_q.coded_bytes <= feedback_status == STATUS_AXI ? '0 : saturate(coded_bytes);
      // The final bytes of a frame decided OK are within its 32-bit budget
      formed_q.final_bytes <= feedback_status == STATUS_OK ? fixed_bytes + kept_bytes : '0;
    end
  end

  fj_rate_feedback u_feedback (
      .clk         (clk),
      .rst_n       (rst_n),
      .formed_valid(formed_valid_q),
      .formed      (formed_q),
      .formed_taken(formed_taken),
      .completion  (completion),
      .feedback    (feedback)
  );

  always_ff @(posedge clk) begin
    if (state_q == T_DECIDE) begin
      poison_q.channel    <= frame_q.channel;
      poison_q.context_id <= frame_q.context_id;
    end
  end

  assign poison.data  = poison_q;

  assign poison.valid = poison_valid_q;

endmodule
