// Frame-context RAM and its one port. A frame start writes the snapshot one
// word per cycle and then raises start_ready; the readers share the port
// through a round-robin grant that is registered, so req_ready never follows
// a req_valid in the same cycle. The snapshot owns the port while it runs.
module fj_csr_ctx
  import fj_pkg::*;
  import fj_regs_pkg::*;
#(
    localparam int unsigned ContextAddrW = ChannelW + ContextW + ContextWordW,
    localparam int unsigned ReaderW = $clog2(NumContextReaders)
) (
    input logic clk,
    input logic rst_n,

    // Frame start
    input  logic     start_valid,
    output logic     start_ready,
    input  channel_t start_channel,
    input  context_t start_context,

    // Snapshot source
    output logic                        snapshot_active,
    output channel_t                    snapshot_channel,
    output logic     [ContextWordW-1:0] snapshot_word,
    input  logic     [ContextDataW-1:0] snapshot_data,

    // Readers
    input  logic     [NumContextReaders-1:0]                   req_valid,
    output logic     [NumContextReaders-1:0]                   req_ready,
    input  channel_t [NumContextReaders-1:0]                   req_channel,
    input  context_t [NumContextReaders-1:0]                   req_context,
    input  logic     [NumContextReaders-1:0][ContextWordW-1:0] req_word,
    output logic     [NumContextReaders-1:0]                   rsp_valid,
    output logic     [     ContextDataW-1:0]                   rsp_data
);

  localparam int unsigned ContextDepth = 1 << ContextAddrW;
  localparam logic [ContextWordW-1:0] LastWord = ContextWordW'(ContextWords - 1);

  // Snapshot sequencer
  logic                             run_q;
  logic                             done_q;
  logic     [     ContextWordW-1:0] word_q;
  channel_t                         channel_q;
  context_t                         context_q;
  logic                             run_begin;
  logic                             run_last;
  logic                             run_next;

  // Reader grant
  logic     [NumContextReaders-1:0] ready_q;
  logic     [NumContextReaders-1:0] accept;
  logic     [NumContextReaders-1:0] waiting;
  logic                             grant_valid;
  logic     [NumContextReaders-1:0] grant;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [          ReaderW-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [          ReaderW-1:0] accept_index;
  logic     [     ContextAddrW-1:0] accept_addr;

  // RAM port
  logic                             ram_ce_q;
  logic                             ram_we_q;
  logic     [     ContextAddrW-1:0] ram_addr_q;
  logic     [     ContextDataW-1:0] ram_wdata_q;
  logic     [     ContextDataW-1:0] ram_rdata;
  logic     [          ReaderW-1:0] ram_reader_q;
  logic                             read_valid_q;
  logic     [          ReaderW-1:0] read_reader_q;
  logic     [NumContextReaders-1:0] rsp_valid_q;
  logic     [     ContextDataW-1:0] rsp_data_q;

  assign run_begin = start_valid && !run_q && !done_q;
  assign run_last  = run_q && word_q == LastWord;
  assign run_next  = run_begin || (run_q && !run_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
      word_q <= '0;
    end else begin
      run_q  <= run_next;
      done_q <= run_last;
      if (run_begin) word_q <= '0;
      else if (run_q) word_q <= word_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (run_begin) begin
      channel_q <= start_channel;
      context_q <= start_context;
    end
  end

  assign start_ready      = done_q;
  assign snapshot_active  = run_q || done_q;
  assign snapshot_channel = channel_q;
  assign snapshot_word    = word_q;

  // Reader grant for the next cycle. A reader that is taken now may get the
  // port again at once, but only when no other reader waits.
  assign accept           = req_valid & ready_q;
  assign waiting          = req_valid & ~accept;

  fj_rr_arb #(
      .N(NumContextReaders)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (waiting),
      .hold       (1'b0),
      .ready      (!run_next),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= '0;
    else if (run_next) ready_q <= '0;
    else if (grant_valid) ready_q <= grant;
    else ready_q <= accept;
  end

  always_comb begin
    accept_index = '0;
    accept_addr  = '0;
    for (int i = 0; i < NumContextReaders; i++) begin
      if (accept[i]) begin
        accept_index = ReaderW'(i);
        accept_addr  = {req_channel[i], req_context[i], req_word[i]};
      end
    end
  end

  // RAM inputs, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_ce_q <= run_q || accept != '0;
      ram_we_q <= run_q;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      ram_addr_q  <= {channel_q, context_q, word_q};
      ram_wdata_q <= snapshot_data;
    end else begin
      ram_addr_q   <= accept_addr;
      ram_reader_q <= accept_index;
    end
  end

  fj_ram_sp #(
      .DEPTH(ContextDepth),
      .WIDTH(ContextDataW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_ce_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  // Response, three cycles after the request handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      rsp_valid_q  <= '0;
    end else begin
      read_valid_q <= ram_ce_q && !ram_we_q;
      rsp_valid_q  <= read_valid_q ? NumContextReaders'(1) << read_reader_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_ce_q && !ram_we_q) read_reader_q <= ram_reader_q;
    if (read_valid_q) rsp_data_q <= ram_rdata;
  end

  // Ready and valid outputs come from flops that reset low
  assign req_ready = ready_q;
  assign rsp_valid = rsp_valid_q;
  assign rsp_data  = rsp_data_q;

endmodule
