// Convex hull of one block's (cumulative length, cumulative distortion)
// points, and the walk over its groups. Points enter one per pass, and each
// is tested against the two points on top of a stack with an exact,
// pipelined slope comparison. We issue a test every cycle on the guess that
// the top point stays, and when a test pops the top instead, the tests
// behind it are dropped and the stack pointer and the next point go back to
// that test's. Once the block ends and the walk is allowed, the walk gives
// out every group between neighbouring hull points with its cost and slope
// bin. The slope takes the weight of the block's subband, and the bins are
// clamped to a running minimum along the block.
module fj_rate_hull
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass entries and block ends
    input  logic                     item_valid,
    output logic                     item_ready,
    input  pass_item_t               item,
    input  logic       [WeightW-1:0] item_weight,

    // Walk settings
    input  logic [LayerW-1:0] layers_m1,
    input  logic              hist_mode,
    input  logic              walk_allow,
    output logic              walk_done,

    // Groups of the block
    output logic        group_valid,
    output logic        group_has,
    output logic        group_final,
    output rate_group_t group,

    // Block of the walk, held until its final group item
    output pass_item_t               info,
    output logic       [  PassW-1:0] info_passes,
    output logic       [LenSumW-1:0] info_length
);

  localparam int unsigned TestDepth = 12;
  localparam int unsigned SameDepth = TestDepth - 1;
  localparam int unsigned HalfDistW = DistSumW / 2;
  localparam int unsigned ThirdDistW = 21;
  localparam int unsigned TopDistW = DistSumW - 2 * ThirdDistW;

  typedef enum logic [1:0] {
    H_ACCUM,
    H_RESOLVE,
    H_WALK,
    H_DRAIN
  } hull_state_e;

  hull_state_e                   state_q;

  // Points and stack
  // Sized to the index range; entry 0 holds the origin P(0) and the bottom
  // of the stack
  logic        [    LenSumW-1:0] length_point   [2**PointW];
  logic signed [   DistSumW-1:0] dist_point     [2**PointW];
  logic        [     PointW-1:0] stack          [2**PointW];
  logic        [      PassW-1:0] count_q;
  logic        [    LenSumW-1:0] length_run_q;
  logic        [ ThirdDistW-1:0] dist_low_run_q;
  logic        [ ThirdDistW-1:0] dist_mid_run_q;
  logic        [   TopDistW-1:0] dist_top_run_q;
  logic        [PassLengthW-1:0] length_or_q;
  logic        [     PointW-1:0] sp_q;
  logic        [     PointW-1:0] next_q;

  // Point intake: the shifted distortion, then the running sum in three
  // parts over three cycles, each with the carry of the part below
  logic                          take;
  logic                          add_valid_q;
  logic        [PassLengthW-1:0] add_length_q;
  logic signed [   DistSumW-1:0] add_dist_q;
  logic                          low_valid_q;
  logic        [    LenSumW-1:0] low_length_q;
  logic        [ ThirdDistW-1:0] low_dist_q;
  logic        [ ThirdDistW-1:0] low_mid_q;
  logic        [   TopDistW-1:0] low_top_q;
  logic                          low_carry_q;
  logic        [   ThirdDistW:0] low_sum;
  logic                          mid_valid_q;
  logic        [    LenSumW-1:0] mid_length_q;
  logic        [ ThirdDistW-1:0] mid_low_q;
  logic        [ ThirdDistW-1:0] mid_dist_q;
  logic        [   TopDistW-1:0] mid_top_q;
  logic                          mid_carry_q;
  logic        [   ThirdDistW:0] mid_sum;
  logic        [   TopDistW-1:0] top_sum;

  assign item_ready = state_q == H_ACCUM;
  assign take = item_valid && item_ready;


  // Distortion of a pass is S times 4 to the power of its plane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      low_valid_q <= 1'b0;
      mid_valid_q <= 1'b0;
    end else begin
      add_valid_q <= take && !item.block_end;
      low_valid_q <= add_valid_q;
      mid_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      add_length_q <= item.length;
      add_dist_q   <= DistSumW'($signed(item.distortion)) <<< (2 * item.plane);
    end
  end

  assign low_sum = {1'b0, dist_low_run_q} + {1'b0, add_dist_q[ThirdDistW-1:0]};
  assign mid_sum = {1'b0, dist_mid_run_q} + {1'b0, low_mid_q} + (ThirdDistW + 1)'(low_carry_q);
  assign top_sum = dist_top_run_q + mid_top_q + TopDistW'(mid_carry_q);

  always_ff @(posedge clk) begin
    if (add_valid_q) begin
      low_length_q <= length_run_q + LenSumW'(add_length_q);
      low_dist_q   <= low_sum[ThirdDistW-1:0];
      low_carry_q  <= low_sum[ThirdDistW];
      low_mid_q    <= add_dist_q[2*ThirdDistW-1:ThirdDistW];
      low_top_q    <= add_dist_q[DistSumW-1:2*ThirdDistW];
    end
    if (low_valid_q) begin
      mid_length_q <= low_length_q;
      mid_low_q    <= low_dist_q;
      mid_dist_q   <= mid_sum[ThirdDistW-1:0];
      mid_carry_q  <= mid_sum[ThirdDistW];
      mid_top_q    <= low_top_q;
    end
  end

  // Exact header bits at every point
  logic               exact_valid;
  logic [  PassW-1:0] exact_index;
  logic [HeaderW-1:0] exact_bits;
  logic               exact_busy;
  logic [HeaderW-1:0] exact_point [2**PointW];

  fj_rate_exact u_exact (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_take   (take && !item.block_end),
      .pass_length (item.length),
      .zero_planes (item.zero_planes),
      .band_levels (item.block.tree_levels),
      .layer_passes(item.layer_passes),
      .layers_m1   (layers_m1),
      .block_done  (state_q == H_DRAIN),
      .point_valid (exact_valid),
      .point_index (exact_index),
      .point_bits  (exact_bits),
      .busy        (exact_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == H_DRAIN) exact_point[0] <= '0;
    else if (exact_valid) exact_point[PointW'(exact_index)+1'b1] <= exact_bits;
  end


  // Test pipeline tags
  logic                                test_valid_q   [TestDepth];
  logic        [     PointW-1:0]       test_point_q   [TestDepth];
  logic        [     PointW-1:0]       test_sp_q      [TestDepth];
  logic                                greater_equal;
  logic        [  SameDepth-1:0]       same_js_pipe_q;
  logic        [  SameDepth-1:0]       same_ts_pipe_q;
  logic                                pop;
  logic                                issue;
  logic                                issue_test;
  logic                                tests_idle;

  // Test stage 1: points, stage 2: differences piece by piece
  logic        [     PointW-1:0]       s_index;
  logic        [     PointW-1:0]       t_index;
  logic        [    LenSumW-1:0]       ls_q;
  logic        [    LenSumW-1:0]       lt_q;
  logic        [    LenSumW-1:0]       lj_q;
  logic signed [   DistSumW-1:0]       ds_q;
  logic signed [   DistSumW-1:0]       dt_q;
  logic signed [   DistSumW-1:0]       dj_q;
  logic signed [CrossPieces-1:0][16:0] dj_diff_q;
  logic signed [CrossPieces-1:0][16:0] dt_diff_q;
  logic        [    LenSumW-1:0]       lj_diff_q;
  logic        [    LenSumW-1:0]       lt_diff_q;

  assign pop = test_valid_q[TestDepth-1] &&
      (same_js_pipe_q[SameDepth-1] || (!same_ts_pipe_q[SameDepth-1] && greater_equal));
  assign issue = (state_q == H_ACCUM || state_q == H_RESOLVE) && !pop && PassW'(next_q) <= count_q;
  assign issue_test = issue && sp_q != '0;

  always_comb begin
    tests_idle = 1'b1;
    for (int unsigned k = 0; k < TestDepth; k++) begin
      if (test_valid_q[k]) tests_idle = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < TestDepth; k++) test_valid_q[k] <= 1'b0;
    end else if (pop) begin
      for (int unsigned k = 0; k < TestDepth; k++) test_valid_q[k] <= 1'b0;
    end else begin
      test_valid_q[0] <= issue_test;
      for (int unsigned k = 1; k < TestDepth; k++) test_valid_q[k] <= test_valid_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    test_point_q[0] <= next_q;
    test_sp_q[0]    <= sp_q;
    for (int unsigned k = 1; k < TestDepth; k++) begin
      test_point_q[k] <= test_point_q[k-1];
      test_sp_q[k]    <= test_sp_q[k-1];
    end
    same_js_pipe_q <= {same_js_pipe_q[SameDepth-2:0], lj_q == ls_q};
    same_ts_pipe_q <= {same_ts_pipe_q[SameDepth-2:0], lt_q == ls_q};
  end

  assign s_index = stack[sp_q-1'b1];
  assign t_index = stack[sp_q];

  always_ff @(posedge clk) begin
    ls_q <= length_point[s_index];
    lt_q <= length_point[t_index];
    lj_q <= length_point[next_q];
    ds_q <= dist_point[s_index];
    dt_q <= dist_point[t_index];
    dj_q <= dist_point[next_q];
  end

  // The differences stay in pieces, each its own signed number, so no carry
  // crosses a piece
  for (genvar i = 0; i < CrossPieces; i++) begin : g_pieces
    if (i == CrossPieces - 1) begin : g_top
      always_ff @(posedge clk) begin
        dj_diff_q[i] <= 17'($signed(dj_q[DistSumW-1:16*i])) - 17'($signed(ds_q[DistSumW-1:16*i]));
        dt_diff_q[i] <= 17'($signed(dt_q[DistSumW-1:16*i])) - 17'($signed(ds_q[DistSumW-1:16*i]));
      end
    end else begin : g_low
      always_ff @(posedge clk) begin
        dj_diff_q[i] <= $signed({1'b0, dj_q[16*i+:16]}) - $signed({1'b0, ds_q[16*i+:16]});
        dt_diff_q[i] <= $signed({1'b0, dt_q[16*i+:16]}) - $signed({1'b0, ds_q[16*i+:16]});
      end
    end
  end

  always_ff @(posedge clk) begin
    lj_diff_q <= lj_q - ls_q;
    lt_diff_q <= lt_q - ls_q;
  end

  fj_rate_cross u_cross (
      .clk          (clk),
      .dj           (dj_diff_q),
      .dt           (dt_diff_q),
      .lj           (lj_diff_q),
      .lt           (lt_diff_q),
      .greater_equal(greater_equal)
  );

  // Walk
  logic        [   PointW-1:0] walk_index_q;
  logic                        walk_gap_q;
  logic                        walk_step;
  logic                        walk_end;
  logic        [WalkDepth-1:0] walk_valid_q;
  logic        [WalkDepth-1:0] walk_has_q;
  logic        [WalkDepth-1:0] walk_first_group_q;
  logic        [WalkDepth-1:0] walk_final_q;
  logic        [    PassW-1:0] passes_q;
  logic        [  LenSumW-1:0] length_q;
  logic        [    PassW-1:0] walk_first_q       [WalkDepth];
  logic        [    PassW-1:0] walk_end_q         [WalkDepth];
  logic        [  LenSumW-1:0] walk_la_q;
  logic        [  LenSumW-1:0] walk_le_q;
  logic signed [ DistSumW-1:0] walk_da_q;
  logic signed [ DistSumW-1:0] walk_de_q;
  logic        [          4:0] width;
  logic        [          4:0] width_q;

  assign walk_end  = walk_index_q >= sp_q;
  assign walk_step = state_q == H_WALK && !(hist_mode && walk_gap_q);
  assign walk_done = walk_step && walk_end;

  always_comb begin
    width = 5'd3;
    for (int unsigned k = 3; k < PassLengthW; k++) begin
      if (length_or_q[k]) width = 5'(k + 1);
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= H_ACCUM;
      walk_index_q <= '0;
      walk_gap_q   <= 1'b0;
    end else begin
      case (state_q)
        H_ACCUM: if (take && item.block_end) state_q <= H_RESOLVE;
        H_RESOLVE: begin
          if (!add_valid_q && !low_valid_q && !mid_valid_q && !exact_busy && PassW'(next_q) > count_q &&
              tests_idle && !issue && walk_allow) begin
            state_q      <= H_WALK;
            walk_index_q <= PointW'(1);
            walk_gap_q   <= 1'b0;
          end
        end
        H_WALK: begin
          walk_gap_q <= !walk_gap_q;
          if (walk_step) begin
            if (!walk_end) walk_index_q <= walk_index_q + 1'b1;
            else state_q <= H_DRAIN;
          end
        end
        H_DRAIN: if (walk_valid_q == '0) state_q <= H_ACCUM;
        default: state_q <= H_ACCUM;
      endcase
    end
  end

  // Block state
  always_ff @(posedge clk) begin
    if (!rst_n || state_q == H_DRAIN) begin
      count_q         <= '0;
      length_run_q    <= '0;
      dist_low_run_q  <= '0;
      dist_mid_run_q  <= '0;
      dist_top_run_q  <= '0;
      length_or_q     <= '0;
      sp_q            <= '0;
      next_q          <= PointW'(1);
      length_point[0] <= '0;
      dist_point[0]   <= '0;
      stack[0]        <= '0;
    end else begin
      if (add_valid_q) begin
        length_run_q   <= length_run_q + LenSumW'(add_length_q);
        dist_low_run_q <= low_sum[ThirdDistW-1:0];
        length_or_q    <= length_or_q | add_length_q;
      end
      if (low_valid_q) dist_mid_run_q <= mid_sum[ThirdDistW-1:0];
      if (mid_valid_q) begin
        count_q                             <= count_q + 1'b1;
        dist_top_run_q                      <= top_sum;
        length_point[PointW'(count_q)+1'b1] <= mid_length_q;
        dist_point[PointW'(count_q)+1'b1]   <= {top_sum, mid_dist_q, mid_low_q};
      end
      if (pop) begin
        sp_q   <= test_sp_q[TestDepth-1] - 1'b1;
        next_q <= test_point_q[TestDepth-1];
      end else if (issue) begin
        sp_q             <= sp_q + 1'b1;
        next_q           <= next_q + 1'b1;
        stack[sp_q+1'b1] <= next_q;
      end
    end
  end

  // Block info
  logic signed [WeightW-1:0] weight_q;

  always_ff @(posedge clk) begin
    if (take && item.block_end) begin
      info     <= item;
      weight_q <= item_weight;
    end
  end

  // Totals of the block, kept past the reset of the block state
  always_ff @(posedge clk) begin
    if (state_q == H_RESOLVE) begin
      passes_q <= count_q;
      length_q <= length_run_q;
      width_q  <= width;
    end
  end

  assign info_passes = passes_q;
  assign info_length = length_q;

  // Walk stage 1: the group's end points
  logic [ PointW-1:0] walk_a;
  logic [ PointW-1:0] walk_e;
  logic [HeaderW-1:0] walk_xa_q;
  logic [HeaderW-1:0] walk_xe_q;

  assign walk_a = stack[walk_index_q-1'b1];
  assign walk_e = stack[walk_index_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= {walk_valid_q[WalkDepth-2:0], walk_step};
    end
  end

  always_ff @(posedge clk) begin
    walk_has_q         <= {walk_has_q[WalkDepth-2:0], sp_q != '0};
    walk_first_group_q <= {walk_first_group_q[WalkDepth-2:0], walk_index_q == PointW'(1)};
    walk_final_q       <= {walk_final_q[WalkDepth-2:0], walk_end};
    walk_first_q[0]    <= PassW'(walk_a);
    walk_end_q[0]      <= PassW'(walk_e);
    for (int unsigned k = 1; k < WalkDepth; k++) begin
      walk_first_q[k] <= walk_first_q[k-1];
      walk_end_q[k]   <= walk_end_q[k-1];
    end
    walk_la_q <= length_point[walk_a];
    walk_le_q <= length_point[walk_e];
    walk_da_q <= dist_point[walk_a];
    walk_de_q <= dist_point[walk_e];
    walk_xa_q <= exact_point[walk_a];
    walk_xe_q <= exact_point[walk_e];
  end

  // Walk stage 2: the gain and the length in pieces, and the header bits.
  // Each piece of the gain is taken both with and without a borrow from the
  // piece below, so that stage 3 only selects. The borrows are resolved a
  // stage later, rather than by a select in this stage, because synthesis
  // folds such a select back into one long subtract.
  localparam int unsigned GainPieces = 4;
  localparam int unsigned GainPieceW = 16;
  localparam int unsigned GainTopW = DistSumW - GainPieceW * (GainPieces - 1) + 1;
  localparam int unsigned SpentLowW = 13;
  localparam int unsigned SpentHighW = LenSumW - SpentLowW;

  logic [GainPieces-2:0][GainPieceW-1:0] gain_piece_q;
  logic [GainPieces-2:0][GainPieceW-1:0] gain_piece_less_q;
  logic [GainPieces-2:0]                 gain_borrow_q;
  logic [GainPieces-2:0]                 gain_borrow_less_q;
  logic [  GainTopW-1:0]                 gain_top_piece_q;
  logic [  GainTopW-1:0]                 gain_top_piece_less_q;
  logic [ SpentLowW-1:0]                 spent_low_q;
  logic                                  spent_borrow_q;
  logic [SpentHighW-1:0]                 spent_end_high_q;
  logic [SpentHighW-1:0]                 spent_start_high_q;
  logic [   HeaderW-1:0]                 header_q;
  logic [   HeaderW-1:0]                 exact_q;
  logic [   HeaderW-1:0]                 first_units;

  assign first_units = HeaderW'(width_q) - HeaderW'(2) + HeaderW'(info.zero_planes) +
      HeaderW'(info.block.tree_levels) + HeaderW'(17) * HeaderW'(layers_m1);

  for (genvar i = 0; i < GainPieces - 1; i++) begin : g_gain_pieces
    logic [GainPieceW-1:0] end_piece;
    logic [GainPieceW-1:0] start_piece;

    assign end_piece   = walk_de_q[GainPieceW*i+:GainPieceW];
    assign start_piece = walk_da_q[GainPieceW*i+:GainPieceW];

    always_ff @(posedge clk) begin
      {gain_borrow_q[i], gain_piece_q[i]} <= {1'b0, end_piece} - {1'b0, start_piece};
      {gain_borrow_less_q[i], gain_piece_less_q[i]} <= {1'b0, end_piece} - {1'b0, start_piece} -
          (GainPieceW + 1)'(1);
    end
  end

  // The top piece is signed and one bit wider, so it holds the sign of the gain
  logic signed [GainTopW-1:0] end_top;
  logic signed [GainTopW-1:0] start_top;

  assign end_top   = GainTopW'($signed(walk_de_q[DistSumW-1:GainPieceW*(GainPieces-1)]));
  assign start_top = GainTopW'($signed(walk_da_q[DistSumW-1:GainPieceW*(GainPieces-1)]));

  always_ff @(posedge clk) begin
    gain_top_piece_q <= end_top - start_top;
    gain_top_piece_less_q <= end_top - start_top - GainTopW'(1);
    {spent_borrow_q, spent_low_q} <= {1'b0, walk_le_q[SpentLowW-1:0]} -
        {1'b0, walk_la_q[SpentLowW-1:0]};
    spent_end_high_q <= walk_le_q[LenSumW-1:SpentLowW];
    spent_start_high_q <= walk_la_q[LenSumW-1:SpentLowW];
    exact_q <= walk_xe_q - walk_xa_q;
    header_q       <= HeaderW'(walk_end_q[0] - walk_first_q[0]) * HeaderW'(width_q) +
        HeaderW'(codeword_bits(
        walk_end_q[0]
    )) - HeaderW'(codeword_bits(
        walk_first_q[0]
    )) + (walk_first_q[0] == '0 ? first_units : '0);
  end

  // Walk stage 3: the gain's pieces picked by their borrows, the high part
  // of the length, and the low part of the cost (seven bytes of length and
  // the header bits, in units)
  localparam int unsigned CostPartW = 13;

  logic signed [   HalfDistW:0] gain_high_q;
  logic        [ HalfDistW-1:0] gain_low_part_q;
  logic        [ CostPartW-1:0] spent_inverse;
  logic        [ CostPartW+1:0] cost_low;
  logic        [ CostPartW-1:0] cost_low_q;
  logic        [           1:0] cost_carry_q;
  logic        [   LenSumW-1:0] spent_part_q;
  logic        [    DistSumW:0] gain_picked;
  logic        [GainPieces-1:0] gain_borrow_in;

  assign gain_borrow_in[0] = 1'b0;

  for (genvar i = 0; i < GainPieces - 1; i++) begin : g_gain_picks
    assign gain_picked[GainPieceW*i+:GainPieceW] = gain_borrow_in[i] ? gain_piece_less_q[i] : gain_piece_q[i];
    assign gain_borrow_in[i+1] = gain_borrow_in[i] ? gain_borrow_less_q[i] : gain_borrow_q[i];
  end

  assign gain_picked[DistSumW:GainPieceW*(GainPieces-1)] = gain_borrow_in[GainPieces-1] ?
      gain_top_piece_less_q : gain_top_piece_q;


  // The bound less the exact header bits of the group, carried beside the
  // cost to the group register
  localparam int unsigned RefundDepth = WalkDepth - 3;
  logic signed [RefundW-1:0] refund_q[RefundDepth];

  // Seven times the length is eight times it plus its inverse plus one
  assign spent_inverse = ~spent_low_q[CostPartW-1:0];
  assign cost_low = (CostPartW + 2)'({spent_low_q[CostPartW-4:0], 3'b000}) +
      (CostPartW + 2)'(spent_inverse) + (CostPartW + 2)'(header_q) + 1'b1;

  always_ff @(posedge clk) begin
    gain_high_q <= $signed(gain_picked[DistSumW:HalfDistW]);
    gain_low_part_q <= gain_picked[HalfDistW-1:0];
    cost_low_q <= cost_low[CostPartW-1:0];
    cost_carry_q <= cost_low[CostPartW+1:CostPartW];
    spent_part_q <= {
      spent_end_high_q - spent_start_high_q - SpentHighW'(spent_borrow_q), spent_low_q
    };
    refund_q[0] <= $signed({1'b0, header_q}) - $signed({1'b0, exact_q});
    for (int unsigned k = 1; k < RefundDepth; k++) refund_q[k] <= refund_q[k-1];
  end

  // Walk stage 4: top bits of the gain and the length, and the high part of
  // the cost
  logic [   DistSumW:0] gain;
  logic [          5:0] gain_top;
  logic [          4:0] spent_top;
  logic [  LenSumW-1:0] spent_floor;
  logic                 gain_positive;
  logic [ DistSumW-1:0] gain_q;
  logic [  LenSumW-1:0] spent_floor_q;
  logic [          5:0] gain_top_q;
  logic [          4:0] spent_top_q;
  logic [          5:0] gain_right_q;
  logic [          5:0] gain_left_q;
  logic [          4:0] spent_right_q;
  logic [          4:0] spent_left_q;
  logic                 gain_positive_q;
  logic [CostPartW-1:0] cost_high;
  logic [    CostW-1:0] cost_q;

  assign gain          = {gain_high_q, gain_low_part_q};
  assign gain_positive = !gain_high_q[HalfDistW] && gain != '0;
  assign spent_floor   = spent_part_q == '0 ? LenSumW'(1) : spent_part_q;

  always_comb begin
    gain_top = '0;
    for (int unsigned k = 0; k < DistSumW; k++) begin
      if (gain[k]) gain_top = 6'(k);
    end
    spent_top = '0;
    for (int unsigned k = 0; k < LenSumW; k++) begin
      if (spent_floor[k]) spent_top = 5'(k);
    end
  end

  assign cost_high = CostPartW'(spent_part_q[LenSumW-1:CostPartW-3]) +
      ~CostPartW'(spent_part_q[LenSumW-1:CostPartW]) + CostPartW'(cost_carry_q);

  always_ff @(posedge clk) begin
    gain_q          <= gain[DistSumW-1:0];
    spent_floor_q   <= spent_floor;
    gain_top_q      <= gain_top;
    spent_top_q     <= spent_top;
    gain_right_q    <= gain_top >= 6'd5 ? gain_top - 6'd5 : '0;
    gain_left_q     <= gain_top >= 6'd5 ? '0 : 6'd5 - gain_top;
    spent_right_q   <= spent_top >= 5'd5 ? spent_top - 5'd5 : '0;
    spent_left_q    <= spent_top >= 5'd5 ? '0 : 5'd5 - spent_top;
    gain_positive_q <= gain_positive;
    cost_q          <= CostW'({cost_high, cost_low_q});
  end

  // Walk stage 5: mantissas of the gain and the length
  logic [      4:0] gain_mantissa;
  logic [      4:0] spent_mantissa;
  logic [      5:0] gain_top_part_q;
  logic [      4:0] gain_mantissa_q;
  logic [      4:0] spent_top_part_q;
  logic [      4:0] spent_mantissa_q;
  logic             gain_positive_part_q;
  logic [CostW-1:0] cost_part_q;

  // One of the two shifts is zero
  assign gain_mantissa  = 5'((gain_q >> gain_right_q) << gain_left_q);
  assign spent_mantissa = 5'((spent_floor_q >> spent_right_q) << spent_left_q);

  always_ff @(posedge clk) begin
    gain_top_part_q      <= gain_top_q;
    gain_mantissa_q      <= gain_mantissa;
    spent_top_part_q     <= spent_top_q;
    spent_mantissa_q     <= spent_mantissa;
    gain_positive_part_q <= gain_positive_q;
    cost_part_q          <= cost_q;
  end

  // Walk stage 6: slope in the log2 domain; the table entry is below 256, so
  // L(x) is the top bit position and the entry side by side
  logic signed [SlopeW-1:0] slope;
  logic signed [SlopeW-1:0] slope_q;
  logic                     positive_last_q;
  logic        [ CostW-1:0] cost_last_q;

  assign slope = gain_positive_part_q ? $signed(
      {2'b00, gain_top_part_q, log2_table(gain_mantissa_q)}
  ) - $signed(
      {3'b000, spent_top_part_q, log2_table(spent_mantissa_q)}
  ) : LowestSlope;

  always_ff @(posedge clk) begin
    slope_q         <= slope;
    positive_last_q <= gain_positive_part_q;
    cost_last_q     <= cost_part_q;
  end

  // Walk stage 7: the subband weight, held within the slope range, which
  // keeps the lowest slope for a gain below 1
  logic signed [  SlopeW:0] weighted;
  logic signed [SlopeW-1:0] weighted_q;
  logic        [ CostW-1:0] cost_weighted_q;

  assign weighted = (SlopeW + 1)'(slope_q) + (SlopeW + 1)'(weight_q);

  always_ff @(posedge clk) begin
    if (!positive_last_q) weighted_q <= LowestSlope;
    else if (weighted > (SlopeW + 1)'(HighestSlope)) weighted_q <= HighestSlope;
    else if (weighted < -(SlopeW + 1)'(HighestSlope)) weighted_q <= -HighestSlope;
    else weighted_q <= SlopeW'(weighted);
    cost_weighted_q <= cost_last_q;
  end

  // Walk stage 8: the bin, never above the bin of the block's previous group
  logic [BinW-1:0] bin;
  logic [BinW-1:0] bin_q;

  assign bin = {~weighted_q[SlopeW-1], weighted_q[SlopeW-2:SlopeBinShift]};

  always_ff @(posedge clk) begin
    if (walk_valid_q[WalkDepth-2]) begin
      bin_q <= walk_first_group_q[WalkDepth-2] || bin < bin_q ? bin : bin_q;
    end
    group.first_pass <= walk_first_q[WalkDepth-2];
    group.end_pass   <= walk_end_q[WalkDepth-2];
    group.cost       <= cost_weighted_q;
    group.refund     <= refund_q[RefundDepth-1];
  end

  assign group.bin   = bin_q;
  assign group_valid = walk_valid_q[WalkDepth-1];
  assign group_has   = walk_has_q[WalkDepth-1];
  assign group_final = walk_final_q[WalkDepth-1];

endmodule
