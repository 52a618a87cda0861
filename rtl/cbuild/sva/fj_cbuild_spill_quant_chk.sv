// Quantizer checker: credits, output handshake and tile boundaries
module fj_cbuild_spill_quant_chk
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        in_ready,
    input logic        push,
    input logic        fifo_ready,
    input logic        out_valid,
    input logic        out_ready,
    input quant_beat_t out_beat
);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("%m: quantized beat pushed into a full FIFO");

  a_closed_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !in_ready)
  else $error("%m: coefficient taken while the tile's tables are not standing");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ))
  else $error("%m: quantized beat dropped or changed while waiting");

  // Zero is stored with sign 0
  a_zero_unsigned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> (out_beat.word[0].magnitude != '0 || !out_beat.word[0].sign) &&
                   (out_beat.word[1].magnitude != '0 || !out_beat.word[1].sign))
  else $error("%m: zero magnitude with sign 1");

endmodule
