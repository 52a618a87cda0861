// Test top for fj_sched with the register file: flat ports for the C++ harness
module fj_sched_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    output logic [NumChannels-1:0] irq,

    // channel state and frame start, observed
    output logic [NumChannels-1:0]                  mon_enable,
    output logic [NumChannels-1:0][QueueCountW-1:0] mon_desc_count,
    output logic [NumChannels-1:0][QueueCountW-1:0] mon_compl_count,
    output logic [NumChannels-1:0][QueueCountW-1:0] mon_frames_in_flight,
    output logic                                    mon_start_valid,
    output logic                                    mon_start_ready,
    output logic [   ChannelW-1:0]                  mon_start_channel,
    output logic [   ContextW-1:0]                  mon_start_context,

    // completions of fj_sched, observed on their way into the register file
    output logic                mon_compl_valid,
    output logic                mon_compl_ready,
    output logic [ChannelW-1:0] mon_compl_channel,
    output logic [        31:0] mon_compl_tag,
    output logic [        31:0] mon_compl_offset,
    output logic [        31:0] mon_compl_length,
    output logic [         2:0] mon_compl_status,

    // completions of the output stage, from the harness
    input  logic                out_compl_valid,
    output logic                out_compl_ready,
    input  logic [ChannelW-1:0] out_compl_channel,
    input  logic [        31:0] out_compl_tag,
    input  logic [        31:0] out_compl_offset,
    input  logic [        31:0] out_compl_length,
    input  logic [         2:0] out_compl_status,

    // admitted tiles
    output logic                                   tile_valid,
    input  logic                                   tile_ready,
    output logic [     ChannelW-1:0]               tile_channel,
    output logic [     ContextW-1:0]               tile_context,
    output logic [   TileIndexW-1:0]               tile_index,
    output logic                                   tile_first,
    output logic                                   tile_last_tile,
    output logic [              1:0]               tile_format,
    output logic [              1:0]               tile_mct,
    output logic                                   tile_filter,
    output logic [       LevelW-1:0]               tile_levels,
    output logic                                   tile_block_32,
    output logic [              3:0]               tile_depth,
    output logic [       CoordW-1:0]               tile_x0,
    output logic [       CoordW-1:0]               tile_y0,
    output logic [       CoordW-1:0]               tile_x1,
    output logic [       CoordW-1:0]               tile_y1,
    output logic [       CoordW-1:0]               tile_image_x0,
    output logic [       CoordW-1:0]               tile_image_y0,
    output logic [NumComponents-1:0][AxiAddrW-1:0] tile_plane_addr,
    output logic [NumComponents-1:0][ StrideW-1:0] tile_plane_stride,
    output logic [     AxiAddrW-1:0]               tile_coef_base,
    output logic [     AxiAddrW-1:0]               tile_coded_base,

    // read-back side
    input  logic [NumChannels-1:0] slot_request,
    output logic                   grant_valid,
    input  logic                   grant_ready,
    output logic [   ChannelW-1:0] grant_channel,
    output logic [      SlotW-1:0] grant_slot,

    input logic                  readback_valid,
    input logic [  ChannelW-1:0] readback_channel,
    input logic [  ContextW-1:0] readback_context,
    input logic [TileIndexW-1:0] readback_tile,

    input  logic                               block_valid,
    output logic                               block_ready,
    input  logic [   ChannelW-1:0]             block_channel,
    input  logic [   ContextW-1:0]             block_context,
    input  logic [ TileIndexW-1:0]             block_tile,
    input  logic [BlockIndexW-1:0]             block_index,
    input  logic [      SlotW-1:0]             block_slot,
    input  logic [            1:0]             block_band,
    input  logic [  BlockDimW-1:0]             block_width,
    input  logic [  BlockDimW-1:0]             block_height,
    input  logic [     PlaneW-1:0]             block_num_planes,
    input  logic [     PlaneW-1:0]             block_zero_planes,
    input  logic [  MaxLayers-1:0][ PassW-1:0] block_layer_passes,
    input  logic [       JobW-1:0]             block_job_count,
    input  logic [    MaxJobs-1:0][PlaneW-1:0] block_job_plane_count,
    input  logic [    MaxJobs-1:0][ WorkW-1:0] block_job_work,
    input  logic [   AxiAddrW-1:0]             block_record_addr,

    // coder jobs, one lane per coder
    output logic [NumCoders-1:0]                             job_valid,
    input  logic [NumCoders-1:0]                             job_ready,
    output logic [NumCoders-1:0][   ChannelW-1:0]            job_channel,
    output logic [NumCoders-1:0][   ContextW-1:0]            job_context,
    output logic [NumCoders-1:0][ TileIndexW-1:0]            job_tile,
    output logic [NumCoders-1:0][BlockIndexW-1:0]            job_block,
    output logic [NumCoders-1:0][      SlotW-1:0]            job_slot,
    output logic [NumCoders-1:0][  BlockTagW-1:0]            job_tag,
    output logic [NumCoders-1:0][            1:0]            job_band,
    output logic [NumCoders-1:0][  BlockDimW-1:0]            job_width,
    output logic [NumCoders-1:0][  BlockDimW-1:0]            job_height,
    output logic [NumCoders-1:0][     PlaneW-1:0]            job_num_planes,
    output logic [NumCoders-1:0][     PlaneW-1:0]            job_zero_planes,
    output logic [NumCoders-1:0][       JobW-1:0]            job_index,
    output logic [NumCoders-1:0]                             job_last_job,
    output logic [NumCoders-1:0][     PlaneW-1:0]            job_top_plane,
    output logic [NumCoders-1:0][     PlaneW-1:0]            job_plane_count,
    output logic [NumCoders-1:0][  MaxLayers-1:0][PassW-1:0] job_layer_passes,
    output logic [NumCoders-1:0][      WorkW-1:0]            job_work,
    output logic [NumCoders-1:0][   AxiAddrW-1:0]            job_record_addr,

    // last fetch reports, one lane per coder
    input logic [NumCoders-1:0]                fetched_valid,
    input logic [NumCoders-1:0][    SlotW-1:0] fetched_slot,
    input logic [NumCoders-1:0][BlockTagW-1:0] fetched_tag,
    input logic [NumCoders-1:0]                fetched_last,

    // coded-area space and job completion
    input  logic                              alloc_req_valid,
    output logic                              alloc_req_ready,
    input  logic [     CoderW-1:0]            alloc_req_coder,
    input  logic [   ChannelW-1:0]            alloc_req_channel,
    input  logic [   ContextW-1:0]            alloc_req_context,
    input  logic [ TileIndexW-1:0]            alloc_req_tile,
    input  logic [           31:0]            alloc_req_bytes,
    output logic                              alloc_rsp_valid,
    output logic [   AxiAddrW-1:0]            alloc_rsp_addr,
    input  logic                              done_valid,
    output logic                              done_ready,
    input  logic [     CoderW-1:0]            done_coder,
    input  logic                              done_error,
    input  logic [   ChannelW-1:0]            done_channel,
    input  logic [   ContextW-1:0]            done_context,
    input  logic [ TileIndexW-1:0]            done_tile,
    input  logic [BlockIndexW-1:0]            done_block,
    input  logic [      SlotW-1:0]            done_slot,
    input  logic [  BlockTagW-1:0]            done_tag,
    input  logic [            1:0]            done_band,
    input  logic [  BlockDimW-1:0]            done_width,
    input  logic [  BlockDimW-1:0]            done_height,
    input  logic [     PlaneW-1:0]            done_num_planes,
    input  logic [     PlaneW-1:0]            done_zero_planes,
    input  logic [       JobW-1:0]            done_index,
    input  logic                              done_last,
    input  logic [     PlaneW-1:0]            done_top_plane,
    input  logic [     PlaneW-1:0]            done_plane_count,
    input  logic [  MaxLayers-1:0][PassW-1:0] done_layer_passes,
    input  logic [      WorkW-1:0]            done_work,
    input  logic [   AxiAddrW-1:0]            done_record_addr,

    // frames for rate control
    output logic                  coded_valid,
    input  logic                  coded_ready,
    output logic [  ChannelW-1:0] coded_channel,
    output logic [  ContextW-1:0] coded_context,
    output logic [TileIndexW-1:0] coded_tile_count,
    output logic [  AxiAddrW-1:0] coded_base,
    output logic                  coded_poisoned,

    // output stage reports
    input logic                  written_valid,
    input logic [  ChannelW-1:0] written_channel,
    input logic [  ContextW-1:0] written_context,
    input logic [TileIndexW-1:0] written_tile,
    input logic                  frame_done_valid,
    input logic [  ChannelW-1:0] frame_done_channel,
    input logic [  ContextW-1:0] frame_done_context,

    // frame poison reports
    input logic [NumPoisonSources-1:0]               poison_valid,
    input logic [NumPoisonSources-1:0][ChannelW-1:0] poison_channel,
    input logic [NumPoisonSources-1:0][ContextW-1:0] poison_context
);

  fj_csr_sched_if csr_sched ();
  fj_ctx_rd_if ctx_rd[NumContextReaders] ();
  fj_event_if event_in[NumEventSources] ();
  fj_stream_if #(.T(completion_t)) completion[NumComplSources] ();
  fj_ring_if ring ();

  fj_stream_if #(.T(tile_cmd_t)) tile_out ();
  fj_stream_if #(.T(slot_grant_t)) slot_grant ();
  fj_pulse_if #(.T(tile_ref_t)) readback_done ();
  fj_stream_if #(.T(block_ready_t)) block_in ();
  fj_stream_if #(.T(job_t)) job[NumCoders] ();
  fj_pulse_if #(.T(job_fetched_t)) fetched[NumCoders] ();
  fj_alloc_if alloc ();
  fj_stream_if #(.T(frame_coded_t)) frame_coded ();
  fj_pulse_if #(.T(tile_ref_t)) tile_written ();
  fj_pulse_if #(.T(frame_ref_t)) frame_done ();
  fj_pulse_if #(.T(frame_ref_t)) poison[NumPoisonSources] ();

  // channel state and frame start
  assign mon_enable = csr_sched.enable;
  assign mon_desc_count = csr_sched.desc_count;
  assign mon_compl_count = csr_sched.compl_count;
  assign mon_frames_in_flight = csr_sched.frames_in_flight;
  assign mon_start_valid = csr_sched.start_valid;
  assign mon_start_ready = csr_sched.start_ready;
  assign mon_start_channel = csr_sched.start_channel;
  assign mon_start_context = csr_sched.start_context;

  // unused context readers, event sources and ring commits
  for (genvar i = 0; i < NumContextReaders; i++) begin : g_ctx_idle
    if (i != ContextReaderSched) begin : g_idle
      assign ctx_rd[i].req_valid = 1'b0;
      assign ctx_rd[i].req_channel = '0;
      assign ctx_rd[i].req_context = '0;
      assign ctx_rd[i].req_word = '0;
    end
  end

  for (genvar i = 0; i < NumEventSources; i++) begin : g_event_idle
    assign event_in[i].valid = 1'b0;
    assign event_in[i].data  = '0;
  end

  assign ring.commit_valid = 1'b0;
  assign ring.commit_channel = '0;
  assign ring.commit_pointer = '0;

  // completions
  assign mon_compl_valid = completion[ComplSourceSched].valid;
  assign mon_compl_ready = completion[ComplSourceSched].ready;
  assign mon_compl_channel = completion[ComplSourceSched].data.channel;
  assign mon_compl_tag = completion[ComplSourceSched].data.tag;
  assign mon_compl_offset = completion[ComplSourceSched].data.offset;
  assign mon_compl_length = completion[ComplSourceSched].data.length;
  assign mon_compl_status = completion[ComplSourceSched].data.status;

  assign completion[ComplSourceOut].valid = out_compl_valid;
  assign completion[ComplSourceOut].data.channel = out_compl_channel;
  assign completion[ComplSourceOut].data.tag = out_compl_tag;
  assign completion[ComplSourceOut].data.offset = out_compl_offset;
  assign completion[ComplSourceOut].data.length = out_compl_length;
  assign completion[ComplSourceOut].data.status = status_e'(out_compl_status);
  assign completion[ComplSourceOut].data.coder_overflow = 1'b0;
  assign completion[ComplSourceOut].data.clip = 1'b0;
  assign out_compl_ready = completion[ComplSourceOut].ready;

  // tiles
  assign tile_valid = tile_out.valid;
  assign tile_out.ready = tile_ready;
  assign tile_channel = tile_out.data.channel;
  assign tile_context = tile_out.data.context_id;
  assign tile_index = tile_out.data.tile_index;
  assign tile_first = tile_out.data.first_tile;
  assign tile_last_tile = tile_out.data.last_tile;
  assign tile_format = tile_out.data.cfg.format;
  assign tile_mct = tile_out.data.cfg.mct;
  assign tile_filter = tile_out.data.cfg.filter;
  assign tile_levels = tile_out.data.cfg.levels;
  assign tile_block_32 = tile_out.data.cfg.block_32;
  assign tile_depth = tile_out.data.cfg.depth;
  assign tile_x0 = tile_out.data.x0;
  assign tile_y0 = tile_out.data.y0;
  assign tile_x1 = tile_out.data.x1;
  assign tile_y1 = tile_out.data.y1;
  assign tile_image_x0 = tile_out.data.image_x0;
  assign tile_image_y0 = tile_out.data.image_y0;
  assign tile_plane_addr = tile_out.data.plane_addr;
  assign tile_plane_stride = tile_out.data.plane_stride;
  assign tile_coef_base = tile_out.data.coef_base;
  assign tile_coded_base = tile_out.data.coded_base;

  // slots and read-back
  assign grant_valid = slot_grant.valid;
  assign slot_grant.ready = grant_ready;
  assign grant_channel = slot_grant.data.channel;
  assign grant_slot = slot_grant.data.slot;

  assign readback_done.valid = readback_valid;
  assign readback_done.data.channel = readback_channel;
  assign readback_done.data.context_id = readback_context;
  assign readback_done.data.tile_index = readback_tile;

  assign block_in.valid = block_valid;
  assign block_ready = block_in.ready;
  assign block_in.data.channel = block_channel;
  assign block_in.data.context_id = block_context;
  assign block_in.data.tile_index = block_tile;
  assign block_in.data.block_index = block_index;
  assign block_in.data.slot = block_slot;
  assign block_in.data.band = band_e'(block_band);
  assign block_in.data.width = block_width;
  assign block_in.data.height = block_height;
  assign block_in.data.num_planes = block_num_planes;
  assign block_in.data.zero_planes = block_zero_planes;
  assign block_in.data.layer_passes = block_layer_passes;
  assign block_in.data.job_count = block_job_count;
  assign block_in.data.job_plane_count = block_job_plane_count;
  assign block_in.data.job_work = block_job_work;
  assign block_in.data.record_addr = block_record_addr;

  // coder lanes
  for (genvar c = 0; c < NumCoders; c++) begin : g_job
    assign job_valid[c] = job[c].valid;
    assign job[c].ready = job_ready[c];
    assign job_channel[c] = job[c].data.channel;
    assign job_context[c] = job[c].data.context_id;
    assign job_tile[c] = job[c].data.tile_index;
    assign job_block[c] = job[c].data.block_index;
    assign job_slot[c] = job[c].data.slot;
    assign job_tag[c] = job[c].data.tag;
    assign job_band[c] = job[c].data.band;
    assign job_width[c] = job[c].data.width;
    assign job_height[c] = job[c].data.height;
    assign job_num_planes[c] = job[c].data.num_planes;
    assign job_zero_planes[c] = job[c].data.zero_planes;
    assign job_index[c] = job[c].data.job_index;
    assign job_last_job[c] = job[c].data.last_job;
    assign job_top_plane[c] = job[c].data.top_plane;
    assign job_plane_count[c] = job[c].data.plane_count;
    assign job_layer_passes[c] = job[c].data.layer_passes;
    assign job_work[c] = job[c].data.work;
    assign job_record_addr[c] = job[c].data.record_addr;
    assign fetched[c].valid = fetched_valid[c];
    assign fetched[c].data.slot = fetched_slot[c];
    assign fetched[c].data.tag = fetched_tag[c];
    assign fetched[c].data.last_job = fetched_last[c];
  end

  // coded space and job completion
  assign alloc.req_valid = alloc_req_valid;
  assign alloc_req_ready = alloc.req_ready;
  assign alloc.req_coder = alloc_req_coder;
  assign alloc.req_channel = alloc_req_channel;
  assign alloc.req_context = alloc_req_context;
  assign alloc.req_tile = alloc_req_tile;
  assign alloc.req_bytes = alloc_req_bytes;
  assign alloc_rsp_valid = alloc.rsp_valid;
  assign alloc_rsp_addr = alloc.rsp_addr;
  assign alloc.done_valid = done_valid;
  assign done_ready = alloc.done_ready;
  assign alloc.done_coder = done_coder;
  assign alloc.done_error = done_error;
  assign alloc.done_job.channel = done_channel;
  assign alloc.done_job.context_id = done_context;
  assign alloc.done_job.tile_index = done_tile;
  assign alloc.done_job.block_index = done_block;
  assign alloc.done_job.slot = done_slot;
  assign alloc.done_job.tag = done_tag;
  assign alloc.done_job.band = band_e'(done_band);
  assign alloc.done_job.width = done_width;
  assign alloc.done_job.height = done_height;
  assign alloc.done_job.num_planes = done_num_planes;
  assign alloc.done_job.zero_planes = done_zero_planes;
  assign alloc.done_job.job_index = done_index;
  assign alloc.done_job.last_job = done_last;
  assign alloc.done_job.top_plane = done_top_plane;
  assign alloc.done_job.plane_count = done_plane_count;
  assign alloc.done_job.layer_passes = done_layer_passes;
  assign alloc.done_job.work = done_work;
  assign alloc.done_job.record_addr = done_record_addr;

  // frames to rate control and reports from the output stage
  assign coded_valid = frame_coded.valid;
  assign frame_coded.ready = coded_ready;
  assign coded_channel = frame_coded.data.channel;
  assign coded_context = frame_coded.data.context_id;
  assign coded_tile_count = frame_coded.data.tile_count;
  assign coded_base = frame_coded.data.coded_base;
  assign coded_poisoned = frame_coded.data.poisoned;

  assign tile_written.valid = written_valid;
  assign tile_written.data.channel = written_channel;
  assign tile_written.data.context_id = written_context;
  assign tile_written.data.tile_index = written_tile;
  assign frame_done.valid = frame_done_valid;
  assign frame_done.data.channel = frame_done_channel;
  assign frame_done.data.context_id = frame_done_context;

  for (genvar i = 0; i < NumPoisonSources; i++) begin : g_poison
    assign poison[i].valid = poison_valid[i];
    assign poison[i].data.channel = poison_channel[i];
    assign poison[i].data.context_id = poison_context[i];
  end

  fj_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .sched         (csr_sched.csr),
      .ctx_rd        (ctx_rd),
      .event_in      (event_in),
      .completion    (completion),
      .ring          (ring.csr),
      .threshold     ('0)
  );

  fj_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_sched.sched),
      .ctx_rd       (ctx_rd[ContextReaderSched]),
      .tile_out     (tile_out),
      .completion   (completion[ComplSourceSched]),
      .slot_request (slot_request),
      .slot_grant   (slot_grant),
      .readback_done(readback_done),
      .block_ready  (block_in),
      .job          (job),
      .fetched      (fetched),
      .alloc        (alloc),
      .frame_coded  (frame_coded),
      .tile_written (tile_written),
      .frame_done   (frame_done),
      .poison       (poison)
  );

endmodule
