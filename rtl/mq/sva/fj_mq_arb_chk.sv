// Checker of the shared write, allocation and completion ports
module fj_mq_arb_chk
  import fj_pkg::*;
  import fj_mq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  aw_valid,
    input logic                  aw_ready,
    input addr_t                 aw_addr,
    input logic  [  MemLenW-1:0] aw_len,
    input logic  [  MemTagW-1:0] aw_tag,
    input logic                  w_valid,
    input logic                  w_ready,
    input logic                  w_last,
    input logic                  b_valid,
    input logic                  b_ready,
    input logic  [  MemTagW-1:0] b_tag,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic  [JobBytesW-1:0] req_bytes,
    input logic                  done_valid,
    input logic                  done_ready,
    input logic  [   CoderW-1:0] done_coder,
    input logic  [NumCoders-1:0] wr_req_ready,
    input logic  [NumCoders-1:0] alloc_req_ready,
    input logic  [NumCoders-1:0] done_ready_coder,
    input logic  [NumCoders-1:0] alloc_rsp_valid
);

  fj_handshake_chk #(
      .WIDTH(AxiAddrW + MemLenW + MemTagW)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_addr, aw_len, aw_tag})
  );

  fj_handshake_chk #(
      .WIDTH(1)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data (w_last)
  );

  fj_handshake_chk #(
      .WIDTH(JobBytesW)
  ) u_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .data (req_bytes)
  );

  fj_handshake_chk #(
      .WIDTH(CoderW)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(done_valid),
      .ready(done_ready),
      .data (done_coder)
  );

  a_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_bytes != '0)
  else $error("%m: allocation of zero bytes");

  a_tag_coder :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_tag < MemTagW'(NumCoders))
  else $error("%m: write tag is not a coder index");

  // Write responses are taken at once: b_ready is high from the second cycle after reset
  a_response_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> b_ready)
  else $error("%m: write response not taken at once");

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && b_ready |-> b_tag < MemTagW'(NumCoders))
  else $error("%m: write response for an unknown coder");

  // Beats of each burst match its aw_len. Write data may run ahead of its
  // address, so the two are paired in order as each side completes.
  int unsigned address_lengths[$];
  int unsigned data_lengths[$];
  int unsigned beat_count;
  logic length_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_lengths.delete();
      data_lengths.delete();
      beat_count <= 0;
      length_error_q <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) address_lengths.push_back(int'(aw_len) + 1);
      if (w_valid && w_ready) begin
        if (w_last) begin
          data_lengths.push_back(beat_count + 1);
          beat_count <= 0;
        end else begin
          beat_count <= beat_count + 1;
        end
      end
      if (address_lengths.size() != 0 && data_lengths.size() != 0) begin
        length_error_q <= address_lengths[0] != data_lengths[0];
        void'(address_lengths.pop_front());
        void'(data_lengths.pop_front());
      end else begin
        length_error_q <= 1'b0;
      end
    end
  end

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) !length_error_q)
  else $error("%m: burst data length differs from aw_len");

  a_w_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && w_ready && !w_last |-> beat_count < AxiMaxBeats - 1)
  else $error("%m: burst longer than 16 beats");

  // Memory client rule: once an address is taken, the beats it still owes
  // are offered in every cycle until its last. Beats sent ahead count as paid.
  int beats_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed_q <= 0;
    end else begin
      beats_owed_q <= beats_owed_q + (aw_valid && aw_ready ? int'(aw_len) + 1 : 0) -
          (w_valid && w_ready ? 1 : 0);
    end
  end

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) beats_owed_q > 0 |-> w_valid)
  else $error("%m: %0d beats of an accepted address held back", beats_owed_q);

  a_grants :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wr_req_ready
  ) && $onehot0(
      alloc_req_ready
  ) && $onehot0(
      done_ready_coder
  ) && $onehot0(
      alloc_rsp_valid
  ))
  else $error("%m: two coders granted at once");

endmodule
