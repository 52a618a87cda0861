// Checker of the rate unit's ports and its record-read reservations
module fj_rate_chk
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          coded_ready,
    input logic                          decided_valid,
    input logic                          decided_ready,
    input frame_decision_t               decided_data,
    input logic                          keep_valid,
    input logic                          keep_ready,
    input block_keep_t                   keep_data,
    input logic                          feedback_valid,
    input logic                          poison_valid,
    input logic                          ar_valid,
    input logic                          ar_ready,
    input logic            [MemLenW-1:0] ar_len,
    input addr_t                         ar_addr,
    input logic                          r_ready,
    input logic                          in_read2,
    input logic                          ok_decided,
    input logic            [        8:0] pass_free,
    input logic            [        5:0] header_used
);

  fj_handshake_chk #(
      .WIDTH($bits(frame_decision_t))
  ) u_decided_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(decided_valid),
      .ready(decided_ready),
      .data (decided_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(block_keep_t))
  ) u_keep_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(keep_valid),
      .ready(keep_ready),
      .data (keep_data)
  );

  fj_handshake_chk #(
      .WIDTH(AxiAddrW + MemLenW)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ar_valid),
      .ready(ar_ready),
      .data ({ar_addr, ar_len})
  );

  // Every R beat is taken at once
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> r_ready)
  else $error("%m: r_ready low outside reset");

  // Outputs stay low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !coded_ready && !decided_valid && !feedback_valid && !poison_valid)
  else $error("%m: a valid or ready output is high in reset");

  // A status other than OK has no block keeps, and a decision goes ahead of them
  a_keep_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid |-> ok_decided)
  else $error("%m: block keep of a frame that was not decided OK");

  a_keep_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid && !in_read2 |-> !decided_valid)
  else $error("%m: a decision is offered while block keeps of the last frame wait");

  // Reservations of the reader stay within its buffers
  a_pass_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass_free <= 9'd256)
  else $error("%m: pass beats reserved beyond the buffer");

  a_header_room :
  assert property (@(posedge clk) disable iff (!rst_n) header_used <= 6'd32)
  else $error("%m: header reads reserved beyond the buffer");

endmodule
