// Lane FIFO checks: no overflow, stable output, exactly one last beat per closed pass
module fj_t1_lane_fifo_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
#(
    parameter int unsigned MaxWrite = GroupSize
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      close,
    input logic                      written,
    input logic                      mark_last,
    input logic                      push_none,
    input logic    [GroupCountW-1:0] push_count,
    input logic    [ LaneCountW-1:0] count,
    input logic                      out_valid,
    input logic                      out_ready,
    input symbol_t                   out_symbol,
    input logic                      out_last,
    input logic                      out_none
);

  logic [LaneCountW-1:0] passes_open;

  // Passes closed but whose last beat has not left yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_open <= '0;
    end else begin
      passes_open <= passes_open + LaneCountW'(close) - LaneCountW'(out_valid && out_ready && out_last);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, count} + (LaneCountW + 1)'(push_count) + (LaneCountW + 1)'(push_none) <=
      (LaneCountW + 1)'(LaneDepth))
  else $error("lane FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) push_count <= GroupCountW'(MaxWrite))
  else $error("more decisions than the lane takes in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_symbol
  ) && $stable(
      out_last
  ) && $stable(
      out_none
  ))
  else $error("lane output dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) push_count != '0 |-> !close)
  else $error("decision written in the cycle the lane closes");

  assert property (@(posedge clk) disable iff (!rst_n) mark_last |-> push_count == '0 && written)
  else $error("last mark on a lane with no decision of the job");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready && out_last |-> passes_open != '0)
  else $error("last beat of a pass that was never closed");

  assert property (@(posedge clk) disable iff (!rst_n) out_none |-> out_last)
  else $error("none beat without last");

endmodule
