// Checker of the 9/7 row stage: the column stage leaves room for every flush
module fj_dwt_horz97_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       beat_valid,
    input logic       beat_first,
    input logic       pass_beat,
    input logic       end_valid,
    input logic [1:0] pending,
    input logic       first_slot,
    input logic       drain_valid,
    input logic       line_slot
);

  // A line's first beat meets at most its predecessor's first flush slot,
  // and every later beat meets none of the line slots
  a_flush_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> (beat_first ? pending <= 2'd1 : pending == '0))
  else $error("%m: beat arrived with %0d flush slots of the last line still to run", pending);

  // The second flush slot shares a slot only with a line's first slot
  a_drain_shared :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid && line_slot |-> first_slot)
  else $error("%m: second flush slot met a slot that needs all four steps");

  a_pass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pass_beat |-> pending == '0 && !drain_valid)
  else $error("%m: one-sample line met a flush slot");

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> !beat_valid && pending == '0 && !drain_valid)
  else $error("%m: tile-end token met a beat or a flush slot");

endmodule
