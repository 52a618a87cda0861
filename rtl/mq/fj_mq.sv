// MQ coders of the six block coders and their shared write, allocation,
// completion and warning ports
module fj_mq
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    // Coder buffer of each coder in 64-byte pages
    parameter int unsigned BUFFER_PAGES = NumPages
) (
    input logic               clk,
    input logic               rst_n,
          fj_sym_if.mq        sym      [NumCoders],
          fj_mem_wr_if.client mem_wr,
          fj_alloc_if.coder   alloc,
          fj_event_if.src     event_out
);

  logic     [NumCoders-1:0]                 wr_req_valid;
  logic     [NumCoders-1:0]                 wr_req_ready;
  addr_t    [NumCoders-1:0]                 wr_req_addr;
  logic     [NumCoders-1:0][   MemLenW-1:0] wr_req_len;
  logic     [NumCoders-1:0]                 wr_beat_valid;
  logic     [NumCoders-1:0]                 wr_beat_ready;
  beat_t    [NumCoders-1:0]                 wr_beat;
  logic     [NumCoders-1:0]                 resp_valid;
  logic                                     resp_error;
  logic     [NumCoders-1:0]                 alloc_req_valid;
  logic     [NumCoders-1:0]                 alloc_req_ready;
  channel_t [NumCoders-1:0]                 alloc_req_channel;
  context_t [NumCoders-1:0]                 alloc_req_context;
  logic     [NumCoders-1:0][TileIndexW-1:0] alloc_req_tile;
  logic     [NumCoders-1:0][ JobBytesW-1:0] alloc_req_bytes;
  logic     [NumCoders-1:0]                 alloc_rsp_valid;
  addr_t                                    alloc_rsp_addr;
  logic     [NumCoders-1:0]                 done_valid;
  logic     [NumCoders-1:0]                 done_ready;
  job_t     [NumCoders-1:0]                 done_job;
  logic     [NumCoders-1:0]                 done_error;
  logic     [NumCoders-1:0]                 event_valid;
  logic     [NumCoders-1:0]                 event_ready;
  channel_t [NumCoders-1:0]                 event_channel;

  for (genvar coder = 0; coder < NumCoders; coder++) begin : g_coder
    fj_mq_coder #(
        .BUFFER_PAGES(BUFFER_PAGES)
    ) u_coder (
        .clk              (clk),
        .rst_n            (rst_n),
        .sym              (sym[coder]),
        .wr_req_valid     (wr_req_valid[coder]),
        .wr_req_ready     (wr_req_ready[coder]),
        .wr_req_addr      (wr_req_addr[coder]),
        .wr_req_len       (wr_req_len[coder]),
        .wr_beat_valid    (wr_beat_valid[coder]),
        .wr_beat_ready    (wr_beat_ready[coder]),
        .wr_beat          (wr_beat[coder]),
        .resp_valid       (resp_valid[coder]),
        .resp_error       (resp_error),
        .alloc_req_valid  (alloc_req_valid[coder]),
        .alloc_req_ready  (alloc_req_ready[coder]),
        .alloc_req_channel(alloc_req_channel[coder]),
        .alloc_req_context(alloc_req_context[coder]),
        .alloc_req_tile   (alloc_req_tile[coder]),
        .alloc_req_bytes  (alloc_req_bytes[coder]),
        .alloc_rsp_valid  (alloc_rsp_valid[coder]),
        .alloc_rsp_addr   (alloc_rsp_addr),
        .done_valid       (done_valid[coder]),
        .done_ready       (done_ready[coder]),
        .done_job         (done_job[coder]),
        .done_error       (done_error[coder]),
        .event_valid      (event_valid[coder]),
        .event_ready      (event_ready[coder]),
        .event_channel    (event_channel[coder])
    );
  end

  fj_mq_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .wr_req_addr      (wr_req_addr),
      .wr_req_len       (wr_req_len),
      .wr_beat_valid    (wr_beat_valid),
      .wr_beat_ready    (wr_beat_ready),
      .wr_beat          (wr_beat),
      .resp_valid       (resp_valid),
      .resp_error       (resp_error),
      .alloc_req_valid  (alloc_req_valid),
      .alloc_req_ready  (alloc_req_ready),
      .alloc_req_channel(alloc_req_channel),
      .alloc_req_context(alloc_req_context),
      .alloc_req_tile   (alloc_req_tile),
      .alloc_req_bytes  (alloc_req_bytes),
      .alloc_rsp_valid  (alloc_rsp_valid),
      .alloc_rsp_addr   (alloc_rsp_addr),
      .done_valid       (done_valid),
      .done_ready       (done_ready),
      .done_job         (done_job),
      .done_error       (done_error),
      .event_valid      (event_valid),
      .event_ready      (event_ready),
      .event_channel    (event_channel),
      .mem_wr           (mem_wr),
      .alloc            (alloc),
      .event_out        (event_out)
  );

endmodule
