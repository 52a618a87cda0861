// Sharing of the write client, coded-area allocation, job completion and
// warnings among the six coders. A write burst is granted whole, and its
// tag is the coder index, so each coder sees its responses in order.
module fj_mq_arb
  import fj_pkg::*;
  import fj_mq_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic               [NumCoders-1:0]                 wr_req_valid,
    output logic               [NumCoders-1:0]                 wr_req_ready,
    input  addr_t              [NumCoders-1:0]                 wr_req_addr,
    input  logic               [NumCoders-1:0][   MemLenW-1:0] wr_req_len,
    input  logic               [NumCoders-1:0]                 wr_beat_valid,
    output logic               [NumCoders-1:0]                 wr_beat_ready,
    input  beat_t              [NumCoders-1:0]                 wr_beat,
    output logic               [NumCoders-1:0]                 resp_valid,
    output logic                                               resp_error,
    input  logic               [NumCoders-1:0]                 alloc_req_valid,
    output logic               [NumCoders-1:0]                 alloc_req_ready,
    input  channel_t           [NumCoders-1:0]                 alloc_req_channel,
    input  context_t           [NumCoders-1:0]                 alloc_req_context,
    input  logic               [NumCoders-1:0][TileIndexW-1:0] alloc_req_tile,
    input  logic               [NumCoders-1:0][ JobBytesW-1:0] alloc_req_bytes,
    output logic               [NumCoders-1:0]                 alloc_rsp_valid,
    output addr_t                                              alloc_rsp_addr,
    input  logic               [NumCoders-1:0]                 done_valid,
    output logic               [NumCoders-1:0]                 done_ready,
    input  job_t               [NumCoders-1:0]                 done_job,
    input  logic               [NumCoders-1:0]                 done_error,
    input  logic               [NumCoders-1:0]                 event_valid,
    output logic               [NumCoders-1:0]                 event_ready,
    input  channel_t           [NumCoders-1:0]                 event_channel,
           fj_mem_wr_if.client                                 mem_wr,
           fj_alloc_if.coder                                   alloc,
           fj_event_if.src                                     event_out
);

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderIndexW = $clog2(OrderDepth);

  typedef struct packed {
    logic              any;
    logic [CoderW-1:0] index;
  } pick_t;

  // Round robin from the pointer upward
  function automatic pick_t round_robin(input logic [NumCoders-1:0] requests,
                                        input logic [CoderW-1:0] pointer);
    pick_t result;
    pick_t upper;
    result = '0;
    upper  = '0;
    for (int coder = NumCoders - 1; coder >= 0; coder--) begin
      if (requests[coder]) begin
        result.any   = 1'b1;
        result.index = CoderW'(coder);
        if (CoderW'(coder) >= pointer) begin
          upper.any   = 1'b1;
          upper.index = CoderW'(coder);
        end
      end
    end
    return upper.any ? upper : result;
  endfunction

  function automatic logic [CoderW-1:0] after(input logic [CoderW-1:0] index);
    return (index == CoderW'(NumCoders - 1)) ? '0 : index + CoderW'(1);
  endfunction

  // Read views of the coder ports, padded to the coder index range
  localparam int unsigned CoderSlots = 1 << CoderW;

  logic     [CoderSlots-1:0]                 beat_valid_view;
  addr_t    [CoderSlots-1:0]                 req_addr_view;
  logic     [CoderSlots-1:0][   MemLenW-1:0] req_len_view;
  beat_t    [CoderSlots-1:0]                 beat_view;
  channel_t [CoderSlots-1:0]                 alloc_channel_view;
  context_t [CoderSlots-1:0]                 alloc_context_view;
  logic     [CoderSlots-1:0][TileIndexW-1:0] alloc_tile_view;
  logic     [CoderSlots-1:0][ JobBytesW-1:0] alloc_bytes_view;
  job_t     [CoderSlots-1:0]                 done_job_view;
  logic     [CoderSlots-1:0]                 done_error_view;
  channel_t [CoderSlots-1:0]                 event_channel_view;

  assign beat_valid_view    = $bits(beat_valid_view)'(wr_beat_valid);
  assign req_addr_view      = $bits(req_addr_view)'(wr_req_addr);
  assign req_len_view       = $bits(req_len_view)'(wr_req_len);
  assign beat_view          = $bits(beat_view)'(wr_beat);
  assign alloc_channel_view = $bits(alloc_channel_view)'(alloc_req_channel);
  assign alloc_context_view = $bits(alloc_context_view)'(alloc_req_context);
  assign alloc_tile_view    = $bits(alloc_tile_view)'(alloc_req_tile);
  assign alloc_bytes_view   = $bits(alloc_bytes_view)'(alloc_req_bytes);
  assign done_job_view      = $bits(done_job_view)'(done_job);
  assign done_error_view    = $bits(done_error_view)'(done_error);
  assign event_channel_view = $bits(event_channel_view)'(event_channel);

  // Registered readiness, low in reset
  logic alive_q;

  always_ff @(posedge clk) begin
    if (!rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Write bursts
  logic write_busy_q;
  logic [CoderW-1:0] write_grant_q;
  logic [CoderW-1:0] write_pointer_q;
  logic [BurstW-1:0] beats_left_q;
  logic aw_valid_q;
  addr_t aw_addr_q;
  logic [MemLenW-1:0] aw_len_q;
  logic [MemTagW-1:0] aw_tag_q;
  logic w_valid_q;
  beat_t w_beat_q;
  logic w_last_q;
  pick_t write_pick;
  logic write_grant;
  logic w_load;

  assign write_pick = round_robin(wr_req_valid, write_pointer_q);
  assign write_grant = alive_q && !write_busy_q && write_pick.any;
  assign w_load = write_busy_q && beats_left_q != '0 && beat_valid_view[write_grant_q] &&
      (!w_valid_q || mem_wr.w_ready);

  always_comb begin
    wr_req_ready  = '0;
    wr_beat_ready = '0;
    if (write_grant) wr_req_ready[write_pick.index] = 1'b1;
    if (w_load) wr_beat_ready[write_grant_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_busy_q <= 1'b0;
      write_grant_q <= '0;
      write_pointer_q <= '0;
      beats_left_q <= '0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
    end else begin
      if (write_grant) begin
        write_busy_q <= 1'b1;
        write_grant_q <= write_pick.index;
        write_pointer_q <= after(write_pick.index);
        beats_left_q <= BurstW'(req_len_view[write_pick.index]) + BurstW'(1);
        aw_valid_q <= 1'b1;
      end else begin
        if (aw_valid_q && mem_wr.aw_ready) aw_valid_q <= 1'b0;
        if (write_busy_q && beats_left_q == '0 && !(aw_valid_q && !mem_wr.aw_ready)) begin
          write_busy_q <= 1'b0;
        end
        if (w_load) beats_left_q <= beats_left_q - BurstW'(1);
      end
      if (w_load) w_valid_q <= 1'b1;
      else if (mem_wr.w_ready) w_valid_q <= 1'b0;
      if (w_load) w_last_q <= beats_left_q == BurstW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (write_grant) begin
      aw_addr_q <= req_addr_view[write_pick.index];
      aw_len_q  <= req_len_view[write_pick.index];
      aw_tag_q  <= MemTagW'(write_pick.index);
    end
    if (w_load) w_beat_q <= beat_view[write_grant_q];
  end

  assign mem_wr.aw_valid = aw_valid_q;
  assign mem_wr.aw_addr  = aw_addr_q;
  assign mem_wr.aw_len   = aw_len_q;
  assign mem_wr.aw_tag   = aw_tag_q;
  assign mem_wr.w_valid  = w_valid_q;
  assign mem_wr.w_data   = w_beat_q.data;
  assign mem_wr.w_strb   = w_beat_q.strb;
  assign mem_wr.w_last   = w_last_q;

  // Write responses
  logic b_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) b_ready_q <= 1'b0;
    else b_ready_q <= 1'b1;
  end

  assign mem_wr.b_ready = b_ready_q;
  assign resp_error = mem_wr.b_error;

  always_comb begin
    for (int coder = 0; coder < NumCoders; coder++) begin
      resp_valid[coder] = mem_wr.b_valid && b_ready_q && mem_wr.b_tag == MemTagW'(coder);
    end
  end

  // Allocation requests, answered in request order
  logic req_valid_q;
  channel_t req_channel_q;
  context_t req_context_q;
  logic [CoderW-1:0] req_coder_q;
  logic [TileIndexW-1:0] req_tile_q;
  logic [JobBytesW-1:0] req_bytes_q;
  logic [CoderW-1:0] alloc_pointer_q;
  logic [CoderW-1:0] order_q[OrderDepth];
  logic [OrderIndexW-1:0] order_read_q;
  logic [OrderIndexW-1:0] order_write_q;
  logic [OrderIndexW:0] order_count_q;
  pick_t alloc_pick;
  logic alloc_grant;
  logic order_pop;

  assign alloc_pick = round_robin(alloc_req_valid, alloc_pointer_q);
  assign alloc_grant = alive_q && !req_valid_q && alloc_pick.any &&
      order_count_q < (OrderIndexW + 1)'(OrderDepth);
  assign order_pop = alloc.rsp_valid && order_count_q != '0;

  always_comb begin
    alloc_req_ready = '0;
    alloc_rsp_valid = '0;
    if (alloc_grant) alloc_req_ready[alloc_pick.index] = 1'b1;
    if (order_pop) alloc_rsp_valid[order_q[order_read_q]] = 1'b1;
  end

  assign alloc_rsp_addr = alloc.rsp_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      alloc_pointer_q <= '0;
      order_read_q <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else begin
      if (alloc_grant) begin
        req_valid_q <= 1'b1;
        alloc_pointer_q <= after(alloc_pick.index);
        order_write_q <= order_write_q + OrderIndexW'(1);
      end else if (alloc.req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (order_pop) order_read_q <= order_read_q + OrderIndexW'(1);
      order_count_q <= order_count_q + (OrderIndexW + 1)'(alloc_grant) -
          (OrderIndexW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_grant) begin
      req_channel_q <= alloc_channel_view[alloc_pick.index];
      req_context_q <= alloc_context_view[alloc_pick.index];
      req_coder_q <= alloc_pick.index;
      req_tile_q <= alloc_tile_view[alloc_pick.index];
      req_bytes_q <= alloc_bytes_view[alloc_pick.index];
      order_q[order_write_q] <= alloc_pick.index;
    end
  end

  assign alloc.req_valid = req_valid_q;
  assign alloc.req_channel = req_channel_q;
  assign alloc.req_context = req_context_q;
  assign alloc.req_coder = req_coder_q;
  assign alloc.req_tile = req_tile_q;
  assign alloc.req_bytes = req_bytes_q;

  // Job completion
  logic done_valid_q;
  logic [CoderW-1:0] done_coder_q;
  job_t done_job_q;
  logic done_error_q;
  logic [CoderW-1:0] done_pointer_q;
  pick_t done_pick;
  logic done_grant;

  assign done_pick  = round_robin(done_valid, done_pointer_q);
  assign done_grant = alive_q && !done_valid_q && done_pick.any;

  always_comb begin
    done_ready = '0;
    if (done_grant) done_ready[done_pick.index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q   <= 1'b0;
      done_pointer_q <= '0;
    end else begin
      if (done_grant) begin
        done_valid_q   <= 1'b1;
        done_pointer_q <= after(done_pick.index);
      end else if (alloc.done_ready) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_grant) begin
      done_coder_q <= done_pick.index;
      done_job_q   <= done_job_view[done_pick.index];
      done_error_q <= done_error_view[done_pick.index];
    end
  end

  assign alloc.done_valid = done_valid_q;
  assign alloc.done_coder = done_coder_q;
  assign alloc.done_job   = done_job_q;
  assign alloc.done_error = done_error_q;

  // Warnings, one report per cycle
  logic event_valid_q;
  channel_t event_channel_q;
  logic [CoderW-1:0] event_pointer_q;
  pick_t event_pick;

  assign event_pick = round_robin(event_valid, event_pointer_q);

  always_comb begin
    event_ready = '0;
    if (alive_q && event_pick.any) event_ready[event_pick.index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q   <= 1'b0;
      event_pointer_q <= '0;
      event_channel_q <= '0;
    end else begin
      event_valid_q <= alive_q && event_pick.any;
      if (alive_q && event_pick.any) begin
        event_pointer_q <= after(event_pick.index);
        event_channel_q <= event_channel_view[event_pick.index];
      end
    end
  end

  always_comb begin
    event_out.data = '0;
    event_out.data.channel = event_channel_q;
    event_out.data.events.coder_overflow = 1'b1;
  end

  assign event_out.valid = event_valid_q;

endmodule
