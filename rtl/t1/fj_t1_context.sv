// Contexts and decisions of one coefficient in every pass of the job, mapped
// onto the job's lanes and registered for the lane FIFOs
module fj_t1_context
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  advance,
    input band_e                 band,
    input logic                  has_top,
    input logic  [MaxPlanes-1:0] spp_ok,
    input logic  [MaxPlanes-1:0] cleanup_ok,

    input neighbourhood_t view,

    output group_t [MaxPasses-1:0] lane_group_q,
    output logic signed [NumPassSlots-1:0][ContributionW-1:0] contribution_q,
    output logic final_q,
    output logic bank_q
);

  group_t [NumPassSlots-1:0] pass_group;
  logic [MaxPasses-1:0][GroupCountW-1:0] lane_count_q;
  symbol_t [MaxPasses-1:0][GroupSize-1:0] lane_symbol_q;
  logic signed [NumPassSlots-1:0][ContributionW-1:0] contribution;
  logic [MagW+FractionW-2:0] extended;

  // Six bits below each plane slot, zeros below bit 0
  assign extended = {view.magnitude[MagW-2:0], FractionW'(0)};

  // Plane slot j codes passes 3 * (15 - j) to 3 * (15 - j) + 2
  for (genvar j = 0; j < MaxPlanes; j++) begin : g_plane
    localparam int unsigned Base = NumPassTypes * (MaxPlanes - 1 - j);

    fj_t1_plane u_plane (
        .band            (band),
        .spp_ok          (spp_ok[j]),
        .cleanup_ok      (cleanup_ok[j]),
        .valid           (view.valid),
        .row             (view.row),
        .sign            (view.sign),
        .fraction        (extended[j+:FractionW]),
        .view            (view.plane[j]),
        .spp_group       (pass_group[Base+TypeSignificance]),
        .mrp_group       (pass_group[Base+TypeRefinement]),
        .cup_group       (pass_group[Base+TypeCleanup]),
        .spp_contribution(contribution[Base+TypeSignificance]),
        .mrp_contribution(contribution[Base+TypeRefinement]),
        .cup_contribution(contribution[Base+TypeCleanup])
    );
  end

  // A job holding the block's top plane has no refinement or propagation there
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_q <= 1'b0;
      bank_q <= 1'b0;
      lane_count_q <= '0;
      contribution_q <= '0;
    end else if (advance) begin
      final_q <= view.final_token;
      bank_q  <= view.bank;
      for (int i = 0; i < MaxPasses; i++) begin
        lane_count_q[i] <= has_top ? pass_group[i+2].count : pass_group[i].count;
      end
      contribution_q <= contribution;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < MaxPasses; i++) begin
        lane_symbol_q[i] <= has_top ? pass_group[i+2].symbol : pass_group[i].symbol;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < MaxPasses; i++) begin
      lane_group_q[i].count  = lane_count_q[i];
      lane_group_q[i].symbol = lane_symbol_q[i];
    end
  end

endmodule
