// Test top for fj_out on fj_mem, with every interface on flat ports
module fj_out_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // chunks
    input  logic                   chunk_valid,
    output logic                   chunk_ready,
    input  logic [            2:0] chunk_kind,
    input  logic [   ChannelW-1:0] chunk_channel,
    input  logic [   ContextW-1:0] chunk_context,
    input  logic [ TileIndexW-1:0] chunk_tile_index,
    input  logic [            2:0] chunk_status,
    input  logic                   chunk_coder_overflow,
    input  logic                   chunk_clip,
    input  logic [   AxiDataW-1:0] chunk_data,
    input  logic [ChunkCountW-1:0] chunk_count,

    // frame context
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ChannelW-1:0] ctx_req_channel,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

    // ring pointers, channel c in bits 32c + 31 to 32c
    input  logic [NumChannels*32-1:0] ring_read_pointer,
    input  logic [NumChannels*32-1:0] ring_write_pointer,
    output logic                      commit_valid,
    output logic [      ChannelW-1:0] commit_channel,
    output logic [              31:0] commit_pointer,

    // completions
    output logic                completion_valid,
    input  logic                completion_ready,
    output logic [ChannelW-1:0] completion_channel,
    output logic [        31:0] completion_tag,
    output logic [        31:0] completion_offset,
    output logic [        31:0] completion_length,
    output logic [         2:0] completion_status,
    output logic                completion_coder_overflow,
    output logic                completion_clip,

    // reports
    output logic                  drop_valid,
    output logic [  ChannelW-1:0] drop_channel,
    output logic [  ContextW-1:0] drop_context,
    output logic                  written_valid,
    output logic [  ChannelW-1:0] written_channel,
    output logic [  ContextW-1:0] written_context,
    output logic [TileIndexW-1:0] written_tile_index,
    output logic                  done_valid,
    output logic [  ChannelW-1:0] done_channel,
    output logic [  ContextW-1:0] done_context,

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

  fj_stream_if #(.T(out_chunk_t)) chunk ();
  fj_ctx_rd_if ctx_rd ();
  fj_ring_if ring ();
  fj_stream_if #(.T(completion_t)) completion ();
  fj_pulse_if #(.T(frame_ref_t)) ring_drop ();
  fj_pulse_if #(.T(tile_ref_t)) tile_written ();
  fj_pulse_if #(.T(frame_ref_t)) frame_done ();
  fj_mem_rd_if rd[NumReadClients] ();
  fj_mem_wr_if wr[NumWriteClients] ();

  // chunk
  out_chunk_t chunk_in;

  always_comb begin
    chunk_in                = '0;
    chunk_in.chunk          = chunk_kind_e'(chunk_kind);
    chunk_in.channel        = chunk_channel;
    chunk_in.context_id     = chunk_context;
    chunk_in.tile_index     = chunk_tile_index;
    chunk_in.status         = status_e'(chunk_status);
    chunk_in.coder_overflow = chunk_coder_overflow;
    chunk_in.clip           = chunk_clip;
    chunk_in.data           = chunk_data;
    chunk_in.count          = chunk_count;
  end

  assign chunk.valid               = chunk_valid;
  assign chunk.data                = chunk_in;
  assign chunk_ready               = chunk.ready;

  // frame context
  assign ctx_req_valid             = ctx_rd.req_valid;
  assign ctx_req_channel           = ctx_rd.req_channel;
  assign ctx_req_context           = ctx_rd.req_context;
  assign ctx_req_word              = ctx_rd.req_word;
  assign ctx_rd.req_ready          = ctx_req_ready;
  assign ctx_rd.rsp_valid          = ctx_rsp_valid;
  assign ctx_rd.rsp_data           = ctx_rsp_data;

  // ring
  assign ring.read_pointer         = ring_read_pointer;
  assign ring.write_pointer        = ring_write_pointer;
  assign commit_valid              = ring.commit_valid;
  assign commit_channel            = ring.commit_channel;
  assign commit_pointer            = ring.commit_pointer;

  // completions
  assign completion_valid          = completion.valid;
  assign completion.ready          = completion_ready;
  assign completion_channel        = completion.data.channel;
  assign completion_tag            = completion.data.tag;
  assign completion_offset         = completion.data.offset;
  assign completion_length         = completion.data.length;
  assign completion_status         = completion.data.status;
  assign completion_coder_overflow = completion.data.coder_overflow;
  assign completion_clip           = completion.data.clip;

  // reports
  assign drop_valid                = ring_drop.valid;
  assign drop_channel              = ring_drop.data.channel;
  assign drop_context              = ring_drop.data.context_id;
  assign written_valid             = tile_written.valid;
  assign written_channel           = tile_written.data.channel;
  assign written_context           = tile_written.data.context_id;
  assign written_tile_index        = tile_written.data.tile_index;
  assign done_valid                = frame_done.valid;
  assign done_channel              = frame_done.data.channel;
  assign done_context              = frame_done.data.context_id;

  // unused memory clients
  for (genvar i = 0; i < NumReadClients; i++) begin : g_rd_idle
    assign rd[i].ar_valid = 1'b0;
    assign rd[i].ar_addr  = '0;
    assign rd[i].ar_len   = '0;
    assign rd[i].ar_tag   = '0;
    assign rd[i].r_ready  = 1'b1;
  end

  for (genvar i = 0; i < NumWriteClients; i++) begin : g_wr_idle
    if (i != WriteClientOut) begin : g_idle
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
  end

  fj_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chunk       (chunk),
      .ctx_rd      (ctx_rd),
      .mem_wr      (wr[WriteClientOut]),
      .ring        (ring),
      .completion  (completion),
      .ring_drop   (ring_drop),
      .tile_written(tile_written),
      .frame_done  (frame_done)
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
