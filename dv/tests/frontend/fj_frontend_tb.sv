// Test top for the front end, fj_ingest to fj_dwt to fj_cbuild_spill on fj_mem
module fj_frontend_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tile commands in
    input  logic                         tile_in_valid,
    output logic                         tile_in_ready,
    input  logic [         ChannelW-1:0] tile_in_channel,
    input  logic [         ContextW-1:0] tile_in_context,
    input  logic [       TileIndexW-1:0] tile_in_tile_index,
    input  logic                         tile_in_first_tile,
    input  logic                         tile_in_last_tile,
    input  logic [                  1:0] tile_in_format,
    input  logic [                  1:0] tile_in_mct,
    input  logic                         tile_in_filter,
    input  logic [           LevelW-1:0] tile_in_levels,
    input  logic                         tile_in_block_32,
    input  logic [                  3:0] tile_in_depth,
    input  logic [           CoordW-1:0] tile_in_x0,
    input  logic [           CoordW-1:0] tile_in_y0,
    input  logic [           CoordW-1:0] tile_in_x1,
    input  logic [           CoordW-1:0] tile_in_y1,
    input  logic [           CoordW-1:0] tile_in_image_x0,
    input  logic [           CoordW-1:0] tile_in_image_y0,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr0,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr1,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr2,
    input  logic [          StrideW-1:0] tile_in_plane_stride0,
    input  logic [          StrideW-1:0] tile_in_plane_stride1,
    input  logic [          StrideW-1:0] tile_in_plane_stride2,
    input  logic [         AxiAddrW-1:0] tile_in_coef_base,
    input  logic [         AxiAddrW-1:0] tile_in_coded_base,
    output logic [$bits(tile_cmd_t)-1:0] tile_in_bits,

    // sample stream into fj_dwt
    output logic sample_valid,
    output logic sample_ready,
    output logic sample_second_valid,
    output logic sample_tile_last,

    // coefficient stream into fj_cbuild_spill
    output logic coef_valid,
    output logic coef_ready,
    output logic coef_tile_last,

    // read and write errors
    output logic                ingest_poison_valid,
    output logic [ChannelW-1:0] ingest_poison_channel,
    output logic [ContextW-1:0] ingest_poison_context,
    output logic                spill_poison_valid,
    output logic [ChannelW-1:0] spill_poison_channel,
    output logic [ContextW-1:0] spill_poison_context,

    // spill reports
    output logic                  progress_valid,
    output logic [  ChannelW-1:0] progress_channel,
    output logic [  ContextW-1:0] progress_context,
    output logic [TileIndexW-1:0] progress_tile_index,
    output logic [ComponentW-1:0] progress_component,
    output logic [    LevelW-1:0] progress_resolution,
    output logic [           1:0] progress_band,
    output logic [ TileHeightW:0] progress_rows_done,
    output logic                  spilled_valid,
    output logic [  ChannelW-1:0] spilled_channel,
    output logic [  ContextW-1:0] spilled_context,
    output logic [TileIndexW-1:0] spilled_tile_index,
    output logic                  event_valid,
    output logic [  ChannelW-1:0] event_channel,
    output logic [ NumEvents-1:0] event_bits,
    output logic                  dwt_event_valid,
    output logic [  ChannelW-1:0] dwt_event_channel,
    output logic [ NumEvents-1:0] dwt_event_bits,

    // frame-context reads
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ChannelW-1:0] ctx_req_channel,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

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

  fj_stream_if #(.T(tile_cmd_t)) tile_in ();
  fj_stream_if #(.T(tile_cmd_t)) ingest_tile ();
  fj_stream_if #(.T(sample_beat_t)) samples ();
  fj_stream_if #(.T(tile_cmd_t)) dwt_tile ();
  fj_stream_if #(.T(coef_beat_t)) coefs ();
  fj_pulse_if #(.T(frame_ref_t)) ingest_poison ();
  fj_pulse_if #(.T(frame_ref_t)) spill_poison ();
  fj_pulse_if #(.T(spill_progress_t)) progress ();
  fj_pulse_if #(.T(tile_ref_t)) tile_spilled ();
  fj_event_if event_out ();
  fj_event_if dwt_event ();
  fj_ctx_rd_if ctx_rd ();
  fj_mem_rd_if rd[NumReadClients] ();
  fj_mem_wr_if wr[NumWriteClients] ();

  // tile command fields
  tile_cmd_t command;

  always_comb begin
    command                 = '0;
    command.channel         = tile_in_channel;
    command.context_id      = tile_in_context;
    command.tile_index      = tile_in_tile_index;
    command.first_tile      = tile_in_first_tile;
    command.last_tile       = tile_in_last_tile;
    command.cfg.format      = format_e'(tile_in_format);
    command.cfg.mct         = mct_e'(tile_in_mct);
    command.cfg.filter      = filter_e'(tile_in_filter);
    command.cfg.levels      = tile_in_levels;
    command.cfg.block_32    = tile_in_block_32;
    command.cfg.depth       = tile_in_depth;
    command.x0              = tile_in_x0;
    command.y0              = tile_in_y0;
    command.x1              = tile_in_x1;
    command.y1              = tile_in_y1;
    command.image_x0        = tile_in_image_x0;
    command.image_y0        = tile_in_image_y0;
    command.plane_addr[0]   = tile_in_plane_addr0;
    command.plane_addr[1]   = tile_in_plane_addr1;
    command.plane_addr[2]   = tile_in_plane_addr2;
    command.plane_stride[0] = tile_in_plane_stride0;
    command.plane_stride[1] = tile_in_plane_stride1;
    command.plane_stride[2] = tile_in_plane_stride2;
    command.coef_base       = tile_in_coef_base;
    command.coded_base      = tile_in_coded_base;
  end

  assign tile_in.valid = tile_in_valid;
  assign tile_in.data = command;
  assign tile_in_ready = tile_in.ready;
  assign tile_in_bits = command;

  // stream taps
  assign sample_valid = samples.valid;
  assign sample_ready = samples.ready;
  assign sample_second_valid = samples.data.second_valid;
  assign sample_tile_last = samples.data.tile_last;
  assign coef_valid = coefs.valid;
  assign coef_ready = coefs.ready;
  assign coef_tile_last = coefs.data.tile_last;

  // reports
  assign ingest_poison_valid = ingest_poison.valid;
  assign ingest_poison_channel = ingest_poison.data.channel;
  assign ingest_poison_context = ingest_poison.data.context_id;
  assign spill_poison_valid = spill_poison.valid;
  assign spill_poison_channel = spill_poison.data.channel;
  assign spill_poison_context = spill_poison.data.context_id;
  assign progress_valid = progress.valid;
  assign progress_channel = progress.data.tile.channel;
  assign progress_context = progress.data.tile.context_id;
  assign progress_tile_index = progress.data.tile.tile_index;
  assign progress_component = progress.data.component;
  assign progress_resolution = progress.data.resolution;
  assign progress_band = progress.data.band;
  assign progress_rows_done = progress.data.rows_done;
  assign spilled_valid = tile_spilled.valid;
  assign spilled_channel = tile_spilled.data.channel;
  assign spilled_context = tile_spilled.data.context_id;
  assign spilled_tile_index = tile_spilled.data.tile_index;
  assign event_valid = event_out.valid;
  assign event_channel = event_out.data.channel;
  assign event_bits = event_out.data.events;
  assign dwt_event_valid = dwt_event.valid;
  assign dwt_event_channel = dwt_event.data.channel;
  assign dwt_event_bits = dwt_event.data.events;

  // frame-context reads
  assign ctx_req_valid = ctx_rd.req_valid;
  assign ctx_req_channel = ctx_rd.req_channel;
  assign ctx_req_context = ctx_rd.req_context;
  assign ctx_req_word = ctx_rd.req_word;
  assign ctx_rd.req_ready = ctx_req_ready;
  assign ctx_rd.rsp_valid = ctx_rsp_valid;
  assign ctx_rd.rsp_data = ctx_rsp_data;

  // unused memory clients
  for (genvar i = 0; i < NumReadClients; i++) begin : g_rd_idle
    if (i != ReadClientIngest) begin : g_idle
      assign rd[i].ar_valid = 1'b0;
      assign rd[i].ar_addr  = '0;
      assign rd[i].ar_len   = '0;
      assign rd[i].ar_tag   = '0;
      assign rd[i].r_ready  = 1'b1;
    end
  end

  for (genvar i = 0; i < NumWriteClients; i++) begin : g_wr_idle
    if (i != WriteClientSpill) begin : g_idle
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

  fj_ingest u_ingest (
      .clk       (clk),
      .rst_n     (rst_n),
      .tile_in   (tile_in),
      .mem_rd    (rd[ReadClientIngest]),
      .tile_out  (ingest_tile),
      .sample_out(samples),
      .poison    (ingest_poison)
  );

  fj_dwt u_dwt (
      .clk      (clk),
      .rst_n    (rst_n),
      .tile_in  (ingest_tile),
      .sample_in(samples),
      .tile_out (dwt_tile),
      .coef_out (coefs),
      .event_out(dwt_event)
  );

  fj_cbuild_spill u_spill (
      .clk         (clk),
      .rst_n       (rst_n),
      .tile_in     (dwt_tile),
      .coef_in     (coefs),
      .spill_wr    (wr[WriteClientSpill]),
      .ctx_rd      (ctx_rd),
      .progress    (progress),
      .tile_spilled(tile_spilled),
      .poison      (spill_poison),
      .event_out   (event_out)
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
