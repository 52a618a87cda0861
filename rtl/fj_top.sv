// Firth-J2K top level. Flat ports only; the units meet through the interfaces of rtl/pkg.
module fj_top
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register slave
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

    // DRAM master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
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
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    output logic [NumChannels-1:0] irq
);

  // unit boundaries
  fj_csr_sched_if csr_sched ();
  fj_ctx_rd_if ctx_rd[NumContextReaders] ();
  fj_event_if unit_event[NumEventSources] ();
  fj_stream_if #(.T(completion_t)) completion[NumComplSources] ();
  fj_ring_if ring ();
  fj_mem_rd_if mem_rd[NumReadClients] ();
  fj_mem_wr_if mem_wr[NumWriteClients] ();
  logic [NumChannels-1:0][ThresholdW-1:0] threshold;
  fj_stream_if #(.T(tile_cmd_t)) admitted_tile ();
  fj_stream_if #(.T(tile_cmd_t)) fetched_tile ();
  fj_stream_if #(.T(sample_beat_t)) sample ();
  fj_stream_if #(.T(tile_cmd_t)) transformed_tile ();
  fj_stream_if #(.T(coef_beat_t)) coef ();
  logic [NumChannels-1:0] slot_request;
  fj_stream_if #(.T(slot_grant_t)) slot_grant ();
  fj_pulse_if #(.T(block_info_t)) fill_start[2] ();
  fj_pulse_if #(.T(fill_beat_t)) fill[2] ();
  fj_pulse_if #(.T(tile_ref_t)) readback_done ();
  fj_stream_if #(.T(block_ready_t)) block_ready ();
  fj_pulse_if #(.T(rate_feedback_t)) rate_feedback ();
  fj_stream_if #(.T(frame_coded_t)) frame_coded ();
  fj_pulse_if #(.T(tile_ref_t)) tile_written ();
  fj_pulse_if #(.T(frame_ref_t)) frame_done ();
  fj_pulse_if #(.T(frame_ref_t)) poison[NumPoisonSources] ();
  fj_stream_if #(.T(job_t)) job[NumCoders] ();
  fj_pulse_if #(.T(job_fetched_t)) job_fetched[NumCoders] ();
  fj_slot_rd_if slot_rd[NumCoders] ();
  fj_sym_if coder_sym[NumCoders] ();
  fj_alloc_if alloc ();
  fj_stream_if #(.T(frame_decision_t)) frame_decided ();
  fj_stream_if #(.T(block_keep_t)) block_keep ();
  fj_stream_if #(.T(out_chunk_t)) out_chunk ();
  fj_pulse_if #(.T(frame_ref_t)) ring_drop ();

  // register file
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
      .sched         (csr_sched),
      .ctx_rd        (ctx_rd),
      .event_in      (unit_event),
      .completion    (completion),
      .ring          (ring),
      .threshold     (threshold)
  );

  // DRAM port
  fj_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd           (mem_rd),
      .wr           (mem_wr),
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

  // tile fetch and colour transform
  fj_ingest u_ingest (
      .clk       (clk),
      .rst_n     (rst_n),
      .tile_in   (admitted_tile),
      .mem_rd    (mem_rd[ReadClientIngest]),
      .tile_out  (fetched_tile),
      .sample_out(sample),
      .poison    (poison[PoisonIngest])
  );

  // wavelet transform
  fj_dwt u_dwt (
      .clk      (clk),
      .rst_n    (rst_n),
      .tile_in  (fetched_tile),
      .sample_in(sample),
      .tile_out (transformed_tile),
      .coef_out (coef),
      .event_out(unit_event[EventSourceDwt])
  );

  // quantizer, coefficient spill, block read-back and slots
  fj_cbuild u_cbuild (
      .clk            (clk),
      .rst_n          (rst_n),
      .tile_in        (transformed_tile),
      .coef_in        (coef),
      .spill_wr       (mem_wr[WriteClientSpill]),
      .readback_rd    (mem_rd[ReadClientReadback]),
      .ctx_rd         (ctx_rd[ContextReaderCbuild]),
      .slot_request   (slot_request),
      .slot_grant     (slot_grant),
      .fill_start     (fill_start),
      .fill           (fill),
      .slot_rd        (slot_rd),
      .readback_done  (readback_done),
      .poison_spill   (poison[PoisonSpill]),
      .poison_readback(poison[PoisonReadback]),
      .event_out      (unit_event[EventSourceCbuild])
  );

  // scheduler
  fj_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_sched),
      .ctx_rd       (ctx_rd[ContextReaderSched]),
      .tile_out     (admitted_tile),
      .completion   (completion[ComplSourceSched]),
      .slot_request (slot_request),
      .slot_grant   (slot_grant),
      .readback_done(readback_done),
      .block_ready  (block_ready),
      .job          (job),
      .fetched      (job_fetched),
      .alloc        (alloc),
      .frame_coded  (frame_coded),
      .tile_written (tile_written),
      .frame_done   (frame_done),
      .poison       (poison)
  );

  // pass decision before coding
  fj_rdest u_rdest (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_start (fill_start),
      .fill       (fill),
      .ctx_rd     (ctx_rd[ContextReaderRdest]),
      .block_ready(block_ready),
      .feedback   (rate_feedback),
      .threshold  (threshold)
  );

  // block coders: context formation
  fj_t1 u_t1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job),
      .slot   (slot_rd),
      .sym    (coder_sym),
      .fetched(job_fetched)
  );

  // block coders: MQ engines, coder buffers and drain
  fj_mq u_mq (
      .clk      (clk),
      .rst_n    (rst_n),
      .sym      (coder_sym),
      .mem_wr   (mem_wr[WriteClientCoder]),
      .alloc    (alloc),
      .event_out(unit_event[EventSourceMq])
  );

  // per-frame budget and trimming
  fj_rate u_rate (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_coded  (frame_coded),
      .ctx_rd       (ctx_rd[ContextReaderRate]),
      .mem_rd       (mem_rd[ReadClientRate]),
      .frame_decided(frame_decided),
      .block_keep   (block_keep),
      .feedback     (rate_feedback),
      .poison       (poison[PoisonRate]),
      .completion   (completion[ComplSourceOut]),
      .unit_event   (unit_event)
  );

  // packet builder
  fj_t2 u_t2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_decided(frame_decided),
      .block_keep   (block_keep),
      .ctx_rd       (ctx_rd[ContextReaderT2]),
      .mem_rd       (mem_rd[ReadClientT2]),
      .ring_drop    (ring_drop),
      .chunk        (out_chunk),
      .poison       (poison[PoisonT2])
  );

  // markers, tile-parts and output rings
  fj_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chunk       (out_chunk),
      .ctx_rd      (ctx_rd[ContextReaderOut]),
      .mem_wr      (mem_wr[WriteClientOut]),
      .ring        (ring),
      .completion  (completion[ComplSourceOut]),
      .ring_drop   (ring_drop),
      .tile_written(tile_written),
      .frame_done  (frame_done)
  );

endmodule
