// Test top of the block coders: fj_t1 and fj_mq joined by their symbol lanes, on flat ports
module fj_coder_tb
  import fj_pkg::*;
#(
    // Coder buffer of each coder in 64-byte pages (12 KiB)
    parameter int unsigned BUFFER_PAGES = 192
) (
    input logic clk,
    input logic rst_n,

    // Layout checks for the harness
    output logic [15:0] job_bits,
    output logic [15:0] buffer_pages,

    // Jobs from the scheduler
    input  logic [NumCoders-1:0]                   job_valid,
    output logic [NumCoders-1:0]                   job_ready,
    input  logic [NumCoders-1:0][$bits(job_t)-1:0] job_data,

    // Slot reads
    output logic [NumCoders-1:0]                slot_req_valid,
    output logic [NumCoders-1:0][    SlotW-1:0] slot_req_slot,
    output logic [NumCoders-1:0][SlotAddrW-1:0] slot_req_addr,
    input  logic [NumCoders-1:0]                slot_rsp_valid,
    input  logic [NumCoders-1:0][SlotWordW-1:0] slot_rsp_data,

    // Last fetch reports
    output logic [NumCoders-1:0]                fetched_valid,
    output logic [NumCoders-1:0][    SlotW-1:0] fetched_slot,
    output logic [NumCoders-1:0][BlockTagW-1:0] fetched_tag,
    output logic [NumCoders-1:0]                fetched_last,

    // Write client
    output logic                 mem_aw_valid,
    input  logic                 mem_aw_ready,
    output addr_t                mem_aw_addr,
    output logic  [ MemLenW-1:0] mem_aw_len,
    output logic  [ MemTagW-1:0] mem_aw_tag,
    output logic                 mem_w_valid,
    input  logic                 mem_w_ready,
    output logic  [AxiDataW-1:0] mem_w_data,
    output logic  [AxiStrbW-1:0] mem_w_strb,
    output logic                 mem_w_last,
    input  logic                 mem_b_valid,
    output logic                 mem_b_ready,
    input  logic                 mem_b_error,
    input  logic  [ MemTagW-1:0] mem_b_tag,

    // Coded-area space and completion
    output logic                        alloc_req_valid,
    input  logic                        alloc_req_ready,
    output channel_t                    alloc_req_channel,
    output logic     [  TileIndexW-1:0] alloc_req_tile,
    output logic     [            31:0] alloc_req_bytes,
    input  logic                        alloc_rsp_valid,
    input  addr_t                       alloc_rsp_addr,
    output logic                        alloc_done_valid,
    input  logic                        alloc_done_ready,
    output logic     [      CoderW-1:0] alloc_done_coder,
    output logic     [$bits(job_t)-1:0] alloc_done_job,
    output logic                        alloc_done_error,

    // Sticky warnings
    output logic                      event_valid,
    output logic [$bits(event_t)-1:0] event_data,

    // Symbol lanes between the units, observed only
    output logic [NumCoders-1:0]                                mon_job_valid,
    output logic [NumCoders-1:0]                                mon_job_ready,
    output logic [NumCoders-1:0][                MaxPasses-1:0] mon_sym_valid,
    output logic [NumCoders-1:0][                MaxPasses-1:0] mon_sym_ready,
    output logic [NumCoders-1:0][                MaxPasses-1:0] mon_sym_last,
    output logic [NumCoders-1:0][                MaxPasses-1:0] mon_sym_none,
    output logic [NumCoders-1:0][MaxPasses*$bits(symbol_t)-1:0] mon_sym,
    output logic [NumCoders-1:0]                                mon_stat_valid,
    output logic [NumCoders-1:0]                                mon_stat_ready,
    output logic [NumCoders-1:0]                                mon_stat_last,
    output logic [NumCoders-1:0][       $bits(pass_stat_t)-1:0] mon_stat,

    // Context formation, observed only: a coefficient formed, and the job's scan end
    output logic [NumCoders-1:0] mon_coef,
    output logic [NumCoders-1:0] mon_scan_end,

    // Why a scan does not form a coefficient, observed only: a lane without room,
    // no column from the slot reads, and no job in the coder
    output logic [NumCoders-1:0] mon_stall,
    output logic [NumCoders-1:0] mon_starved,
    output logic [NumCoders-1:0] mon_empty,

    // A job's buffer writes waiting for pages that the previous job's drain holds, observed only
    output logic [NumCoders-1:0] mon_page_wait
);

  fj_stream_if #(.T(job_t)) job_if[NumCoders] ();
  fj_slot_rd_if slot_if[NumCoders] ();
  fj_pulse_if #(.T(job_fetched_t)) fetched_if[NumCoders] ();
  fj_sym_if sym_if[NumCoders] ();
  fj_mem_wr_if mem_if ();
  fj_alloc_if alloc_if ();
  fj_event_if event_if ();

  assign job_bits = 16'($bits(job_t));
  assign buffer_pages = 16'(BUFFER_PAGES);

  // Per-coder ports
  for (genvar c = 0; c < NumCoders; c++) begin : g_coder
    assign job_if[c].valid = job_valid[c];
    assign job_if[c].data = job_t'(job_data[c]);
    assign job_ready[c] = job_if[c].ready;

    assign slot_req_valid[c] = slot_if[c].req_valid;
    assign slot_req_slot[c] = slot_if[c].req_slot;
    assign slot_req_addr[c] = slot_if[c].req_addr;
    assign slot_if[c].rsp_valid = slot_rsp_valid[c];
    assign slot_if[c].rsp_data = slot_rsp_data[c];

    assign fetched_valid[c] = fetched_if[c].valid;
    assign fetched_slot[c] = fetched_if[c].data.slot;
    assign fetched_tag[c] = fetched_if[c].data.tag;
    assign fetched_last[c] = fetched_if[c].data.last_job;

    assign mon_job_valid[c] = sym_if[c].job_valid;
    assign mon_job_ready[c] = sym_if[c].job_ready;
    assign mon_sym_valid[c] = sym_if[c].sym_valid;
    assign mon_sym_ready[c] = sym_if[c].sym_ready;
    assign mon_sym_last[c] = sym_if[c].sym_last;
    assign mon_sym_none[c] = sym_if[c].sym_none;
    assign mon_sym[c] = sym_if[c].sym;
    assign mon_stat_valid[c] = sym_if[c].stat_valid;
    assign mon_stat_ready[c] = sym_if[c].stat_ready;
    assign mon_stat_last[c] = sym_if[c].stat_last;
    assign mon_stat[c] = sym_if[c].stat;
    assign mon_coef[c] = u_t1.g_coder[c].u_coder.scanning &&
        u_t1.g_coder[c].u_coder.scan_enable && u_t1.g_coder[c].u_coder.view_q.valid;
    assign mon_scan_end[c] = u_t1.g_coder[c].u_coder.scanning &&
        u_t1.g_coder[c].u_coder.scan_enable && u_t1.g_coder[c].u_coder.final_q;
    assign mon_stall[c] = !u_t1.g_coder[c].u_coder.scan_enable;
    assign mon_starved[c] = u_t1.g_coder[c].u_coder.scan_enable &&
        !u_t1.g_coder[c].u_coder.u_scan.step && !u_t1.g_coder[c].u_coder.u_scan.pending &&
        !u_t1.g_coder[c].u_coder.column_valid;
    assign mon_empty[c] = !u_t1.g_coder[c].u_coder.scanning;
    assign mon_page_wait[c] = u_mq.g_coder[c].u_coder.u_buffer.page_wait;
  end

  // Write client
  assign mem_aw_valid = mem_if.aw_valid;
  assign mem_aw_addr = mem_if.aw_addr;
  assign mem_aw_len = mem_if.aw_len;
  assign mem_aw_tag = mem_if.aw_tag;
  assign mem_if.aw_ready = mem_aw_ready;
  assign mem_w_valid = mem_if.w_valid;
  assign mem_w_data = mem_if.w_data;
  assign mem_w_strb = mem_if.w_strb;
  assign mem_w_last = mem_if.w_last;
  assign mem_if.w_ready = mem_w_ready;
  assign mem_if.b_valid = mem_b_valid;
  assign mem_if.b_error = mem_b_error;
  assign mem_if.b_tag = mem_b_tag;
  assign mem_b_ready = mem_if.b_ready;

  // Allocation and completion
  assign alloc_req_valid = alloc_if.req_valid;
  assign alloc_req_channel = alloc_if.req_channel;
  assign alloc_req_tile = alloc_if.req_tile;
  assign alloc_req_bytes = alloc_if.req_bytes;
  assign alloc_if.req_ready = alloc_req_ready;
  assign alloc_if.rsp_valid = alloc_rsp_valid;
  assign alloc_if.rsp_addr = alloc_rsp_addr;
  assign alloc_done_valid = alloc_if.done_valid;
  assign alloc_done_coder = alloc_if.done_coder;
  assign alloc_done_job = alloc_if.done_job;
  assign alloc_done_error = alloc_if.done_error;
  assign alloc_if.done_ready = alloc_done_ready;

  assign event_valid = event_if.valid;
  assign event_data = event_if.data;

  fj_t1 u_t1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job_if),
      .slot   (slot_if),
      .sym    (sym_if),
      .fetched(fetched_if)
  );

  fj_mq #(
      .BUFFER_PAGES(BUFFER_PAGES)
  ) u_mq (
      .clk      (clk),
      .rst_n    (rst_n),
      .sym      (sym_if),
      .mem_wr   (mem_if),
      .alloc    (alloc_if),
      .event_out(event_if)
  );

endmodule
