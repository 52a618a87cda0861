// Test top for fj_t2 on fj_mem, with every interface on flat ports
module fj_t2_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decided frames
    input  logic                  decided_valid,
    output logic                  decided_ready,
    input  logic [  ChannelW-1:0] decided_channel,
    input  logic [  ContextW-1:0] decided_context,
    input  logic [TileIndexW-1:0] decided_tile_count,
    input  logic [  AxiAddrW-1:0] decided_coded_base,
    input  logic [           2:0] decided_status,
    input  logic                  decided_coder_overflow,
    input  logic                  decided_clip,

    // kept counts
    input  logic                   keep_valid,
    output logic                   keep_ready,
    input  logic [   ChannelW-1:0] keep_channel,
    input  logic [   ContextW-1:0] keep_context,
    input  logic [ TileIndexW-1:0] keep_tile_index,
    input  logic [BlockIndexW-1:0] keep_block_index,
    input  logic [      PassW-1:0] keep_kept,
    input  logic                   keep_error,
    input  logic                   keep_tile_last,

    // frame-context reads
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ChannelW-1:0] ctx_req_channel,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

    // ring drops
    input logic                ring_drop_valid,
    input logic [ChannelW-1:0] ring_drop_channel,
    input logic [ContextW-1:0] ring_drop_context,

    // chunks
    output logic                   chunk_valid,
    input  logic                   chunk_ready,
    output logic [            2:0] chunk_kind,
    output logic [   ChannelW-1:0] chunk_channel,
    output logic [   ContextW-1:0] chunk_context,
    output logic [ TileIndexW-1:0] chunk_tile_index,
    output logic [            2:0] chunk_status,
    output logic                   chunk_coder_overflow,
    output logic                   chunk_clip,
    output logic [   AxiDataW-1:0] chunk_data,
    output logic [ChunkCountW-1:0] chunk_count,

    // byte runs of the body path, for traces
    output logic                segment_taken,
    output logic [AxiAddrW-1:0] segment_address,
    output logic [AxiAddrW-1:0] segment_length,
    output logic                segment_packet_end,
    output logic                header_busy,

    // poison reports
    output logic                poison_valid,
    output logic [ChannelW-1:0] poison_channel,
    output logic [ContextW-1:0] poison_context,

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

  fj_stream_if #(.T(frame_decision_t)) frame_decided ();
  fj_stream_if #(.T(block_keep_t)) block_keep ();
  fj_ctx_rd_if ctx_rd ();
  fj_pulse_if #(.T(frame_ref_t)) ring_drop ();
  fj_stream_if #(.T(out_chunk_t)) chunk ();
  fj_pulse_if #(.T(frame_ref_t)) poison ();
  fj_mem_rd_if rd[NumReadClients] ();
  fj_mem_wr_if wr[NumWriteClients] ();

  // inputs
  assign frame_decided.valid = decided_valid;
  assign frame_decided.data = '{
          channel: decided_channel,
          context_id: decided_context,
          tile_count: decided_tile_count,
          coded_base: decided_coded_base,
          status: status_e'(decided_status),
          coder_overflow: decided_coder_overflow,
          clip: decided_clip
      };
  assign decided_ready = frame_decided.ready;

  assign block_keep.valid = keep_valid;
  assign block_keep.data = '{
          channel: keep_channel,
          context_id: keep_context,
          tile_index: keep_tile_index,
          block_index: keep_block_index,
          kept: keep_kept,
          error: keep_error,
          tile_last: keep_tile_last
      };
  assign keep_ready = block_keep.ready;

  assign ctx_req_valid = ctx_rd.req_valid;
  assign ctx_req_channel = ctx_rd.req_channel;
  assign ctx_req_context = ctx_rd.req_context;
  assign ctx_req_word = ctx_rd.req_word;
  assign ctx_rd.req_ready = ctx_req_ready;
  assign ctx_rd.rsp_valid = ctx_rsp_valid;
  assign ctx_rd.rsp_data = ctx_rsp_data;

  assign ring_drop.valid = ring_drop_valid;
  assign ring_drop.data = '{channel: ring_drop_channel, context_id: ring_drop_context};

  // outputs
  assign chunk_valid = chunk.valid;
  assign chunk.ready = chunk_ready;
  assign chunk_kind = chunk.data.chunk;
  assign chunk_channel = chunk.data.channel;
  assign chunk_context = chunk.data.context_id;
  assign chunk_tile_index = chunk.data.tile_index;
  assign chunk_status = chunk.data.status;
  assign chunk_coder_overflow = chunk.data.coder_overflow;
  assign chunk_clip = chunk.data.clip;
  assign chunk_data = chunk.data.data;
  assign chunk_count = chunk.data.count;

  assign segment_taken = u_t2.segment_valid && u_t2.segment_ready;
  assign segment_address = u_t2.segment.address;
  assign segment_length = u_t2.segment.length;
  assign segment_packet_end = u_t2.segment.packet_end;
  assign header_busy = u_t2.meta_valid || !u_t2.meta_ready;

  assign poison_valid = poison.valid;
  assign poison_channel = poison.data.channel;
  assign poison_context = poison.data.context_id;

  fj_t2 u_t2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_decided(frame_decided),
      .block_keep   (block_keep),
      .ctx_rd       (ctx_rd),
      .mem_rd       (rd[ReadClientT2]),
      .ring_drop    (ring_drop),
      .chunk        (chunk),
      .poison       (poison)
  );

  // idle clients
  for (genvar i = 0; i < NumReadClients; i++) begin : g_rd_idle
    if (i != ReadClientT2) begin : g_idle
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
