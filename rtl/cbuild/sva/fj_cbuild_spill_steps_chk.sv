// Context-word checker of the spill: reads in order and every tile's own words before it is taken
module fj_cbuild_spill_steps_chk
  import fj_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tile_fire,
    input logic                        tile_irreversible,
    input logic                        claimed,
    input logic                        claim,
    input logic                        words_ready,
    input logic                        tile_first,
    input channel_t                    tile_channel,
    input context_t                    tile_context,
    input channel_t                    words_channel,
    input context_t                    words_context,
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

  // Every tile is taken with its own frame's words, which the geometry and
  // the read-back take the precinct bytes from
  a_words_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tile_fire |-> words_ready && words_channel == tile_channel &&
                       words_context == tile_context)
  else $error("%m: tile taken without its frame's context words");

  // The first tile of a frame never takes the words of an earlier frame
  logic fetched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) fetched_q <= 1'b0;
    else if (tile_fire) fetched_q <= 1'b0;
    else if (fetch_active) fetched_q <= 1'b1;
  end

  a_first_tile_fetches :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire && tile_first |-> fetched_q)
  else $error("%m: first tile of a frame taken on the words of an earlier frame");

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
