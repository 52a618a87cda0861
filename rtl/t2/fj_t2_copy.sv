// Body copy. Each run of coded bytes is read as whole beats, and each beat
// becomes one chunk of the run's bytes in it, moved down to byte 0, so the
// bytes leave in stream order at up to 16 a cycle. Runs are dropped unread
// while the frame is skipped. A packet-end marker passes through in order.
module fj_t2_copy
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         skip,
    // byte runs
    input  logic                         segment_valid,
    output logic                         segment_ready,
    input  segment_t                     segment,
    // data reads
    output logic                         command_valid,
    input  logic                         command_ready,
    output addr_t                        command_addr,
    output logic        [BeatCountW-1:0] command_beats,
    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  logic        [  AxiDataW-1:0] beat_data,
    // body chunks
    output logic                         chunk_valid,
    input  logic                         chunk_ready,
    output body_chunk_t                  chunk
);

  localparam int unsigned RunDepth = 16;
  localparam int unsigned SpanW = AxiAddrW + 1;

  typedef struct packed {
    logic [3:0]          offset;
    logic [AxiAddrW-1:0] length;
    logic                packet_end;
  } run_t;

  logic             read_run;
  logic             run_in_valid;
  logic             run_in_ready;
  run_t             run_in;
  logic [SpanW-1:0] span;

  // A run with bytes is read unless the frame is skipped; the marker always passes
  assign read_run = !segment.packet_end && segment.length != '0 && !skip;
  assign span = SpanW'(segment.address[3:0]) + SpanW'(segment.length) + SpanW'(BeatBytes - 1);
  assign command_valid = segment_valid && read_run && run_in_ready;
  assign command_addr = segment.address;
  assign command_beats = BeatCountW'(span >> 4);
  assign run_in_valid = segment_valid && (segment.packet_end || (read_run && command_ready));
  assign segment_ready = (segment.packet_end || !read_run) ? (run_in_ready || !segment.packet_end) :
      (command_ready && run_in_ready);

  assign run_in.offset = segment.address[3:0];
  assign run_in.length = segment.length;
  assign run_in.packet_end = segment.packet_end;

  logic                          run_valid;
  logic                          run_ready;
  run_t                          run;
  // Only the handshakes of the queue are used
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RunDepth+1)-1:0] run_count;
  logic                          run_full;
  logic                          run_empty;
  logic                          run_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  fj_fifo #(
      .WIDTH($bits(run_t)),
      .DEPTH(RunDepth)
  ) u_runs (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (run_in_valid),
      .in_ready   (run_in_ready),
      .in_data    (run_in),
      .out_valid  (run_valid),
      .out_ready  (run_ready),
      .out_data   (run),
      .count      (run_count),
      .full       (run_full),
      .empty      (run_empty),
      .almost_full(run_almost_full)
  );

  // Realignment
  logic                   active_q;
  logic [            3:0] offset_q;
  logic [   AxiAddrW-1:0] left_q;
  logic [   AxiAddrW-1:0] left;
  logic [            3:0] offset;
  logic [ChunkCountW-1:0] room;
  logic [ChunkCountW-1:0] count;
  logic                   step;

  assign left = active_q ? left_q : run.length;
  assign offset = active_q ? offset_q : run.offset;
  assign room = ChunkCountW'(BeatBytes) - ChunkCountW'(offset);
  assign count = left < AxiAddrW'(room) ? ChunkCountW'(left) : room;

  assign chunk_valid = run_valid && (run.packet_end || beat_valid);
  assign chunk.data = beat_data >> {offset, 3'd0};
  assign chunk.count = run.packet_end ? '0 : count;
  assign chunk.packet_end = run.packet_end;
  assign step = chunk_valid && chunk_ready;
  assign beat_ready = step && !run.packet_end;
  assign run_ready = step && (run.packet_end || left == AxiAddrW'(count));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (step && !run.packet_end) begin
      active_q <= left != AxiAddrW'(count);
    end
  end

  always_ff @(posedge clk) begin
    if (step && !run.packet_end) begin
      left_q   <= left - AxiAddrW'(count);
      offset_q <= '0;
    end
  end

endmodule
