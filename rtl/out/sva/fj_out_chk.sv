// Boundary checks of fj_out: handshakes, the DRAM client rules and the order
// of completion, commit and frame_done
module fj_out_chk
  import fj_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           chunk_valid,
    input logic                           chunk_ready,
    input out_chunk_t                     chunk_data,
    input logic                           req_valid,
    input logic                           req_ready,
    input channel_t                       req_channel,
    input context_t                       req_context,
    input logic        [ContextWordW-1:0] req_word,
    input logic                           rsp_valid,
    input logic                           aw_valid,
    input logic                           aw_ready,
    input addr_t                          aw_addr,
    input logic        [     MemLenW-1:0] aw_len,
    input logic        [     MemTagW-1:0] aw_tag,
    input logic                           w_valid,
    input logic                           w_ready,
    input logic        [    AxiDataW-1:0] w_data,
    input logic        [    AxiStrbW-1:0] w_strb,
    input logic                           w_last,
    input logic                           b_ready,
    input logic                           completion_valid,
    input logic                           completion_ready,
    input completion_t                    completion_data,
    input logic                           commit_valid,
    input logic                           done_valid,
    input logic                           drop_valid,
    input logic                           written_valid
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  logic [3:0] due_q;
  logic       taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q   <= '0;
      taken_q <= 1'b0;
    end else begin
      due_q   <= due_q + 4'(req_valid && req_ready) - 4'(rsp_valid);
      taken_q <= completion_valid && completion_ready;
    end
  end

  fj_handshake_chk #(
      .WIDTH($bits(out_chunk_t))
  ) u_chunk_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(chunk_valid),
      .ready(chunk_ready),
      .data (chunk_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(completion_t))
  ) u_completion_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(completion_valid),
      .ready(completion_ready),
      .data (completion_data)
  );

  fj_handshake_chk #(
      .WIDTH(ChannelW + ContextW + ContextWordW)
  ) u_request_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .data ({req_channel, req_context, req_word})
  );

  fj_handshake_chk #(
      .WIDTH(AxiAddrW + MemLenW + MemTagW)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_addr, aw_len, aw_tag})
  );

  fj_handshake_chk #(
      .WIDTH(AxiDataW + AxiStrbW + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_data, w_strb, w_last})
  );

  a_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> due_q != '0)
  else $error("%m: context response without a request");

  // DRAM client rules
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) b_ready)
  else $error("%m: b_ready low outside reset");

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_addr[BeatShift-1:0] == '0)
  else $error("%m: burst address not 16-byte aligned");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> 32'(aw_addr[11:BeatShift]) + 32'(aw_len) < PageBeats)
  else $error("%m: burst crosses a 4 KiB boundary");

  // Nothing offered from the second reset cycle, since valids come from flops
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(chunk_ready || req_valid || aw_valid || w_valid ||
      b_ready || completion_valid || commit_valid || done_valid || drop_valid || written_valid))
  else $error("%m: valid or ready high during reset");

  // frame_done follows its accepted completion entry, and a commit comes with
  // the entry it belongs to
  a_done_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> taken_q)
  else $error("%m: frame_done without an accepted completion entry");

  a_commit_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> completion_valid && completion_data.status == STATUS_OK)
  else $error("%m: commit without an OK completion entry");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        chunk_ready,
        req_valid,
        aw_valid,
        w_valid,
        completion_valid,
        commit_valid,
        done_valid,
        drop_valid,
        written_valid
      }
  ))
  else $error("%m: control unknown");

endmodule
