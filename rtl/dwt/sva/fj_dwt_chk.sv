// Port checker of the wavelet transform
module fj_dwt_chk
  import fj_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         tile_in_valid,
    input logic         tile_in_ready,
    input tile_cmd_t    tile_in_data,
    input logic         sample_in_valid,
    input logic         sample_in_ready,
    input sample_beat_t sample_in_data,
    input logic         tile_out_valid,
    input logic         tile_out_ready,
    input tile_cmd_t    tile_out_data,
    input logic         coef_out_valid,
    input logic         coef_out_ready,
    input coef_beat_t   coef_out_data,
    input logic         clip
);

  localparam int unsigned CountW = 16;

  logic              tile_in_fire;
  logic              tile_out_fire;
  logic              last_fire;
  logic [CountW-1:0] tiles_in_q;
  logic [CountW-1:0] tiles_out_q;
  logic [CountW-1:0] tiles_last_q;

  assign tile_in_fire  = tile_in_valid && tile_in_ready;
  assign tile_out_fire = tile_out_valid && tile_out_ready;
  assign last_fire     = coef_out_valid && coef_out_ready && coef_out_data.tile_last;

  // Stream handshakes
  fj_handshake_chk #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tile_in_valid),
      .ready(tile_in_ready),
      .data (tile_in_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(sample_beat_t))
  ) u_sample_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sample_in_valid),
      .ready(sample_in_ready),
      .data (sample_in_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tile_out_valid),
      .ready(tile_out_ready),
      .data (tile_out_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(coef_beat_t))
  ) u_coef_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(coef_out_valid),
      .ready(coef_out_ready),
      .data (coef_out_data)
  );

  // Tile counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_in_q   <= '0;
      tiles_out_q  <= '0;
      tiles_last_q <= '0;
    end else begin
      tiles_in_q   <= tiles_in_q + CountW'(tile_in_fire);
      tiles_out_q  <= tiles_out_q + CountW'(tile_out_fire);
      tiles_last_q <= tiles_last_q + CountW'(last_fire);
    end
  end

  a_tile_out_follows_tile_in :
  assert property (@(posedge clk) disable iff (!rst_n) tile_out_valid |-> tiles_out_q != tiles_in_q)
  else $error("%m: tile_out with no tile_in left to answer");

  // A tile's command may pass the previous tile's last beat at the port, but
  // never a whole tile
  a_one_tile_out_per_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tile_out_fire |-> tiles_out_q - tiles_last_q <= CountW'(1))
  else $error("%m: tile_out more than one tile ahead of the last beats");

  a_tile_last_per_tile_out :
  assert property (@(posedge clk) disable iff (!rst_n) last_fire |-> tiles_out_q != tiles_last_q)
  else $error("%m: tile_last with no tile_out before it");

  a_beat_after_tile_out :
  assert property (@(posedge clk) disable iff (!rst_n) coef_out_valid |-> tiles_out_q != tiles_last_q)
  else $error("%m: coefficient beat before its tile_out");

  a_coef_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   coef_out_valid |-> (!coef_out_data.band_last || coef_out_data.row_last) &&
                   (!coef_out_data.tile_last || coef_out_data.row_last))
  else $error("%m: band_last or tile_last off a row's last beat");

  a_levels_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tile_in_valid |-> tile_in_data.cfg.levels <= LevelW'(MaxLevels))
  else $error("%m: more than %0d levels", MaxLevels);

  // Saturated 9/7 coefficients, counted here because the unit has no event port
  logic [31:0] clips_q;

  always_ff @(posedge clk) begin
    if (!rst_n) clips_q <= '0;
    else if (clip) clips_q <= clips_q + 1'b1;
  end

  final begin
    if (clips_q != '0) $display("%m: %0d cycles with a saturated 9/7 coefficient", clips_q);
  end

endmodule
