// Test top for fj_rate on fj_mem, with every interface on flat ports
module fj_rate_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frames whose blocks are coded
    input  logic                  coded_valid,
    output logic                  coded_ready,
    input  logic [  ChannelW-1:0] coded_channel,
    input  logic [  ContextW-1:0] coded_context,
    input  logic [TileIndexW-1:0] coded_tile_count,
    input  logic [  AxiAddrW-1:0] coded_base,
    input  logic                  coded_poisoned,

    // frame-context reads
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ChannelW-1:0] ctx_req_channel,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

    // decisions
    output logic                  decided_valid,
    input  logic                  decided_ready,
    output logic [  ChannelW-1:0] decided_channel,
    output logic [  ContextW-1:0] decided_context,
    output logic [TileIndexW-1:0] decided_tile_count,
    output logic [  AxiAddrW-1:0] decided_coded_base,
    output logic [           2:0] decided_status,
    output logic                  decided_coder_overflow,
    output logic                  decided_clip,

    // kept passes
    output logic                   keep_valid,
    input  logic                   keep_ready,
    output logic [   ChannelW-1:0] keep_channel,
    output logic [   ContextW-1:0] keep_context,
    output logic [ TileIndexW-1:0] keep_tile_index,
    output logic [BlockIndexW-1:0] keep_block_index,
    output logic [      PassW-1:0] keep_kept,
    output logic                   keep_tile_last,
    output logic                   keep_error,

    // feedback and poison
    output logic                feedback_valid,
    output logic [ChannelW-1:0] feedback_channel,
    output logic [        31:0] feedback_sequence,
    output logic [        31:0] feedback_coded_bytes,
    output logic [        31:0] feedback_final_bytes,
    output logic [         2:0] feedback_status,
    output logic                poison_valid,
    output logic [ChannelW-1:0] poison_channel,
    output logic [ContextW-1:0] poison_context,

    // completions leaving the output unit
    input logic                completion_valid,
    input logic                completion_ready,
    input logic [ChannelW-1:0] completion_channel,
    input logic [         2:0] completion_status,

    // sticky events of the units
    input logic [NumEventSources-1:0]               event_valid,
    input logic [NumEventSources-1:0][ChannelW-1:0] event_channel,
    input logic [NumEventSources-1:0][ContextW-1:0] event_context,
    input logic [NumEventSources-1:0]               event_clip,
    input logic [NumEventSources-1:0]               event_overflow,

    // AXI4 master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast
);

  fj_stream_if #(.T(frame_coded_t)) frame_coded ();
  fj_stream_if #(.T(frame_decision_t)) frame_decided ();
  fj_stream_if #(.T(block_keep_t)) block_keep ();
  fj_pulse_if #(.T(rate_feedback_t)) feedback ();
  fj_pulse_if #(.T(frame_ref_t)) poison ();
  fj_stream_if #(.T(completion_t)) completion ();
  fj_ctx_rd_if ctx_rd ();
  fj_event_if unit_event[NumEventSources] ();
  fj_mem_rd_if rd[NumReadClients] ();
  fj_mem_wr_if wr[NumWriteClients] ();

  // frame in
  frame_coded_t coded;

  always_comb begin
    coded            = '0;
    coded.channel    = coded_channel;
    coded.context_id = coded_context;
    coded.tile_count = coded_tile_count;
    coded.coded_base = coded_base;
    coded.poisoned   = coded_poisoned;
  end

  assign frame_coded.valid = coded_valid;
  assign frame_coded.data  = coded;
  assign coded_ready       = frame_coded.ready;

  // completion
  completion_t done;

  always_comb begin
    done         = '0;
    done.channel = completion_channel;
    done.status  = status_e'(completion_status);
  end

  assign completion.valid = completion_valid;
  assign completion.ready = completion_ready;
  assign completion.data  = done;

  // events
  for (genvar i = 0; i < NumEventSources; i++) begin : g_event
    event_t unit;

    always_comb begin
      unit                       = '0;
      unit.channel               = event_channel[i];
      unit.context_id            = event_context[i];
      unit.events.clip           = event_clip[i];
      unit.events.coder_overflow = event_overflow[i];
    end

    assign unit_event[i].valid = event_valid[i];
    assign unit_event[i].data  = unit;
  end

  // frame context
  assign ctx_req_valid          = ctx_rd.req_valid;
  assign ctx_req_channel        = ctx_rd.req_channel;
  assign ctx_req_context        = ctx_rd.req_context;
  assign ctx_req_word           = ctx_rd.req_word;
  assign ctx_rd.req_ready       = ctx_req_ready;
  assign ctx_rd.rsp_valid       = ctx_rsp_valid;
  assign ctx_rd.rsp_data        = ctx_rsp_data;

  // outputs
  assign decided_valid          = frame_decided.valid;
  assign frame_decided.ready    = decided_ready;
  assign decided_channel        = frame_decided.data.channel;
  assign decided_context        = frame_decided.data.context_id;
  assign decided_tile_count     = frame_decided.data.tile_count;
  assign decided_coded_base     = frame_decided.data.coded_base;
  assign decided_status         = frame_decided.data.status;
  assign decided_coder_overflow = frame_decided.data.coder_overflow;
  assign decided_clip           = frame_decided.data.clip;

  assign keep_valid             = block_keep.valid;
  assign block_keep.ready       = keep_ready;
  assign keep_channel           = block_keep.data.channel;
  assign keep_context           = block_keep.data.context_id;
  assign keep_tile_index        = block_keep.data.tile_index;
  assign keep_block_index       = block_keep.data.block_index;
  assign keep_kept              = block_keep.data.kept;
  assign keep_tile_last         = block_keep.data.tile_last;
  assign keep_error             = block_keep.data.error;

  assign feedback_valid         = feedback.valid;
  assign feedback_channel       = feedback.data.channel;
  assign feedback_sequence      = feedback.data.sequence_number;
  assign feedback_coded_bytes   = feedback.data.coded_bytes;
  assign feedback_final_bytes   = feedback.data.final_bytes;
  assign feedback_status        = feedback.data.status;
  assign poison_valid           = poison.valid;
  assign poison_channel         = poison.data.channel;
  assign poison_context         = poison.data.context_id;

  // unused memory clients
  for (genvar i = 0; i < NumReadClients; i++) begin : g_rd_idle
    if (i != ReadClientRate) begin : g_idle
      assign rd[i].ar_valid = 1'b0;
      assign rd[i].ar_addr  = '0;
      assign rd[i].ar_len   = '0;
      assign rd[i].ar_tag   = '0;
      assign rd[i].r_ready  = 1'b1;
    end
  end

  for (genvar i = 0; i < NumWriteClients; i++) begin : g_wr_idle
    assign wr[i].aw_valid = 1'b0;
    assign wr[i].aw_addr  = '0;
    assign wr[i].aw_len   = '0;
    assign wr[i].aw_tag   = '0;
    assign wr[i].w_valid  = 1'b0;
    assign wr[i].w_data   = '0;
    assign wr[i].w_strb   = '0;
    assign wr[i].w_last   = 1'b0;
    assign wr[i].b_ready  = 1'b1;
  end

  fj_rate u_rate (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_coded  (frame_coded),
      .ctx_rd       (ctx_rd),
      .mem_rd       (rd[ReadClientRate]),
      .frame_decided(frame_decided),
      .block_keep   (block_keep),
      .feedback     (feedback),
      .poison       (poison),
      .completion   (completion),
      .unit_event   (unit_event)
  );

  fj_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd           (rd),
      .wr           (wr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
