// Test top for fj_cbuild on fj_mem, with every interface on flat ports
module fj_cbuild_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tile commands
    input  logic                  tile_in_valid,
    output logic                  tile_in_ready,
    input  logic [  ChannelW-1:0] tile_in_channel,
    input  logic [  ContextW-1:0] tile_in_context,
    input  logic [TileIndexW-1:0] tile_in_tile_index,
    input  logic                  tile_in_first_tile,
    input  logic                  tile_in_last_tile,
    input  logic [           1:0] tile_in_format,
    input  logic [           1:0] tile_in_mct,
    input  logic                  tile_in_filter,
    input  logic [    LevelW-1:0] tile_in_levels,
    input  logic                  tile_in_block_32,
    input  logic [           3:0] tile_in_depth,
    input  logic [    CoordW-1:0] tile_in_x0,
    input  logic [    CoordW-1:0] tile_in_y0,
    input  logic [    CoordW-1:0] tile_in_x1,
    input  logic [    CoordW-1:0] tile_in_y1,
    input  logic [    CoordW-1:0] tile_in_image_x0,
    input  logic [    CoordW-1:0] tile_in_image_y0,
    input  logic [  AxiAddrW-1:0] tile_in_coef_base,
    input  logic [  AxiAddrW-1:0] tile_in_coded_base,

    // coefficient beats
    input  logic                   coef_in_valid,
    output logic                   coef_in_ready,
    input  logic [      CoefW-1:0] coef_in_first,
    input  logic [      CoefW-1:0] coef_in_second,
    input  logic                   coef_in_second_valid,
    input  logic [ ComponentW-1:0] coef_in_component,
    input  logic [     LevelW-1:0] coef_in_resolution,
    input  logic [            1:0] coef_in_band,
    input  logic [ TileWidthW-1:0] coef_in_x,
    input  logic [TileHeightW-1:0] coef_in_y,
    input  logic                   coef_in_row_last,
    input  logic                   coef_in_band_last,
    input  logic                   coef_in_tile_last,

    // frame-context reads
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ChannelW-1:0] ctx_req_channel,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

    // slots
    output logic [NumChannels-1:0] slot_request,
    input  logic                   grant_valid,
    output logic                   grant_ready,
    input  logic [   ChannelW-1:0] grant_channel,
    input  logic [      SlotW-1:0] grant_slot,

    // fill port 0
    output logic                   start0_valid,
    output logic [   ChannelW-1:0] start0_channel,
    output logic [   ContextW-1:0] start0_context,
    output logic [ TileIndexW-1:0] start0_tile_index,
    output logic [BlockIndexW-1:0] start0_block_index,
    output logic                   start0_tile_last_block,
    output logic [      SlotW-1:0] start0_slot,
    output logic [ ComponentW-1:0] start0_component,
    output logic [     LevelW-1:0] start0_resolution,
    output logic [            1:0] start0_band,
    output logic [  BlockDimW-1:0] start0_width,
    output logic [  BlockDimW-1:0] start0_height,
    output logic [   AxiAddrW-1:0] start0_record_addr,
    output logic                   fill0_valid,
    output logic [  SlotCoefW-1:0] fill0_upper,
    output logic [  SlotCoefW-1:0] fill0_lower,
    output logic                   fill0_block_end,
    output logic [     PlaneW-1:0] fill0_num_planes,

    // fill port 1
    output logic                   start1_valid,
    output logic [   ChannelW-1:0] start1_channel,
    output logic [   ContextW-1:0] start1_context,
    output logic [ TileIndexW-1:0] start1_tile_index,
    output logic [BlockIndexW-1:0] start1_block_index,
    output logic                   start1_tile_last_block,
    output logic [      SlotW-1:0] start1_slot,
    output logic [ ComponentW-1:0] start1_component,
    output logic [     LevelW-1:0] start1_resolution,
    output logic [            1:0] start1_band,
    output logic [  BlockDimW-1:0] start1_width,
    output logic [  BlockDimW-1:0] start1_height,
    output logic [   AxiAddrW-1:0] start1_record_addr,
    output logic                   fill1_valid,
    output logic [  SlotCoefW-1:0] fill1_upper,
    output logic [  SlotCoefW-1:0] fill1_lower,
    output logic                   fill1_block_end,
    output logic [     PlaneW-1:0] fill1_num_planes,

    // coder reads
    input  logic [NumCoders-1:0]                rd_req_valid,
    input  logic [NumCoders-1:0][    SlotW-1:0] rd_req_slot,
    input  logic [NumCoders-1:0][SlotAddrW-1:0] rd_req_addr,
    output logic                                rd0_rsp_valid,
    output logic [SlotWordW-1:0]                rd0_rsp_data,
    output logic                                rd1_rsp_valid,
    output logic [SlotWordW-1:0]                rd1_rsp_data,
    output logic                                rd2_rsp_valid,
    output logic [SlotWordW-1:0]                rd2_rsp_data,
    output logic                                rd3_rsp_valid,
    output logic [SlotWordW-1:0]                rd3_rsp_data,
    output logic                                rd4_rsp_valid,
    output logic [SlotWordW-1:0]                rd4_rsp_data,
    output logic                                rd5_rsp_valid,
    output logic [SlotWordW-1:0]                rd5_rsp_data,

    // reports
    output logic                  done_valid,
    output logic [  ChannelW-1:0] done_channel,
    output logic [  ContextW-1:0] done_context,
    output logic [TileIndexW-1:0] done_tile_index,
    output logic                  poison_spill_valid,
    output logic [  ChannelW-1:0] poison_spill_channel,
    output logic [  ContextW-1:0] poison_spill_context,
    output logic                  poison_readback_valid,
    output logic [  ChannelW-1:0] poison_readback_channel,
    output logic [  ContextW-1:0] poison_readback_context,
    output logic                  event_valid,
    output logic [  ChannelW-1:0] event_channel,
    output logic [ NumEvents-1:0] event_bits,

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
  fj_stream_if #(.T(coef_beat_t)) coef_in ();
  fj_stream_if #(.T(slot_grant_t)) slot_grant ();
  fj_pulse_if #(.T(block_info_t)) fill_start[2] ();
  fj_pulse_if #(.T(fill_beat_t)) fill[2] ();
  fj_slot_rd_if slot_rd[NumCoders] ();
  fj_pulse_if #(.T(tile_ref_t)) readback_done ();
  fj_pulse_if #(.T(frame_ref_t)) poison_spill ();
  fj_pulse_if #(.T(frame_ref_t)) poison_readback ();
  fj_event_if event_out ();
  fj_ctx_rd_if ctx_rd ();
  fj_mem_rd_if rd[NumReadClients] ();
  fj_mem_wr_if wr[NumWriteClients] ();

  // tile command
  tile_cmd_t command;

  always_comb begin
    command              = '0;
    command.channel      = tile_in_channel;
    command.context_id   = tile_in_context;
    command.tile_index   = tile_in_tile_index;
    command.first_tile   = tile_in_first_tile;
    command.last_tile    = tile_in_last_tile;
    command.cfg.format   = format_e'(tile_in_format);
    command.cfg.mct      = mct_e'(tile_in_mct);
    command.cfg.filter   = filter_e'(tile_in_filter);
    command.cfg.levels   = tile_in_levels;
    command.cfg.block_32 = tile_in_block_32;
    command.cfg.depth    = tile_in_depth;
    command.x0           = tile_in_x0;
    command.y0           = tile_in_y0;
    command.x1           = tile_in_x1;
    command.y1           = tile_in_y1;
    command.image_x0     = tile_in_image_x0;
    command.image_y0     = tile_in_image_y0;
    command.coef_base    = tile_in_coef_base;
    command.coded_base   = tile_in_coded_base;
  end

  assign tile_in.valid = tile_in_valid;
  assign tile_in.data  = command;
  assign tile_in_ready = tile_in.ready;

  // coefficient beat
  coef_beat_t beat;

  always_comb begin
    beat              = '0;
    beat.coef[0]      = coef_in_first;
    beat.coef[1]      = coef_in_second;
    beat.second_valid = coef_in_second_valid;
    beat.component    = coef_in_component;
    beat.resolution   = coef_in_resolution;
    beat.band         = band_e'(coef_in_band);
    beat.x            = coef_in_x;
    beat.y            = coef_in_y;
    beat.row_last     = coef_in_row_last;
    beat.band_last    = coef_in_band_last;
    beat.tile_last    = coef_in_tile_last;
  end

  assign coef_in.valid = coef_in_valid;
  assign coef_in.data = beat;
  assign coef_in_ready = coef_in.ready;

  // frame-context reads
  assign ctx_req_valid = ctx_rd.req_valid;
  assign ctx_req_channel = ctx_rd.req_channel;
  assign ctx_req_context = ctx_rd.req_context;
  assign ctx_req_word = ctx_rd.req_word;
  assign ctx_rd.req_ready = ctx_req_ready;
  assign ctx_rd.rsp_valid = ctx_rsp_valid;
  assign ctx_rd.rsp_data = ctx_rsp_data;

  // slot grants
  assign slot_grant.valid = grant_valid;
  assign slot_grant.data.channel = grant_channel;
  assign slot_grant.data.slot = grant_slot;
  assign grant_ready = slot_grant.ready;

  assign start0_valid = fill_start[0].valid;
  assign start0_channel = fill_start[0].data.channel;
  assign start0_context = fill_start[0].data.context_id;
  assign start0_tile_index = fill_start[0].data.tile_index;
  assign start0_block_index = fill_start[0].data.block_index;
  assign start0_tile_last_block = fill_start[0].data.tile_last_block;
  assign start0_slot = fill_start[0].data.slot;
  assign start0_component = fill_start[0].data.component;
  assign start0_resolution = fill_start[0].data.resolution;
  assign start0_band = fill_start[0].data.band;
  assign start0_width = fill_start[0].data.width;
  assign start0_height = fill_start[0].data.height;
  assign start0_record_addr = fill_start[0].data.record_addr;
  assign fill0_valid = fill[0].valid;
  assign fill0_upper = fill[0].data.coef[0];
  assign fill0_lower = fill[0].data.coef[1];
  assign fill0_block_end = fill[0].data.block_last;
  assign fill0_num_planes = fill[0].data.num_planes;

  assign start1_valid = fill_start[1].valid;
  assign start1_channel = fill_start[1].data.channel;
  assign start1_context = fill_start[1].data.context_id;
  assign start1_tile_index = fill_start[1].data.tile_index;
  assign start1_block_index = fill_start[1].data.block_index;
  assign start1_tile_last_block = fill_start[1].data.tile_last_block;
  assign start1_slot = fill_start[1].data.slot;
  assign start1_component = fill_start[1].data.component;
  assign start1_resolution = fill_start[1].data.resolution;
  assign start1_band = fill_start[1].data.band;
  assign start1_width = fill_start[1].data.width;
  assign start1_height = fill_start[1].data.height;
  assign start1_record_addr = fill_start[1].data.record_addr;
  assign fill1_valid = fill[1].valid;
  assign fill1_upper = fill[1].data.coef[0];
  assign fill1_lower = fill[1].data.coef[1];
  assign fill1_block_end = fill[1].data.block_last;
  assign fill1_num_planes = fill[1].data.num_planes;

  // coder read ports
  for (genvar c = 0; c < NumCoders; c++) begin : g_coder
    assign slot_rd[c].req_valid = rd_req_valid[c];
    assign slot_rd[c].req_slot  = rd_req_slot[c];
    assign slot_rd[c].req_addr  = rd_req_addr[c];
  end

  assign rd0_rsp_valid = slot_rd[0].rsp_valid;
  assign rd0_rsp_data = slot_rd[0].rsp_data;
  assign rd1_rsp_valid = slot_rd[1].rsp_valid;
  assign rd1_rsp_data = slot_rd[1].rsp_data;
  assign rd2_rsp_valid = slot_rd[2].rsp_valid;
  assign rd2_rsp_data = slot_rd[2].rsp_data;
  assign rd3_rsp_valid = slot_rd[3].rsp_valid;
  assign rd3_rsp_data = slot_rd[3].rsp_data;
  assign rd4_rsp_valid = slot_rd[4].rsp_valid;
  assign rd4_rsp_data = slot_rd[4].rsp_data;
  assign rd5_rsp_valid = slot_rd[5].rsp_valid;
  assign rd5_rsp_data = slot_rd[5].rsp_data;

  // reports
  assign done_valid = readback_done.valid;
  assign done_channel = readback_done.data.channel;
  assign done_context = readback_done.data.context_id;
  assign done_tile_index = readback_done.data.tile_index;
  assign poison_spill_valid = poison_spill.valid;
  assign poison_spill_channel = poison_spill.data.channel;
  assign poison_spill_context = poison_spill.data.context_id;
  assign poison_readback_valid = poison_readback.valid;
  assign poison_readback_channel = poison_readback.data.channel;
  assign poison_readback_context = poison_readback.data.context_id;
  assign event_valid = event_out.valid;
  assign event_channel = event_out.data.channel;
  assign event_bits = event_out.data.events;

  // unused memory clients
  for (genvar i = 0; i < NumReadClients; i++) begin : g_rd_idle
    if (i != ReadClientReadback) begin : g_idle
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

  fj_cbuild u_cbuild (
      .clk            (clk),
      .rst_n          (rst_n),
      .tile_in        (tile_in),
      .coef_in        (coef_in),
      .spill_wr       (wr[WriteClientSpill]),
      .readback_rd    (rd[ReadClientReadback]),
      .ctx_rd         (ctx_rd),
      .slot_request   (slot_request),
      .slot_grant     (slot_grant),
      .fill_start     (fill_start),
      .fill           (fill),
      .slot_rd        (slot_rd),
      .readback_done  (readback_done),
      .poison_spill   (poison_spill),
      .poison_readback(poison_readback),
      .event_out      (event_out)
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
