// Block-record reader of the rate unit. For every block of the frame walk we
// read the record's first beat, which holds the pass count, and then the
// beats of the pass entries up to that count, so a record costs one header
// read and one or two pass reads. Header reads run ahead of the pass reads
// by up to HeaderSlots blocks, and every read reserves its whole burst in
// the header or pass buffer before its address is sent. The pass entries
// leave in frame order, one per cycle, cut at the first pass whose kept bit
// is clear, and each block ends with an end item that carries its header.
module fj_rate_reader
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Blocks to read
    input  logic        block_valid,
    output logic        block_ready,
    input  rate_block_t block,

    // Record reads
    fj_mem_rd_if.client mem_rd,

    // Pass entries and block ends
    output logic       item_valid,
    input  logic       item_ready,
    output pass_item_t item
);

  localparam int unsigned HeaderSlots = 32;
  localparam int unsigned PassBeats = 256;
  localparam int unsigned LogDepth = 64;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned HeaderSlotW = $clog2(HeaderSlots + 1);
  localparam int unsigned PassBeatW = $clog2(PassBeats + 1);
  localparam logic [MemTagW-1:0] RateTag = '0;

  localparam int unsigned BeatCountW = 5;

  // The pass count is clamped and turned into bursts before the header queue
  typedef struct packed {
    rate_block_t           block;
    logic [PassW-1:0]      passes;
    logic [PlaneW-1:0]     zero_planes;
    layer_passes_t         layer_passes;
    logic                  overflow;
    logic [BeatCountW-1:0] first_beats;
    logic [BeatCountW-1:0] second_beats;
    logic                  single;
    logic                  error;
  } header_entry_t;

  // Pass-read addresses of the header at the head: the record address plus
  // the pass offset, and plus one burst more for the second read, each as a
  // low part with its carry into the high part of the record address, and
  // that high part plus one
  localparam int unsigned BaseLowW = 12;
  localparam int unsigned BaseHighW = AxiAddrW - BaseLowW;

  typedef struct packed {
    logic [BaseLowW-1:0]  first_low;
    logic                 first_carry;
    logic [BaseLowW-1:0]  second_low;
    logic                 second_carry;
    logic [BaseHighW-1:0] high_next;
  } pass_base_t;

  typedef struct packed {
    rate_block_t       block;
    logic [PassW-1:0]  passes;
    logic [PlaneW-1:0] zero_planes;
    layer_passes_t     layer_passes;
    logic              overflow;
    logic              error;
  } queue_entry_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                error;
  } pass_beat_t;

  // Request register
  logic                                      ar_valid_q;
  addr_t                                     ar_addr_q;
  logic          [              MemLenW-1:0] ar_len_q;
  logic                                      ar_free;
  logic                                      issue_header;
  logic                                      issue_pass;
  logic          [          HeaderSlotW-1:0] header_used_q;
  logic          [            PassBeatW-1:0] pass_free_q;
  // A beat leaving the pass buffer frees its room a cycle later, which keeps
  // the read mux of the block queue out of the room count
  logic                                      beat_pop_q;
  logic                                      r_ready_q;

  // Queues
  rate_block_t                               pending_out;
  logic                                      header_in_valid;
  header_entry_t                             header_in;
  logic                                      header_head_valid;
  logic                                      header_head_ready;
  header_entry_t                             header_head;
  logic                                      header_out_valid;
  logic                                      header_out_ready;
  header_entry_t                             header_out;
  pass_base_t                                base_in;
  pass_base_t                                base_out;
  logic                                      queue_in_valid;
  logic                                      queue_in_ready;
  queue_entry_t                              queue_in;
  logic                                      queue_out_valid;
  logic                                      queue_out_ready;
  queue_entry_t                              queue_out;
  logic                                      log_in_valid;
  logic                                      log_in_ready;
  logic                                      log_out_valid;
  logic                                      log_out_kind;
  logic                                      log_out_ready;
  logic                                      beat_in_valid;
  pass_beat_t                                beat_in;
  logic                                      beat_out_valid;
  logic                                      beat_out_ready;
  pass_beat_t                                beat_out;

  // Pass reads of the header at the head
  logic          [                PassW-1:0] in_passes;
  logic          [           BeatCountW-1:0] in_beats;
  logic                                      second_q;
  logic          [           BeatCountW-1:0] burst_beats;
  logic                                      burst_final;

  // Queue flags that the read reservations make unnecessary
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      pending_out_valid;
  logic                                      pending_in_ready;
  logic          [$clog2(HeaderSlots+1)-1:0] pending_count;
  logic                                      pending_full;
  logic                                      pending_empty;
  logic                                      pending_almost_full;
  logic          [   $clog2(LogDepth+1)-1:0] log_count;
  logic                                      log_full;
  logic                                      log_empty;
  logic                                      log_almost_full;
  logic                                      headers_in_ready;
  logic          [$clog2(HeaderSlots+1)-1:0] headers_count;
  logic                                      headers_full;
  logic                                      headers_empty;
  logic                                      headers_almost_full;
  logic          [ $clog2(QueueDepth+1)-1:0] queue_count;
  logic                                      queue_full;
  logic                                      queue_empty;
  logic                                      queue_almost_full;
  logic                                      beats_in_ready;
  logic          [  $clog2(PassBeats+1)-1:0] beats_count;
  logic                                      beats_full;
  logic                                      beats_empty;
  logic                                      beats_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                      r_fire;

  assign ar_free = !ar_valid_q || mem_rd.ar_ready;
  assign r_fire = mem_rd.r_valid && r_ready_q;

  // A corrupt count is cut to the record's size
  assign in_passes = mem_rd.r_data[PassW-1:0] > PassW'(MaxPasses) ? PassW'(MaxPasses) :
      mem_rd.r_data[PassW-1:0];
  assign in_beats = BeatCountW'((in_passes + 1'b1) >> 1);
  assign burst_beats = second_q ? header_out.second_beats : header_out.first_beats;
  assign burst_final = second_q || header_out.single;

  // Pass reads go first, since their header slots are already taken
  assign issue_pass = ar_free && header_out_valid && header_out.passes != '0 && queue_in_ready &&
      log_in_ready && PassBeatW'(burst_beats) <= pass_free_q;
  assign issue_header = ar_free && !issue_pass && block_valid && log_in_ready &&
      header_used_q < HeaderSlotW'(HeaderSlots);

  assign block_ready = issue_header;

  // Headers without passes go straight to the queue
  assign queue_in_valid = header_out_valid && (header_out.passes == '0 ? 1'b1 : issue_pass && burst_final);
  assign header_out_ready = queue_in_valid && queue_in_ready;

  always_comb begin
    queue_in.block        = header_out.block;
    queue_in.passes       = header_out.passes;
    queue_in.zero_planes  = header_out.zero_planes;
    queue_in.layer_passes = header_out.layer_passes;
    queue_in.overflow     = header_out.overflow;
    queue_in.error        = header_out.error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q    <= 1'b0;
      second_q      <= 1'b0;
      header_used_q <= '0;
      pass_free_q   <= PassBeatW'(PassBeats);
      beat_pop_q    <= 1'b0;
      r_ready_q     <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      if (ar_free) ar_valid_q <= issue_header || issue_pass;
      if (issue_pass) second_q <= !burst_final;
      header_used_q <= header_used_q + HeaderSlotW'(issue_header) - HeaderSlotW'(header_out_ready);
      beat_pop_q <= beat_out_valid && beat_out_ready;
      pass_free_q <= pass_free_q - (issue_pass ? PassBeatW'(burst_beats) : '0) +
          PassBeatW'(beat_pop_q);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pass) begin
      if (second_q) begin
        ar_addr_q <= {
          base_out.second_carry ? base_out.high_next : header_out.block.record_addr[AxiAddrW-1:BaseLowW],
          base_out.second_low
        };
      end else begin
        ar_addr_q <= {
          base_out.first_carry ? base_out.high_next : header_out.block.record_addr[AxiAddrW-1:BaseLowW],
          base_out.first_low
        };
      end
      ar_len_q <= MemLenW'(burst_beats - 1'b1);
    end else if (issue_header) begin
      ar_addr_q <= block.record_addr;
      ar_len_q  <= '0;
    end
  end

  assign mem_rd.ar_valid = rst_n && ar_valid_q;
  assign mem_rd.ar_addr  = ar_addr_q;
  assign mem_rd.ar_len   = ar_len_q;
  assign mem_rd.ar_tag   = RateTag;
  assign mem_rd.r_ready  = rst_n && r_ready_q;

  // Blocks whose header is on its way
  fj_fifo #(
      .WIDTH($bits(rate_block_t)),
      .DEPTH(HeaderSlots)
  ) u_pending (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue_header),
      .in_ready   (pending_in_ready),
      .in_data    (block),
      .out_valid  (pending_out_valid),
      .out_ready  (header_in_valid),
      .out_data   (pending_out),
      .count      (pending_count),
      .full       (pending_full),
      .empty      (pending_empty),
      .almost_full(pending_almost_full)
  );

  // Kind of every read in flight, in issue order (1 for a pass read)
  assign log_in_valid = issue_header || issue_pass;

  fj_fifo #(
      .WIDTH(1),
      .DEPTH(LogDepth)
  ) u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (log_in_valid),
      .in_ready   (log_in_ready),
      .in_data    (issue_pass),
      .out_valid  (log_out_valid),
      .out_ready  (log_out_ready),
      .out_data   (log_out_kind),
      .count      (log_count),
      .full       (log_full),
      .empty      (log_empty),
      .almost_full(log_almost_full)
  );

  assign log_out_ready   = r_fire && mem_rd.r_last;

  // Returning beats
  assign header_in_valid = r_fire && log_out_valid && !log_out_kind;
  assign beat_in_valid   = r_fire && log_out_valid && log_out_kind;

  always_comb begin
    header_in.block = pending_out;
    header_in.passes = in_passes;
    header_in.zero_planes = mem_rd.r_data[15:11];
    for (int unsigned l = 0; l < MaxLayers - 1; l++) begin
      header_in.layer_passes[l] = mem_rd.r_data[32+8*l+:PassW];
    end
    header_in.overflow = mem_rd.r_data[30];
    header_in.first_beats  = in_beats > BeatCountW'(AxiMaxBeats) ? BeatCountW'(AxiMaxBeats) : in_beats;
    header_in.second_beats = in_beats - BeatCountW'(AxiMaxBeats);
    header_in.single = in_beats <= BeatCountW'(AxiMaxBeats);
    header_in.error = mem_rd.r_error;
    beat_in.data = mem_rd.r_data;
    beat_in.error = mem_rd.r_error;
  end

  fj_fifo #(
      .WIDTH($bits(header_entry_t)),
      .DEPTH(HeaderSlots)
  ) u_headers (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (header_in_valid),
      .in_ready   (headers_in_ready),
      .in_data    (header_in),
      .out_valid  (header_head_valid),
      .out_ready  (header_head_ready),
      .out_data   (header_head),
      .count      (headers_count),
      .full       (headers_full),
      .empty      (headers_empty),
      .almost_full(headers_almost_full)
  );

  // The header at the head is taken into a register with the low parts of
  // its pass-read addresses, so the pass-read issue does not start behind
  // the queue's read mux or a 32-bit add. The slot count still covers the
  // register, which only adds room.
  always_comb begin
    {base_in.first_carry, base_in.first_low} = (BaseLowW + 1)'(
        header_head.block.record_addr[BaseLowW-1:0]) + (BaseLowW + 1)'(RecordPassOffset);
    {base_in.second_carry, base_in.second_low} = (BaseLowW + 1)'(
        header_head.block.record_addr[BaseLowW-1:0]) +
        (BaseLowW + 1)'(RecordPassOffset + AxiMaxBeats * BeatBytes);
    base_in.high_next = header_head.block.record_addr[AxiAddrW-1:BaseLowW] + 1'b1;
  end

  fj_pipe #(
      .WIDTH($bits(header_entry_t) + $bits(pass_base_t))
  ) u_header_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (header_head_valid),
      .in_ready (header_head_ready),
      .in_data  ({header_head, base_in}),
      .out_valid(header_out_valid),
      .out_ready(header_out_ready),
      .out_data ({header_out, base_out})
  );

  fj_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (queue_in_valid),
      .in_ready   (queue_in_ready),
      .in_data    (queue_in),
      .out_valid  (queue_out_valid),
      .out_ready  (queue_out_ready),
      .out_data   (queue_out),
      .count      (queue_count),
      .full       (queue_full),
      .empty      (queue_empty),
      .almost_full(queue_almost_full)
  );

  fj_fifo #(
      .WIDTH  ($bits(pass_beat_t)),
      .DEPTH  (PassBeats),
      .STORAGE("ram")
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_in_valid),
      .in_ready   (beats_in_ready),
      .in_data    (beat_in),
      .out_valid  (beat_out_valid),
      .out_ready  (beat_out_ready),
      .out_data   (beat_out),
      .count      (beats_count),
      .full       (beats_full),
      .empty      (beats_empty),
      .almost_full(beats_almost_full)
  );

  // Pass entries of the block at the head of the queue
  logic       [PassW-1:0] pass_q;
  logic                   cut_q;
  logic                   beat_error_q;
  logic                   out_valid_q;
  pass_item_t             out_q;
  logic                   out_free;
  logic                   at_end;
  logic                   step;
  // Bits 31:22 and 63:56 of an entry are spare
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     63:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   entry_kept;

  assign out_free = !out_valid_q || item_ready;
  assign at_end = pass_q == queue_out.passes;
  assign step = out_free && queue_out_valid && (at_end || beat_out_valid);
  assign entry = pass_q[0] ? beat_out.data[127:64] : beat_out.data[63:0];
  assign entry_kept = entry[16];

  assign beat_out_ready = step && !at_end && (pass_q[0] || pass_q == queue_out.passes - 1'b1);
  assign queue_out_ready = step && at_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q       <= '0;
      cut_q        <= 1'b0;
      beat_error_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (item_ready) out_valid_q <= 1'b0;
      if (step) begin
        if (at_end) begin
          pass_q       <= '0;
          cut_q        <= 1'b0;
          beat_error_q <= 1'b0;
          out_valid_q  <= 1'b1;
        end else begin
          pass_q       <= pass_q + 1'b1;
          beat_error_q <= beat_error_q || beat_out.error;
          if (!entry_kept) cut_q <= 1'b1;
          if (entry_kept && !cut_q) out_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_q.block_end    <= at_end;
      out_q.length       <= entry[PassLengthW-1:0];
      out_q.distortion   <= entry[32+:DistW];
      out_q.plane        <= entry[17+:PlaneW];
      out_q.block        <= queue_out.block;
      out_q.zero_planes  <= queue_out.zero_planes;
      out_q.layer_passes <= queue_out.layer_passes;
      out_q.overflow     <= queue_out.overflow;
      out_q.error        <= queue_out.error || beat_error_q;
    end
  end

  assign item_valid = out_valid_q;
  assign item       = out_q;

endmodule
