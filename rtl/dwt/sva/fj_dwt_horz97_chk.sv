// Checker of the 9/7 row stage: the column stage leaves room for every flush
module fj_dwt_horz97_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       beat_valid,
    input logic       end_valid,
    input logic [1:0] pending
);

  // A line's flush slots run before the next line's first beat
  a_flush_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> pending == '0)
  else $error("%m: beat arrived with %0d flush slots of the last line still to run", pending);

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !beat_valid && pending == '0)
  else $error("%m: tile-end token met a beat or a flush slot");

endmodule
