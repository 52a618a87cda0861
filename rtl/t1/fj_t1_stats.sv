// Distortion reduction of every pass of a job, and the statistics beats that
// go out in lane order once the scan is over. Each sum is kept as two halves
// with the carry between them registered, so no add is longer than half the
// width. At a job's final token its pass fields go into the job's bank, and
// a cycle later its sums follow and restart, so the scan goes on into the next
// job while they wait for the MQ coder to take their job and go out.
module fj_t1_stats
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                              accumulate,
    input logic signed [NumPassSlots-1:0][ContributionW-1:0] contribution,

    input logic              begin_stats,
    input logic              begin_bank,
    input logic              has_top,
    input logic [PlaneW-1:0] top_plane,
    input logic [ PassW-1:0] first_index,
    input logic [ PassW-1:0] pass_count,

    // Banks whose job the MQ coder holds
    input logic [NumBanks-1:0] handed,

    output logic       stat_valid,
    output pass_stat_t stat,
    output logic       stat_last,
    input  logic       stat_ready,

    output logic [NumBanks-1:0] busy
);

  localparam int unsigned LowW = DistW / 2;
  localparam int unsigned HighW = DistW - LowW;

  logic        [        LowW-1:0] total_low      [  NumPassSlots];
  logic        [       HighW-1:0] total_high     [  NumPassSlots];
  logic        [NumPassSlots-1:0] total_carry;
  logic signed [       DistW-1:0] total          [  NumPassSlots];
  logic                           add;
  logic                           restart_q;
  logic                           restart_bank_q;
  logic signed [       DistW-1:0] held           [      NumBanks] [NumPassSlots];
  logic signed [       DistW-1:0] held_view      [1 << PassSlotW];
  logic        [       PassW-1:0] held_count     [      NumBanks];
  logic        [      PlaneW-1:0] held_top       [      NumBanks];
  logic        [       PassW-1:0] held_first     [      NumBanks];
  logic        [    NumBanks-1:0] held_has_top;
  logic        [    NumBanks-1:0] waiting;
  logic                           send_bank;
  logic                           sending;
  logic        [       PassW-1:0] lane;
  logic        [   PassSlotW-1:0] pass_slot;
  logic        [      PlaneW-1:0] plane_step;
  logic        [             1:0] pass_type;
  logic        [       PassW-1:0] pass_index;
  logic                           launch;
  logic                           issue;
  logic                           last_lane;
  pass_type_e                     type_label;

  // Accumulators. The final token carries no decision and adds nothing, so
  // the pending carries are all folded into the upper halves a cycle later,
  // when the sums are copied and restart from the next job's first addend.
  assign add = accumulate && !begin_stats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      restart_bank_q <= 1'b0;
      for (int s = 0; s < NumPassSlots; s++) begin
        total_low[s]   <= '0;
        total_high[s]  <= '0;
        total_carry[s] <= 1'b0;
      end
    end else begin
      restart_q <= begin_stats;
      if (begin_stats) restart_bank_q <= begin_bank;
      for (int s = 0; s < NumPassSlots; s++) begin
        logic [DistW-1:0] addend;
        logic [ LowW-1:0] low;
        logic [HighW-1:0] high;
        logic             carry;
        addend = add ? DistW'($signed(contribution[s])) : '0;
        low = restart_q ? '0 : total_low[s];
        high = restart_q ? '0 : total_high[s];
        carry = !restart_q && total_carry[s];
        {total_carry[s], total_low[s]} <= {1'b0, low} + {1'b0, addend[LowW-1:0]};
        total_high[s] <= high + addend[DistW-1:LowW] + HighW'(carry);
      end
    end
  end

  for (genvar s = 0; s < NumPassSlots; s++) begin : g_total
    assign total[s] = {total_high[s], total_low[s]};
  end

  // Each finished scan, and the read view of the bank going out. A bank can
  // launch in the cycle after its final token, but its first beat reads the
  // sums a cycle later, when they are in.
  always_ff @(posedge clk) begin
    if (begin_stats) begin
      held_count[begin_bank] <= pass_count;
      held_top[begin_bank] <= top_plane;
      held_first[begin_bank] <= first_index;
      held_has_top[begin_bank] <= has_top;
    end
    if (restart_q) held[restart_bank_q] <= total;
  end

  for (genvar s = 0; s < (1 << PassSlotW); s++) begin : g_view
    if (s < NumPassSlots) begin : g_slot
      assign held_view[s] = held[send_bank][s];
    end else begin : g_pad
      assign held_view[s] = '0;
    end
  end

  // Banks go out in job order, each once the MQ coder holds its job
  assign launch = !sending && !stat_valid && waiting[send_bank] && handed[send_bank];
  assign issue = sending && (!stat_valid || stat_ready);
  assign last_lane = lane == held_count[send_bank] - 1'b1;

  always_comb begin
    unique case (pass_type)
      2'(TypeSignificance): type_label = PASS_SIGNIFICANCE;
      2'(TypeRefinement): type_label = PASS_REFINEMENT;
      default: type_label = PASS_CLEANUP;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      send_bank <= 1'b0;
      sending <= 1'b0;
      lane <= '0;
      pass_slot <= '0;
      plane_step <= '0;
      pass_type <= '0;
      pass_index <= '0;
      stat_valid <= 1'b0;
      stat_last <= 1'b0;
    end else begin
      if (begin_stats) waiting[begin_bank] <= 1'b1;

      if (launch) begin
        sending <= held_count[send_bank] != '0;
        lane <= '0;
        pass_slot <= held_has_top[send_bank] ? PassSlotW'(TypeCleanup) :
            PassSlotW'(TypeSignificance);
        plane_step <= '0;
        pass_type <= held_has_top[send_bank] ? 2'(TypeCleanup) : 2'(TypeSignificance);
        pass_index <= held_first[send_bank];
        if (held_count[send_bank] == '0) begin
          waiting[send_bank] <= 1'b0;
          send_bank <= !send_bank;
        end
      end

      if (issue) begin
        stat_valid <= 1'b1;
        stat_last <= last_lane;
        lane <= lane + 1'b1;
        pass_slot <= pass_slot + 1'b1;
        pass_index <= pass_index + 1'b1;
        if (pass_type == 2'(TypeCleanup)) begin
          pass_type  <= 2'(TypeSignificance);
          plane_step <= plane_step + 1'b1;
        end else begin
          pass_type <= pass_type + 1'b1;
        end
        if (last_lane) sending <= 1'b0;
      end else if (stat_ready) begin
        stat_valid <= 1'b0;
        stat_last  <= 1'b0;
        // The bank is released with its last beat, so the next bank may
        // launch in the following cycle
        if (stat_valid && stat_last) begin
          waiting[send_bank] <= 1'b0;
          send_bank <= !send_bank;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stat.pass_index <= pass_index;
      stat.plane <= held_top[send_bank] - plane_step;
      stat.pass_type <= type_label;
      stat.distortion <= held_view[pass_slot];
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_busy
    assign busy[b] = waiting[b];
  end

endmodule
