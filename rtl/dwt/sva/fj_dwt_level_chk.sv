// Checker of one level: its streams, FIFO room and coefficient range
module fj_dwt_level_chk
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_ready,
    input line_beat_t   in_data,
    input logic         ll_valid,
    input logic         ll_ready,
    input line_beat_t   ll_data,
    input logic         low_valid,
    input logic         low_ready,
    input merge_entry_t low_data,
    input logic         high_valid,
    input logic         high_ready,
    input merge_entry_t high_data,
    input logic         low_push,
    input logic         low_in_ready,
    input logic         high_push,
    input logic         high_in_ready,
    input logic         ll_push,
    input logic         ll_in_ready,
    // Only the samples and the token flag of the packer outputs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         low_pack_valid,
    input pack_beat_t   low_pack,
    input logic         high_pack_valid,
    input pack_beat_t   high_pack,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         hout53_valid,
    input logic         hout97_valid,
    input logic         vert_token,
    input logic         vert_clip,
    input logic         horz_token,
    input logic         flag_in_ready,
    input logic         flag_valid
);

  // Stream handshakes
  fj_handshake_chk #(
      .WIDTH($bits(line_beat_t))
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(line_beat_t))
  ) u_ll_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ll_valid),
      .ready(ll_ready),
      .data (ll_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(merge_entry_t))
  ) u_low_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(low_valid),
      .ready(low_ready),
      .data (low_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(merge_entry_t))
  ) u_high_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(high_valid),
      .ready(high_ready),
      .data (high_data)
  );

  // The column stage reserved room for every push
  a_low_room :
  assert property (@(posedge clk) disable iff (!rst_n) low_push |-> low_in_ready)
  else $error("%m: low band FIFO overflow");

  a_high_room :
  assert property (@(posedge clk) disable iff (!rst_n) high_push |-> high_in_ready)
  else $error("%m: high band FIFO overflow");

  a_ll_room :
  assert property (@(posedge clk) disable iff (!rst_n) ll_push |-> ll_in_ready)
  else $error("%m: LL FIFO overflow");

  // 5/3 coefficients fit their 18 bits. LL going down the cascade keeps 22,
  // and 9/7 coefficients are rounded to 18 bits on the way out.
  a_low_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   low_push && !low_pack.tile_end && low_pack.filter == FILTER_53 |-> fits_coef(
      low_pack.sample[0]
  ) && (!low_pack.second_valid || fits_coef(
      low_pack.sample[1]
  )))
  else
    $error(
        "%m: low band coefficient %0d or %0d beyond %0d bits",
        $signed(
            low_pack.sample[0]
        ),
        $signed(
            low_pack.sample[1]
        ),
        CoefW
    );

  a_high_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   high_push && !high_pack.tile_end && high_pack.filter == FILTER_53 |-> fits_coef(
      high_pack.sample[0]
  ) && (!high_pack.second_valid || fits_coef(
      high_pack.sample[1]
  )))
  else
    $error(
        "%m: high band coefficient %0d or %0d beyond %0d bits",
        $signed(
            high_pack.sample[0]
        ),
        $signed(
            high_pack.sample[1]
        ),
        CoefW
    );

  // A filter change waits for the other row engine to drain
  a_one_row_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(hout53_valid && hout97_valid))
  else $error("%m: both row engines give a sample in one cycle");

  // Every column-stage token has its clip flag queued, and the row stage
  // passes tokens on in order, one cycle before the packers
  a_flag_room :
  assert property (@(posedge clk) disable iff (!rst_n) vert_token |-> flag_in_ready)
  else $error("%m: clip flag FIFO overflow");

  // The column stage reports a tile's saturation with its tile-end token only
  a_vert_clip_with_token :
  assert property (@(posedge clk) disable iff (!rst_n) vert_clip |-> vert_token)
  else $error("%m: column-stage clip flag without a tile-end token");

  a_flag_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) horz_token |-> flag_valid)
  else $error("%m: row-stage token with no clip flag queued");

  a_token_to_packers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   horz_token |=> low_pack_valid && low_pack.tile_end)
  else $error("%m: tile-end token late from the packers");

  // Both packers see the same tile-end token
  a_tokens_together :
  assert property (@(posedge clk) disable iff (!rst_n)
                   low_pack_valid && low_pack.tile_end |-> high_pack_valid && high_pack.tile_end)
  else $error("%m: tile-end token on one band only");

endmodule
