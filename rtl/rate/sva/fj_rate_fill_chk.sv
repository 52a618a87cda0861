// Checker of the fills: refunds and what is left never go negative, and a
// block's kept count only grows
module fj_rate_fill_chk
  import fj_pkg::*;
  import fj_rate_pkg::*;
#(
    parameter int unsigned REFUND_WIDTH = RefundW + PassW
) (
    input logic clk,
    input logic rst_n,

    input logic                           active,
    input logic                           second_read,
    input logic                           refund_valid,
    input logic                           refund_final,
    input logic signed [REFUND_WIDTH-1:0] refund,
    input logic                           block_valid,
    input logic                           block_final,
    input logic        [       PassW-1:0] block_kept,
    input logic        [       PassW-1:0] kept_before,
    input logic signed [      AllotW-1:0] first_left,
    input logic signed [      AllotW-1:0] kept_left
);

  // A block's bound covers its exact cost at every group end
  a_refund_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && refund_valid && refund_final |-> refund >= 0)
  else $error("%m: negative refund %0d at a block's last group", refund);

  // The fills never spend more than what is left
  a_first_left :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> first_left >= 0)
  else $error("%m: first fill left %0d", first_left);

  a_kept_left :
  assert property (@(posedge clk) disable iff (!rst_n) second_read |-> kept_left >= 0)
  else $error("%m: second fill left %0d", kept_left);

  // Kept passes stay a prefix: a block's count never falls between groups
  a_kept_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_read && block_valid |-> block_kept >= kept_before)
  else $error("%m: kept count falls from %0d to %0d", kept_before, block_kept);

endmodule
