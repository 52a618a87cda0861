// Step table checker: context reads in order and the table before the stream
module fj_cbuild_spill_steps_chk
  import fj_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tile_fire,
    input logic                        tile_irreversible,
    input logic                        claimed,
    input logic                        claim,
    input logic                        fetch_active,
    input logic                        req_valid,
    input logic                        req_ready,
    input channel_t                    req_channel,
    input context_t                    req_context,
    input logic     [ContextWordW-1:0] req_word,
    input logic                        rsp_valid,
    input logic     [             3:0] request_count,
    input logic     [             3:0] response_count
);

  // A 9/7 tile has its step words claimed no later than when it is taken
  a_claimed_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tile_fire && tile_irreversible |-> claimed || claim)
  else $error("%m: 9/7 tile taken without its step words");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      {req_channel, req_context, req_word}
  ))
  else $error("%m: context request dropped or changed while waiting");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> fetch_active && response_count < request_count)
  else $error("%m: context response with no request outstanding");

endmodule
