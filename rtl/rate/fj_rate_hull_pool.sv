// Hull engines working on consecutive blocks side by side. Blocks go to the
// engines in turn as their items arrive, and the engines walk their groups
// in the same turn, so the groups leave in frame order, through one output
// register. An engine hands the walk turn on as it issues its last walk
// step, and the walks of two engines follow each other without a gap.
module fj_rate_hull_pool
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass entries and block ends
    input  logic       item_valid,
    output logic       item_ready,
    input  pass_item_t item,

    // Walk settings
    input logic          [LayerW-1:0] layers_m1,
    input weight_table_t              weights,
    input logic                       hist_mode,
    input logic                       walk_allow,

    // Groups in frame order
    output logic        group_valid,
    output logic        group_has,
    output logic        group_final,
    output rate_group_t group,

    // Block of the group
    output pass_item_t               info,
    output logic       [  PassW-1:0] info_passes,
    output logic       [LenSumW-1:0] info_length
);

  logic        [  HullW-1:0] take_turn_q;
  logic        [WeightW-1:0] item_weight;
  logic        [  HullW-1:0] walk_turn_q;

  logic                      engine_item_ready[NumHulls];
  logic                      engine_walk_done [NumHulls];
  logic                      engine_valid     [NumHulls];
  logic                      engine_has       [NumHulls];
  logic                      engine_final     [NumHulls];
  rate_group_t               engine_group     [NumHulls];
  pass_item_t                engine_info      [NumHulls];
  logic        [  PassW-1:0] engine_passes    [NumHulls];
  logic        [LenSumW-1:0] engine_length    [NumHulls];

  function automatic logic [HullW-1:0] next_turn(input logic [HullW-1:0] turn);
    next_turn = turn == HullW'(NumHulls - 1) ? '0 : turn + 1'b1;
  endfunction

  for (genvar h = 0; h < NumHulls; h++) begin : g_engine
    fj_rate_hull u_hull (
        .clk        (clk),
        .rst_n      (rst_n),
        .item_valid (item_valid && take_turn_q == HullW'(h)),
        .item_ready (engine_item_ready[h]),
        .item       (item),
        .item_weight(item_weight),
        .layers_m1  (layers_m1),
        .hist_mode  (hist_mode),
        .walk_allow (walk_allow && walk_turn_q == HullW'(h)),
        .walk_done  (engine_walk_done[h]),
        .group_valid(engine_valid[h]),
        .group_has  (engine_has[h]),
        .group_final(engine_final[h]),
        .group      (engine_group[h]),
        .info       (engine_info[h]),
        .info_passes(engine_passes[h]),
        .info_length(engine_length[h])
    );
  end

  assign item_ready  = engine_item_ready[take_turn_q];

  // Weight of the block's subband, taken with its end item
  assign item_weight = weights[item.block.subband];

  // Turns
  logic walk_done;

  always_comb begin
    walk_done = 1'b0;
    for (int unsigned h = 0; h < NumHulls; h++) begin
      if (engine_walk_done[h]) walk_done = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_turn_q <= '0;
      walk_turn_q <= '0;
    end else begin
      if (item_valid && item_ready && item.block_end) take_turn_q <= next_turn(take_turn_q);
      if (walk_done) walk_turn_q <= next_turn(walk_turn_q);
    end
  end

  // Group output register. At most one engine has a group out in a cycle,
  // because the walks follow each other, so the engines' outputs are ORed
  // under their valids rather than picked in priority.
  logic                      pick_valid;
  logic                      pick_has;
  logic                      pick_final;
  rate_group_t               pick_group;
  pass_item_t                pick_info;
  logic        [  PassW-1:0] pick_passes;
  logic        [LenSumW-1:0] pick_length;

  always_comb begin
    pick_valid  = 1'b0;
    pick_has    = 1'b0;
    pick_final  = 1'b0;
    pick_group  = '0;
    pick_info   = '0;
    pick_passes = '0;
    pick_length = '0;
    for (int unsigned h = 0; h < NumHulls; h++) begin
      pick_valid  = pick_valid || engine_valid[h];
      pick_has    = pick_has || (engine_valid[h] && engine_has[h]);
      pick_final  = pick_final || (engine_valid[h] && engine_final[h]);
      pick_group  = pick_group | (engine_valid[h] ? engine_group[h] : '0);
      pick_info   = pick_info | (engine_valid[h] ? engine_info[h] : '0);
      pick_passes = pick_passes | (engine_valid[h] ? engine_passes[h] : '0);
      pick_length = pick_length | (engine_valid[h] ? engine_length[h] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) group_valid <= 1'b0;
    else group_valid <= pick_valid;
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      group_has   <= pick_has;
      group_final <= pick_final;
      group       <= pick_group;
      info        <= pick_info;
      info_passes <= pick_passes;
      info_length <= pick_length;
    end
  end

endmodule
