// Retirement invariants: one held frame per channel, burst counts that never
// wrap, and a commit only once a frame's writes are all answered
module fj_out_complete_chk
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              record_valid,
    input frame_record_t                                     record,
    input logic          [NumChannels-1:0]                   held,
    input logic          [NumChannels-1:0][OutstandingW-1:0] outstanding,
    input logic                                              burst_queued,
    input channel_t                                          burst_channel,
    input logic                                              response_valid,
    input channel_t                                          response_channel,
    input logic                                              pick,
    input logic          [NumChannels-1:0]                   grant
);

  a_one_held :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> !held[record.channel])
  else $error("%m: second frame held for one channel");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_valid |-> outstanding[response_channel] != '0 ||
      (burst_queued && burst_channel == response_channel))
  else $error("%m: write response with no burst outstanding");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_queued |-> outstanding[burst_channel] != '1)
  else $error("%m: outstanding burst count wraps");

  logic [NumChannels-1:0] settled;

  for (genvar c = 0; c < NumChannels; c++) begin : g_settled
    assign settled[c] = held[c] && outstanding[c] == '0;
  end

  a_pick_settled :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> (settled & grant) != '0)
  else $error("%m: frame retired with writes outstanding");

endmodule
