// Cost histogram over the slope bins and the search for the cut bin. Bins
// are kept in groups of BinLanes, the group totals in registers and the bins
// of a group in one RAM word. A valid bit per group clears the histogram at
// frame start, so a word whose bit is clear reads as zero. The search adds
// the group totals from the top until the sum passes the allotment, then
// reads that group's word and finds the bin in it with a prefix sum of fixed
// depth over its lanes.
module fj_rate_hist
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame start
    input logic clear,

    // Cost of one group, at most every other cycle
    input logic             add_valid,
    input logic [ BinW-1:0] add_bin,
    input logic [CostW-1:0] add_cost,

    // Cut search
    input  logic                     search,
    input  logic signed [AllotW-1:0] allotment,
    output logic                     found,
    output logic        [  BinW-1:0] cut_bin,
    output logic        [ CostW-1:0] above
);

  localparam int unsigned WordW = BinLanes * CostW;
  localparam int unsigned LaneSteps = BinLaneW;
  localparam logic [1:0] PhaseSelect = 2'd0;
  localparam logic [1:0] PhaseLow = 2'd1;
  localparam logic [1:0] PhaseHigh = 2'd2;
  localparam int unsigned LowW = CostW / 2;
  localparam int unsigned HighW = CostW - LowW;
  localparam int unsigned ThirdW = 14;
  localparam int unsigned TopLsb = 2 * ThirdW;

  typedef enum logic [3:0] {
    S_IDLE,
    S_GROUPS,
    S_READ,
    S_PREFIX,
    S_LANE,
    S_PICK,
    S_SUM,
    S_SUM_MIDDLE,
    S_SUM_TOP,
    S_FOUND
  } search_state_e;

  search_state_e state_q;

  // Group totals in three parts, and the valid bit of every word
  localparam int unsigned TopW = CostW - TopLsb;

  logic        [      ThirdW-1:0] total_low_q        [NumBinGroups];
  logic        [      ThirdW-1:0] total_middle_q     [NumBinGroups];
  logic        [        TopW-1:0] total_top_q        [NumBinGroups];
  logic        [NumBinGroups-1:0] word_valid_q;
  logic                           clear_q;

  // Read-modify-write of one bin
  logic                           ram_read;
  logic        [   BinGroupW-1:0] ram_read_addr;
  logic        [       WordW-1:0] ram_rdata;
  logic                           modify_q;
  logic        [        BinW-1:0] modify_bin_q;
  logic        [    BinLanes-1:0] modify_lane_q;
  logic        [       CostW-1:0] modify_cost_q;
  logic                           bypass;
  logic        [       WordW-1:0] old_word;
  logic        [       CostW-1:0] old_lane;
  logic                           write_q;
  logic        [        BinW-1:0] write_bin_q;
  logic        [       HighW-1:0] write_cost_q;
  logic        [       WordW-1:0] write_word_q;
  logic        [        LowW-1:0] write_low_q;
  logic                           write_carry_q;
  logic        [       HighW-1:0] write_high_q;
  logic        [       CostW-1:0] new_lane;
  logic        [       WordW-1:0] new_word;
  logic                           written_q;
  logic        [   BinGroupW-1:0] written_group_q;

  // Search
  logic        [   BinGroupW-1:0] group_q;
  logic        [       CostW-1:0] sum_q;
  logic        [       CostW-1:0] sum_before_q;
  logic        [   BinGroupW-1:0] group_before_q;
  logic                           sum_step_q;
  logic                           group_hit;
  logic        [   BinGroupW-1:0] cut_group_q;
  logic        [       CostW-1:0] above_group_q;
  logic        [       CostW-1:0] lane_q             [    BinLanes];
  logic        [       CostW-1:0] partner_q          [    BinLanes];
  logic        [             2:0] prefix_step_q;
  logic        [             1:0] prefix_phase_q;
  logic        [    BinLanes-1:0] prefix_carry_q;
  logic signed [      AllotW-1:0] remaining_q;
  logic                           remaining_borrow_q;
  logic                           remaining_top_q;
  logic        [    BinLanes-1:0] lane_greater_q;
  logic        [    BinLaneW-1:0] lane_hit;
  logic        [       CostW-1:0] lane_above;
  logic        [    BinLaneW-1:0] lane_hit_q;
  logic        [       CostW-1:0] lane_above_q;
  logic                           above_carry_q;
  logic                           read_pending_q;
  logic        [        ThirdW:0] remaining_middle;
  logic        [        ThirdW:0] above_middle;

  // Updates
  // A bin update reads its word, registers the old word and the low half of
  // the lane sum, and writes the word back with the high half one cycle
  // later. The write lands in the cycle of the next update's read, so that
  // read takes the written word from the registers when it is of the same
  // group.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      modify_q  <= 1'b0;
      write_q   <= 1'b0;
      written_q <= 1'b0;
    end else begin
      modify_q  <= add_valid;
      write_q   <= modify_q;
      written_q <= write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      modify_bin_q  <= add_bin;
      modify_lane_q <= BinLanes'(1) << add_bin[BinLaneW-1:0];
      modify_cost_q <= add_cost;
    end
  end

  // The clear is registered, which keeps the frame sequence's decode off
  // the wide fan-out. No add is in flight within a cycle of a clear.
  always_ff @(posedge clk) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_q) begin
      word_valid_q <= '0;
    end else if (write_q) begin
      word_valid_q[write_bin_q[BinW-1:BinLaneW]] <= 1'b1;
    end
  end

  // Group totals follow the word's update, one part a stage, each with the
  // carry of the part below. A later add of the same group reads each part
  // two cycles after it was written.
  logic [TopLsb-ThirdW-1:0] total_middle_cost_q;
  logic [         TopW-1:0] total_top_cost_q;
  logic                     total_low_carry_q;
  logic                     total_middle_carry_q;
  logic [         ThirdW:0] total_low_sum;
  logic [         ThirdW:0] total_middle_sum;

  assign total_low_sum = (ThirdW + 1)'(total_low_q[modify_bin_q[BinW-1:BinLaneW]]) +
      (ThirdW + 1)'(modify_cost_q[ThirdW-1:0]);
  assign total_middle_sum = (ThirdW + 1)'(total_middle_q[write_bin_q[BinW-1:BinLaneW]]) +
      (ThirdW + 1)'(total_middle_cost_q) + (ThirdW + 1)'(total_low_carry_q);

  always_ff @(posedge clk) begin
    if (modify_q) begin
      total_low_carry_q   <= total_low_sum[ThirdW];
      total_middle_cost_q <= modify_cost_q[TopLsb-1:ThirdW];
      total_top_cost_q    <= modify_cost_q[CostW-1:TopLsb];
    end
    if (write_q) total_middle_carry_q <= total_middle_sum[ThirdW];
  end

  always_ff @(posedge clk) begin
    if (clear_q) begin
      for (int unsigned g = 0; g < NumBinGroups; g++) begin
        total_low_q[g]    <= '0;
        total_middle_q[g] <= '0;
        total_top_q[g]    <= '0;
      end
    end else begin
      if (modify_q) total_low_q[modify_bin_q[BinW-1:BinLaneW]] <= total_low_sum[ThirdW-1:0];
      if (write_q) total_middle_q[write_bin_q[BinW-1:BinLaneW]] <= total_middle_sum[ThirdW-1:0];
      if (written_q) begin
        total_top_q[written_group_q] <= total_top_q[written_group_q] + total_top_cost_q +
            TopW'(total_middle_carry_q);
      end
    end
  end

  // Old word and lane
  assign bypass = written_q && written_group_q == modify_bin_q[BinW-1:BinLaneW];

  always_comb begin
    if (bypass) begin
      old_word = write_word_q;
      old_word[write_bin_q[BinLaneW-1:0]*CostW+:CostW] = {write_high_q, write_low_q};
    end else begin
      old_word = word_valid_q[modify_bin_q[BinW-1:BinLaneW]] ? ram_rdata : '0;
    end
  end

  // The lane is picked by a one-hot copy of the bin's low bits, which keeps
  // the select's fan-out off the add that follows
  always_comb begin
    old_lane = '0;
    for (int unsigned k = 0; k < BinLanes; k++) begin
      if (modify_lane_q[k]) old_lane = old_lane | old_word[k*CostW+:CostW];
    end
  end

  // Low half of the lane sum
  always_ff @(posedge clk) begin
    if (modify_q) begin
      write_bin_q <= modify_bin_q;
      write_cost_q <= modify_cost_q[CostW-1:LowW];
      write_word_q <= old_word;
      {write_carry_q, write_low_q} <= (LowW + 1)'(old_lane[LowW-1:0]) + (LowW + 1)'(modify_cost_q[LowW-1:0]);
      write_high_q <= old_lane[CostW-1:LowW];
    end else if (write_q) begin
      write_high_q <= new_lane[CostW-1:LowW];
    end
  end

  // High half and write-back
  assign new_lane = {write_high_q + write_cost_q + HighW'(write_carry_q), write_low_q};

  always_comb begin
    new_word = write_word_q;
    new_word[write_bin_q[BinLaneW-1:0]*CostW+:CostW] = new_lane;
  end

  always_ff @(posedge clk) begin
    if (write_q) written_group_q <= write_bin_q[BinW-1:BinLaneW];
  end

  assign ram_read      = add_valid || state_q == S_READ;
  assign ram_read_addr = add_valid ? add_bin[BinW-1:BinLaneW] : cut_group_q;

  fj_ram_1r1w #(
      .DEPTH(NumBinGroups),
      .WIDTH(WordW)
  ) u_bins (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (ram_read),
      .read_addr (ram_read_addr),
      .read_data (ram_rdata),
      .write_en  (write_q),
      .write_addr(write_bin_q[BinW-1:BinLaneW]),
      .write_data(new_word)
  );

  // Group walk from the top; the comparison of a sum runs a cycle after its add
  assign group_hit = sum_step_q && $signed({1'b0, sum_q}) > allotment;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= S_IDLE;
      sum_step_q      <= 1'b0;
      read_pending_q  <= 1'b0;
      remaining_top_q <= 1'b0;
    end else begin
      read_pending_q  <= state_q == S_READ;
      remaining_top_q <= read_pending_q;
      case (state_q)
        S_IDLE: begin
          if (search) begin
            state_q    <= S_GROUPS;
            sum_step_q <= 1'b0;
          end
        end
        S_GROUPS: begin
          sum_step_q <= 1'b1;
          if (group_hit) begin
            state_q    <= S_READ;
            sum_step_q <= 1'b0;
          end
        end
        S_READ:       state_q <= S_PREFIX;
        S_PREFIX:     if (!read_pending_q && prefix_step_q == 3'(LaneSteps)) state_q <= S_LANE;
        S_LANE:       state_q <= S_PICK;
        S_PICK:       state_q <= S_SUM;
        S_SUM:        state_q <= S_SUM_MIDDLE;
        S_SUM_MIDDLE: state_q <= S_SUM_TOP;
        S_SUM_TOP:    state_q <= S_FOUND;
        S_FOUND:      state_q <= S_IDLE;
        default:      state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_IDLE) begin
      group_q      <= '1;
      sum_q        <= '0;
      sum_before_q <= '0;
    end else if (state_q == S_GROUPS) begin
      group_q <= group_q - 1'b1;
      group_before_q <= group_q;
      sum_before_q <= sum_q;
      sum_q <= sum_q + {total_top_q[group_q], total_middle_q[group_q], total_low_q[group_q]};
      if (group_hit) begin
        cut_group_q   <= group_before_q;
        above_group_q <= sum_before_q;
      end
    end
  end

  // What is left of the allotment below the cut group, in three parts from
  // the read cycle on, each with the borrow of the one below. The prefix
  // sums take far longer, so it is ready before the lane compares.
  assign remaining_middle = (ThirdW + 1)'(allotment[TopLsb-1:ThirdW]) -
      (ThirdW + 1)'(above_group_q[TopLsb-1:ThirdW]) - (ThirdW + 1)'(remaining_borrow_q);

  always_ff @(posedge clk) begin
    if (state_q == S_READ) begin
      {remaining_borrow_q, remaining_q[ThirdW-1:0]} <= (ThirdW + 1)'(allotment[ThirdW-1:0]) -
          (ThirdW + 1)'(above_group_q[ThirdW-1:0]);
    end else if (read_pending_q) begin
      remaining_q[TopLsb-1:ThirdW] <= remaining_middle[ThirdW-1:0];
      remaining_borrow_q           <= remaining_middle[ThirdW];
    end else if (remaining_top_q) begin
      remaining_q[AllotW-1:TopLsb] <= allotment[AllotW-1:TopLsb] -
          (AllotW - TopLsb)'(above_group_q[CostW-1:TopLsb]) - (AllotW - TopLsb)'(remaining_borrow_q);
    end
  end

  // Suffix sums over the lanes of the cut group, one doubling step every
  // three cycles. The partner of each lane is picked first, so that the
  // step's wide select does not sit in front of an add. The low halves and
  // their carries follow, and the high halves last. A lane without a partner
  // adds zero.
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      for (int unsigned k = 0; k < BinLanes; k++) begin
        lane_q[k] <= word_valid_q[cut_group_q] ? ram_rdata[k*CostW+:CostW] : '0;
      end
      prefix_step_q  <= '0;
      prefix_phase_q <= PhaseSelect;
    end else if (state_q == S_PREFIX && prefix_step_q != 3'(LaneSteps)) begin
      for (int unsigned k = 0; k < BinLanes; k++) begin
        case (prefix_phase_q)
          PhaseSelect: begin
            partner_q[k] <= '0;
            for (int unsigned step = 0; step < LaneSteps; step++) begin
              if (k + (1 << step) < BinLanes) begin
                if (prefix_step_q == 3'(step)) partner_q[k] <= lane_q[k+(1<<step)];
              end
            end
          end
          PhaseLow: begin
            {prefix_carry_q[k], lane_q[k][LowW-1:0]} <= (LowW + 1)'(lane_q[k][LowW-1:0]) +
                (LowW + 1)'(partner_q[k][LowW-1:0]);
          end
          default: begin
            lane_q[k][CostW-1:LowW] <= lane_q[k][CostW-1:LowW] + partner_q[k][CostW-1:LowW] +
                HighW'(prefix_carry_q[k]);
          end
        endcase
      end
      if (prefix_phase_q == PhaseHigh) begin
        prefix_phase_q <= PhaseSelect;
        prefix_step_q  <= prefix_step_q + 1'b1;
      end else begin
        prefix_phase_q <= prefix_phase_q + 1'b1;
      end
    end
  end

  // The highest lane whose suffix passes what is left of the allotment: the
  // compares, then the pick, then the cost above the cut bin in three parts
  always_ff @(posedge clk) begin
    if (state_q == S_LANE) begin
      for (int unsigned k = 0; k < BinLanes; k++) begin
        lane_greater_q[k] <= $signed({1'b0, lane_q[k]}) > remaining_q;
      end
    end
  end

  always_comb begin
    lane_hit = '0;
    for (int unsigned k = 0; k < BinLanes; k++) begin
      if (lane_greater_q[k]) lane_hit = BinLaneW'(k);
    end
    lane_above = lane_hit == BinLaneW'(BinLanes - 1) ? '0 : lane_q[lane_hit+1'b1];
  end

  always_ff @(posedge clk) begin
    if (state_q == S_PICK) begin
      lane_hit_q   <= lane_hit;
      lane_above_q <= lane_above;
    end
    if (state_q == S_SUM) begin
      cut_bin <= {cut_group_q, lane_hit_q};
      {above_carry_q, above[ThirdW-1:0]} <= (ThirdW + 1)'(above_group_q[ThirdW-1:0]) +
          (ThirdW + 1)'(lane_above_q[ThirdW-1:0]);
    end
    if (state_q == S_SUM_MIDDLE) begin
      above[TopLsb-1:ThirdW] <= above_middle[ThirdW-1:0];
      above_carry_q          <= above_middle[ThirdW];
    end
    if (state_q == S_SUM_TOP) begin
      above[CostW-1:TopLsb] <= above_group_q[CostW-1:TopLsb] + lane_above_q[CostW-1:TopLsb] +
          (CostW - TopLsb)'(above_carry_q);
    end
  end

  assign above_middle = (ThirdW + 1)'(above_group_q[TopLsb-1:ThirdW]) +
      (ThirdW + 1)'(lane_above_q[TopLsb-1:ThirdW]) + (ThirdW + 1)'(above_carry_q);

  assign found = state_q == S_FOUND;

endmodule
