// Checks of the pass statistics sums
module fj_t1_stats_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    restart_q,
    input logic                    restart_bank_q,
    input logic [NumPassSlots-1:0] total_carry,
    input logic                    issue,
    input logic                    send_bank
);

  // The final token adds nothing, so no carry is pending when the sums are copied
  a_carry_folded :
  assert property (@(posedge clk) disable iff (!rst_n) restart_q |-> total_carry == '0)
  else $error("%m: a carry is still pending when the sums are copied");

  // A bank's first beat reads its sums only once they are copied
  a_sums_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !(restart_q && restart_bank_q == send_bank))
  else $error("%m: statistics beat read a bank in the cycle its sums are copied");

endmodule
