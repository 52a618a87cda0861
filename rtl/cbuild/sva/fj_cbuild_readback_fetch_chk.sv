// Checker of the read-back prefetch chunk pool
module fj_cbuild_readback_fetch_chk
  import fj_pkg::*;
  import fj_cbuild_readback_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [  NumChunks-1:0]                  free,
    input logic [ FreeCountW-1:0]                  free_count,
    input logic [NumChannels-1:0][ChannelChunkW:0] held
);

  // Chunks the channels below their floor still lack
  int unsigned floor_short;

  always_comb begin
    floor_short = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (int'(held[c]) < FloorChunks) floor_short += FloorChunks - int'(held[c]);
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == FreeCountW'($countones(free)))
  else $error("%m: free chunk count %0d, free list holds %0d", free_count, $countones(free));

  // Every channel below its floor can still reach it from the free chunks
  a_floors_free :
  assert property (@(posedge clk) disable iff (!rst_n) floor_short <= int'(free_count))
  else $error("%m: %0d chunks free, %0d needed for the channel floors", free_count, floor_short);

endmodule
