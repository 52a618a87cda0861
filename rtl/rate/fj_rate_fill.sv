// Fills of the cut bins, on the groups of a record read in frame order. The
// first fill keeps the groups above the cut bin and fills the cut bin while
// what is left lasts. On the read after the decision it sends the groups it
// leaves to the second histogram, except those of blocks it stopped in the
// cut bin. The last read replays the first fill, keeps the second
// histogram's groups above the second cut bin, fills the second cut bin at
// exact charges and refunds each block the bound less the exact cost of what
// it kept before that. Each fill is one stage, and the refunds are summed in
// a stage between them.
module fj_rate_fill
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame settings
    input logic                     active,
    input logic                     trimmed,
    input logic                     second_read,
    input logic                     load_first,
    input logic                     load_second,
    input logic                     restart,
    input logic signed [AllotW-1:0] allotment,
    input logic        [ CostW-1:0] start_cost,
    input logic        [ CostW-1:0] second_above,
    input logic        [  BinW-1:0] cut_bin,
    input logic        [  BinW-1:0] second_cut_bin,
    input logic                     second_all,

    // Groups in frame order
    input logic                    group_valid,
    input logic                    group_has,
    input logic                    group_final,
    input rate_group_t             group,
    input pass_item_t              info,
    input logic        [PassW-1:0] info_passes,

    // Groups the first fill leaves, for the second histogram
    output logic             hist_valid,
    output logic [ BinW-1:0] hist_bin,
    output logic [CostW-1:0] hist_cost,

    // Kept passes of each block, in the cycle of its final group
    output logic                     block_valid,
    output logic                     block_final,
    output pass_item_t               block_info,
    output logic        [ PassW-1:0] block_kept,
    output logic signed [AllotW-1:0] first_left,
    output logic signed [AllotW-1:0] kept_left
);

  localparam int unsigned HighW = AllotW - 32;
  localparam int unsigned ChargeW = 34;
  localparam int unsigned RefundSumW = RefundW + PassW;

  // What is left of a fill, as a high part and 32 low bits, so a charge
  // needs only a 32-bit add and the high part a step of one
  typedef struct packed {
    logic [HighW-1:0] high;
    logic [31:0]      low;
  } left_t;

  logic valid;

  assign valid = active && group_valid;

  function automatic logic [ChargeW-1:0] widen(input logic [RefundW-1:0] refund);
    widen = {{(ChargeW - RefundW) {refund[RefundW-1]}}, refund};
  endfunction

  // What is left covers a charge unless the low part borrows with no high part
  function automatic logic fits(input logic [HighW-1:0] high, input logic borrow);
    fits = !(borrow && high == '0);
  endfunction

  // First fill
  left_t             first_q;
  left_t             first_start_q;
  logic              first_borrow_q;
  logic  [PassW-1:0] first_kept_q;
  logic  [     32:0] first_low;
  logic  [     32:0] start_low;
  logic  [HighW-1:0] start_high;
  logic              above_cut;
  logic              in_cut;
  logic              first_fill;
  logic              first_taken;
  logic              stopped_q;
  logic              second_group;

  assign start_low = {1'b0, allotment[31:0]} - {1'b0, start_cost[31:0]};
  assign start_high = allotment[AllotW-1:32] - HighW'(start_cost[CostW-1:32]);

  assign first_low = {1'b0, first_q.low} - 33'(group.cost);
  assign above_cut = group_has && group.bin > cut_bin;
  assign in_cut = group_has && group.bin == cut_bin;
  assign first_fill = trimmed && in_cut && fits(
      first_q.high, first_low[32]
  ) && first_kept_q == group.first_pass;
  assign first_taken = !trimmed || above_cut || first_fill;

  // The start's borrow reaches the high part a cycle after the load, long
  // before the read that fills
  always_ff @(posedge clk) begin
    if (!rst_n) first_borrow_q <= 1'b0;
    else first_borrow_q <= load_first && start_low[32];
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      first_q       <= {start_high, start_low[31:0]};
      first_start_q <= {start_high, start_low[31:0]};
    end else if (first_borrow_q) begin
      first_q.high       <= first_q.high - 1'b1;
      first_start_q.high <= first_start_q.high - 1'b1;
    end else if (restart) begin
      first_q <= first_start_q;
    end else if (valid && first_fill) begin
      first_q.low <= first_low[31:0];
      if (first_low[32]) first_q.high <= first_q.high - 1'b1;
    end
  end

  // A block that the first fill stops on a skipped group of the cut bin
  // keeps its passes in the second fill, and its groups stay out of the
  // second histogram
  always_ff @(posedge clk) begin
    if (!rst_n || restart || load_first) stopped_q <= 1'b0;
    else if (valid) stopped_q <= !group_final && (stopped_q || (in_cut && !first_fill));
  end

  assign second_group = group_has && !first_taken && !in_cut && !stopped_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || load_first) first_kept_q <= '0;
    else if (valid)
      first_kept_q <= group_final ? '0 : (first_taken ? group.end_pass : first_kept_q);
  end

  assign first_left = $signed({first_q.high, first_q.low});

  // Untaken groups of the read after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) hist_valid <= 1'b0;
    else hist_valid <= !second_read && trimmed && valid && second_group;
    hist_bin  <= group.bin;
    hist_cost <= group.cost;
  end

  // Stage between the fills: the group's charge, which it pays in the
  // second cut bin, and whether the block keeps it before that bin
  logic                      a_valid_q;
  logic                      a_final_q;
  logic                      a_prefix_q;
  logic                      a_candidate_q;
  logic        [  PassW-1:0] a_first_q;
  logic        [  PassW-1:0] a_end_q;
  logic signed [RefundW-1:0] a_refund_q;
  logic        [ChargeW-1:0] a_charge_q;
  pass_item_t                a_info_q;
  logic        [  PassW-1:0] a_passes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) a_valid_q <= 1'b0;
    else a_valid_q <= valid;
    if (valid) begin
      a_final_q <= group_final;
      a_prefix_q <= (group_has && first_taken) ||
          (second_group && (second_all || group.bin > second_cut_bin));
      a_candidate_q <= second_group && !second_all && group.bin == second_cut_bin;
      a_first_q <= group.first_pass;
      a_end_q <= group.end_pass;
      a_refund_q <= group.refund;
      a_charge_q <= ChargeW'(group.cost) - widen(group.refund);
      a_info_q <= info;
      a_passes_q <= info_passes;
    end
  end

  // Refunds of the groups kept before the second cut bin, summed over the
  // block; the sum at the block's final group is never negative
  logic signed [RefundSumW-1:0] refund_sum_q;
  logic signed [RefundSumW-1:0] refund_next;
  logic                         b_valid_q;
  logic                         b_final_q;
  logic                         b_prefix_q;
  logic                         b_candidate_q;
  logic        [     PassW-1:0] b_first_q;
  logic        [     PassW-1:0] b_end_q;
  logic        [          31:0] b_charge_q;
  logic        [   ChargeW-1:0] b_charge_less_q;
  logic        [          31:0] b_refund_q;
  pass_item_t                   b_info_q;
  logic        [     PassW-1:0] b_passes_q;

  assign refund_next = refund_sum_q +
      (a_prefix_q ? {{(RefundSumW - RefundW) {a_refund_q[RefundW-1]}}, a_refund_q} : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) refund_sum_q <= '0;
    else if (a_valid_q) refund_sum_q <= a_final_q ? '0 : refund_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid_q <= 1'b0;
    else b_valid_q <= a_valid_q;
    if (a_valid_q) begin
      b_final_q <= a_final_q;
      b_prefix_q <= a_prefix_q;
      b_candidate_q <= a_candidate_q;
      b_first_q <= a_first_q;
      b_end_q <= a_end_q;
      b_charge_q <= a_charge_q[31:0];
      b_charge_less_q <= a_charge_q - {{(ChargeW - RefundSumW) {refund_sum_q[RefundSumW-1]}}, refund_sum_q};
      b_refund_q <= 32'(refund_next);
      b_info_q <= a_info_q;
      b_passes_q <= a_passes_q;
    end
  end

  // Second fill. A final group that the fill takes pays its charge less the
  // block's refund, and one it does not take gets the refund. Each case is
  // its own add on the low part, and the high part follows by one step.
  left_t               second_q;
  logic                second_borrow_q;
  logic  [  PassW-1:0] second_kept_q;
  logic  [       32:0] second_start_low;
  logic  [  HighW-1:0] second_start_high;
  logic  [       32:0] low_less_charge;
  logic  [ChargeW-1:0] low_less_net;
  logic  [       32:0] low_plus_refund;
  logic  [  HighW-1:0] high_more;
  logic  [  HighW-1:0] high_less;
  left_t               left_charged;
  left_t               left_netted;
  left_t               left_refunded;
  left_t               left_filled;
  left_t               left_kept;
  logic                second_fill;

  assign second_start_low = {1'b0, first_q.low} - {1'b0, second_above[31:0]};
  assign second_start_high = first_q.high - HighW'(second_above[CostW-1:32]);

  // A charge is below 2^32 and never negative, and so is a refund, so their
  // adds need 33 bits; the charge less the refund can be negative
  assign low_less_charge = {1'b0, second_q.low} - {1'b0, b_charge_q};
  assign low_less_net = ChargeW'(second_q.low) - b_charge_less_q;
  assign low_plus_refund = {1'b0, second_q.low} + {1'b0, b_refund_q};

  assign second_fill = second_read && b_candidate_q && second_kept_q == b_first_q && fits(
      second_q.high, low_less_charge[32]
  );

  // Each case forms its own high part beside its low add, from the high
  // part's steps, so only the pick of a case follows the fit test
  assign high_more = second_q.high + 1'b1;
  assign high_less = second_q.high - 1'b1;

  assign left_charged.low = low_less_charge[31:0];
  assign left_charged.high = low_less_charge[32] ? high_less : second_q.high;
  assign left_netted.low = low_less_net[31:0];
  assign left_netted.high = low_less_net[ChargeW-1] ? high_less :
      (low_less_net[32] ? high_more : second_q.high);
  assign left_refunded.low = low_plus_refund[31:0];
  assign left_refunded.high = low_plus_refund[32] ? high_more : second_q.high;

  // Both outcomes of the fit test are formed from the group's place in its
  // block alone, so the test picks between two
  assign left_filled = b_final_q ? left_netted : left_charged;
  assign left_kept = b_final_q ? left_refunded : second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) second_borrow_q <= 1'b0;
    else second_borrow_q <= load_second && second_start_low[32];
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      second_q <= '0;
    end else if (load_second) begin
      second_q <= {second_start_high, second_start_low[31:0]};
    end else if (second_borrow_q) begin
      second_q.high <= second_q.high - 1'b1;
    end else if (second_read && b_valid_q) begin
      second_q <= second_fill ? left_filled : left_kept;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) second_kept_q <= '0;
    else if (b_valid_q) second_kept_q <= b_final_q ? '0 : block_kept;
  end

  always_comb begin
    if (!trimmed) block_kept = b_passes_q;
    else if (b_prefix_q || second_fill) block_kept = b_end_q;
    else block_kept = second_kept_q;
  end

  assign block_valid = b_valid_q;
  assign block_final = b_final_q;
  assign block_info  = b_info_q;
  assign kept_left   = trimmed ? $signed({second_q.high, second_q.low}) : first_left;

endmodule
