// Distortion reduction of every pass of a job, and the statistics beats that
// go out in lane order once the scan is over. The sums are copied at the end
// of the scan, so the next job's scan can start while they go out.
module fj_t1_stats
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                              start,
    input logic                                              accumulate,
    input logic signed [NumPassSlots-1:0][ContributionW-1:0] contribution,

    input logic              begin_stats,
    input logic              has_top,
    input logic [PlaneW-1:0] top_plane,
    input logic [ PassW-1:0] first_index,
    input logic [ PassW-1:0] pass_count,

    output logic       stat_valid,
    output pass_stat_t stat,
    output logic       stat_last,
    input  logic       stat_ready,

    output logic busy
);

  logic signed [    DistW-1:0] total      [  NumPassSlots];
  logic signed [    DistW-1:0] held       [  NumPassSlots];
  logic signed [    DistW-1:0] held_view  [1 << PassSlotW];
  logic        [    PassW-1:0] held_count;
  logic        [   PlaneW-1:0] held_top;
  logic                        sending;
  logic        [    PassW-1:0] lane;
  logic        [PassSlotW-1:0] pass_slot;
  logic        [   PlaneW-1:0] plane_step;
  logic        [          1:0] pass_type;
  logic        [    PassW-1:0] pass_index;
  logic                        issue;
  logic                        last_lane;
  pass_type_e                  type_label;

  // Accumulators
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int s = 0; s < NumPassSlots; s++) total[s] <= '0;
    end else if (accumulate) begin
      for (int s = 0; s < NumPassSlots; s++) begin
        total[s] <= total[s] + DistW'($signed(contribution[s]));
      end
    end
  end

  // Sums of the finished scan, and their read view sized to the pass slot index
  always_ff @(posedge clk) begin
    if (begin_stats) begin
      held <= total;
      held_count <= pass_count;
      held_top <= top_plane;
    end
  end

  for (genvar s = 0; s < (1 << PassSlotW); s++) begin : g_view
    if (s < NumPassSlots) begin : g_slot
      assign held_view[s] = held[s];
    end else begin : g_pad
      assign held_view[s] = '0;
    end
  end

  // Beat sequencing
  assign issue = sending && (!stat_valid || stat_ready);
  assign last_lane = lane == held_count - 1'b1;

  always_comb begin
    unique case (pass_type)
      2'(TypeSignificance): type_label = PASS_SIGNIFICANCE;
      2'(TypeRefinement): type_label = PASS_REFINEMENT;
      default: type_label = PASS_CLEANUP;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
      lane <= '0;
      pass_slot <= '0;
      plane_step <= '0;
      pass_type <= '0;
      pass_index <= '0;
      stat_valid <= 1'b0;
      stat_last <= 1'b0;
    end else if (begin_stats) begin
      sending <= pass_count != '0;
      lane <= '0;
      pass_slot <= has_top ? PassSlotW'(TypeCleanup) : PassSlotW'(TypeSignificance);
      plane_step <= '0;
      pass_type <= has_top ? 2'(TypeCleanup) : 2'(TypeSignificance);
      pass_index <= first_index;
    end else if (issue) begin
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
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stat.pass_index <= pass_index;
      stat.plane <= held_top - plane_step;
      stat.pass_type <= type_label;
      stat.distortion <= held_view[pass_slot];
    end
  end

  assign busy = sending || stat_valid;

endmodule
