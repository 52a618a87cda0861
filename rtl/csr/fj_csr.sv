// Register file of Firth-J2K. An AXI4-Lite front end runs one access at a
// time through a two-cycle register pipeline into eight channel banks and
// the global registers. Frame starts from fj_sched pop a descriptor and
// write its frame-context snapshot into a RAM, which the units read through
// one arbitrated port. Completions and events land in the channel queues
// and sticky status bits that drive the interrupts.
module fj_csr
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic [NumChannels-1:0] irq,

    // Units
          fj_csr_sched_if.csr                                   sched,
          fj_ctx_rd_if.csr                                      ctx_rd    [NumContextReaders],
          fj_event_if.csr                                       event_in  [  NumEventSources],
          fj_stream_if.dst                                      completion[  NumComplSources],
          fj_ring_if.csr                                        ring,
    input logic               [NumChannels-1:0][ThresholdW-1:0] threshold
);

  localparam int unsigned ComplSourceW = $clog2(NumComplSources);

  // Register pipeline
  logic                                                  access_first;
  logic                                                  access_second;
  logic                                                  access_write;
  logic                                                  access_global;
  logic        [      NumChannels-1:0]                   access_channel;
  logic        [            WordW-1:0]                   access_word;
  logic        [        AxilDataW-1:0]                   access_data;
  logic        [            StrbW-1:0]                   access_strb;
  logic                                                  write_error;
  logic        [        AxilDataW-1:0]                   read_data;
  logic        [        AxilDataW-1:0]                   global_data_q;
  logic        [      NumChannels-1:0]                   channel_error;
  logic        [        AxilDataW-1:0]                   channel_data        [NumChannels];

  // Frame start
  logic                                                  start_valid;
  logic                                                  start_ready;
  channel_t                                              start_channel;
  context_t                                              start_context;
  logic                                                  start_fire;
  logic                                                  snapshot_active;
  channel_t                                              snapshot_channel;
  logic        [     ContextWordW-1:0]                   snapshot_word;
  logic        [     ContextDataW-1:0]                   snapshot_data;
  logic        [     ContextDataW-1:0]                   channel_snapshot    [NumChannels];
  logic        [      NumChannels-1:0]                   start_busy;

  // Frame-context readers
  logic        [NumContextReaders-1:0]                   ctx_req_valid;
  logic        [NumContextReaders-1:0]                   ctx_req_ready;
  channel_t    [NumContextReaders-1:0]                   ctx_req_channel;
  context_t    [NumContextReaders-1:0]                   ctx_req_context;
  logic        [NumContextReaders-1:0][ContextWordW-1:0] ctx_req_word;
  logic        [NumContextReaders-1:0]                   ctx_rsp_valid;
  logic        [     ContextDataW-1:0]                   ctx_rsp_data;

  // Completions
  logic        [  NumComplSources-1:0]                   source_valid;
  logic        [  NumComplSources-1:0]                   source_ready;
  completion_t [  NumComplSources-1:0]                   source_data;
  logic        [  NumComplSources-1:0]                   queued_valid;
  logic        [  NumComplSources-1:0]                   queued_ready;
  completion_t [  NumComplSources-1:0]                   queued_data;
  logic                                                  compl_valid;
  logic        [  NumComplSources-1:0]                   compl_grant;
  logic        [     ComplSourceW-1:0]                   compl_index;
  completion_t                                           compl_data;
  logic                                                  compl_ready;
  logic        [      NumChannels-1:0]                   channel_compl_valid;
  logic        [      NumChannels-1:0]                   channel_compl_ready;

  // Events, ring and irq
  logic        [  NumEventSources-1:0]                   event_valid;
  event_t      [  NumEventSources-1:0]                   event_data;
  events_t     [      NumChannels-1:0]                   event_set;
  logic        [      NumChannels-1:0]                   commit_valid;
  logic        [      NumChannels-1:0]                   channel_irq;
  logic        [      NumChannels-1:0]                   channel_enable;
  logic        [      NumChannels-1:0][ QueueCountW-1:0] channel_desc_count;
  logic        [      NumChannels-1:0][ QueueCountW-1:0] channel_compl_count;
  logic        [      NumChannels-1:0][ QueueCountW-1:0] frames_in_flight;

  // Protection bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                  2:0]                   unused_prot;
  assign unused_prot = s_axil_awprot | s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI4-Lite front end
  fj_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .access_first  (access_first),
      .access_second (access_second),
      .access_write  (access_write),
      .access_global (access_global),
      .access_channel(access_channel),
      .access_word   (access_word),
      .access_data   (access_data),
      .access_strb   (access_strb),
      .write_error   (write_error),
      .read_data     (read_data)
  );

  // Global registers
  always_ff @(posedge clk) begin
    if (access_first) begin
      case (access_word)
        word_of(RegId):         global_data_q <= IdValue;
        word_of(RegVersion):    global_data_q <= VersionValue;
        word_of(RegIrqPending): global_data_q <= AxilDataW'(irq);
        word_of(RegCaps):       global_data_q <= RegCapsReset;
        default:                global_data_q <= '0;
      endcase
    end
  end

  // Final read select and write response
  always_comb begin
    read_data = access_global ? global_data_q : '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (access_channel[c]) read_data = channel_data[c];
    end
  end

  assign write_error = |(channel_error & access_channel);

  // Frame start
  assign start_valid = sched.start_valid;
  assign start_channel = sched.start_channel;
  assign start_context = sched.start_context;
  assign sched.start_ready = start_ready;
  assign start_fire = start_valid && start_ready;

  for (genvar c = 0; c < NumChannels; c++) begin : g_start_busy
    assign start_busy[c] = (start_valid && start_channel == channel_t'(c)) ||
        (snapshot_active && snapshot_channel == channel_t'(c));
  end

  always_comb begin
    snapshot_data = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (snapshot_channel == channel_t'(c)) snapshot_data = channel_snapshot[c];
    end
  end

  // Frame-context RAM
  for (genvar i = 0; i < NumContextReaders; i++) begin : g_reader
    assign ctx_req_valid[i] = ctx_rd[i].req_valid;
    assign ctx_req_channel[i] = ctx_rd[i].req_channel;
    assign ctx_req_context[i] = ctx_rd[i].req_context;
    assign ctx_req_word[i] = ctx_rd[i].req_word;
    assign ctx_rd[i].req_ready = ctx_req_ready[i];
    assign ctx_rd[i].rsp_valid = ctx_rsp_valid[i];
    assign ctx_rd[i].rsp_data = ctx_rsp_data;
  end

  fj_csr_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_channel   (start_channel),
      .start_context   (start_context),
      .snapshot_active (snapshot_active),
      .snapshot_channel(snapshot_channel),
      .snapshot_word   (snapshot_word),
      .snapshot_data   (snapshot_data),
      .req_valid       (ctx_req_valid),
      .req_ready       (ctx_req_ready),
      .req_channel     (ctx_req_channel),
      .req_context     (ctx_req_context),
      .req_word        (ctx_req_word),
      .rsp_valid       (ctx_rsp_valid),
      .rsp_data        (ctx_rsp_data)
  );

  // Completion sources, one push per cycle
  for (genvar i = 0; i < NumComplSources; i++) begin : g_compl_source
    assign source_valid[i] = completion[i].valid;
    // The cast keeps a lint of this module alone, where the port's type
    // parameter stays at its default, free of width warnings
    assign source_data[i] = completion_t'(completion[i].data);
    assign completion[i].ready = source_ready[i];

    fj_skid #(
        .WIDTH($bits(completion_t))
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (source_valid[i]),
        .in_ready (source_ready[i]),
        .in_data  (source_data[i]),
        .out_valid(queued_valid[i]),
        .out_ready(queued_ready[i]),
        .out_data (queued_data[i])
    );
  end

  fj_rr_arb #(
      .N(NumComplSources)
  ) u_compl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (queued_valid),
      .hold       (1'b0),
      .ready      (compl_ready),
      .grant_valid(compl_valid),
      .grant      (compl_grant),
      .grant_index(compl_index)
  );

  assign compl_data   = queued_data[compl_index];
  assign compl_ready  = channel_compl_ready[compl_data.channel];
  assign queued_ready = compl_grant & {NumComplSources{compl_ready}};

  for (genvar c = 0; c < NumChannels; c++) begin : g_compl_route
    assign channel_compl_valid[c] = compl_valid && compl_data.channel == channel_t'(c);
  end

  // Events
  for (genvar i = 0; i < NumEventSources; i++) begin : g_event_source
    assign event_valid[i] = event_in[i].valid;
    assign event_data[i]  = event_in[i].data;
  end

  always_comb begin
    event_set = '0;
    for (int i = 0; i < NumEventSources; i++) begin
      if (event_valid[i]) begin
        event_set[event_data[i].channel] = event_set[event_data[i].channel] | event_data[i].events;
      end
    end
  end

  // Channel banks
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign commit_valid[c] = ring.commit_valid && ring.commit_channel == channel_t'(c);

    fj_csr_channel u_channel (
        .clk             (clk),
        .rst_n           (rst_n),
        .access_first    (access_first),
        .access_commit   (access_second && access_write && access_channel[c]),
        .access_word     (access_word),
        .access_data     (access_data),
        .access_strb     (access_strb),
        .write_error     (channel_error[c]),
        .read_data       (channel_data[c]),
        .start_busy      (start_busy[c]),
        .start_fire      (start_fire && snapshot_channel == channel_t'(c)),
        .snapshot_word   (snapshot_word),
        .snapshot_data   (channel_snapshot[c]),
        .compl_valid     (channel_compl_valid[c]),
        .compl_ready     (channel_compl_ready[c]),
        .compl_data      (compl_data),
        .event_set       (event_set[c]),
        .commit_valid    (commit_valid[c]),
        .commit_pointer  (ring.commit_pointer),
        .read_pointer    (ring.read_pointer[c]),
        .write_pointer   (ring.write_pointer[c]),
        .threshold       (threshold[c]),
        .frames_in_flight(frames_in_flight[c]),
        .enable          (channel_enable[c]),
        .desc_count      (channel_desc_count[c]),
        .compl_count     (channel_compl_count[c]),
        .irq             (channel_irq[c])
    );
  end

  assign frames_in_flight = sched.frames_in_flight;
  assign sched.enable = channel_enable;
  assign sched.desc_count = channel_desc_count;
  assign sched.compl_count = channel_compl_count;
  assign sched.write_pointer = ring.write_pointer;

  // Each channel's interrupt comes from its own flop, low from the first edge in reset
  assign irq = channel_irq;

endmodule
