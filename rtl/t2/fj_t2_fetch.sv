// Read issue for one receive buffer. Each command is a run of 16-byte beats,
// issued as bursts of up to 16 beats once the buffer has room for the whole
// burst beside everything already requested, so read data is always taken in
// the cycle it arrives.
module fj_t2_fetch
  import fj_pkg::*;
  import fj_t2_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter logic [MemTagW-1:0] TAG = '0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // beat runs to read
    input  logic                   command_valid,
    output logic                   command_ready,
    // Runs start on a beat
    // verilator lint_off UNUSEDSIGNAL
    input  addr_t                  command_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic  [BeatCountW-1:0] command_beats,
    // read requests
    output logic                   ar_valid,
    input  logic                   ar_ready,
    output addr_t                  ar_addr,
    output logic  [   MemLenW-1:0] ar_len,
    output logic  [   MemTagW-1:0] ar_tag,
    // read data of this tag
    input  logic                   beat_in_valid,
    input  logic  [  AxiDataW-1:0] beat_in_data,
    // beats in request order
    output logic                   beat_valid,
    input  logic                   beat_ready,
    output logic  [  AxiDataW-1:0] beat_data
);

  localparam int unsigned CreditW = $clog2(DEPTH + 1) + 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic                   busy_q;
  addr_t                  addr_q;
  logic  [BeatCountW-1:0] left_q;
  logic  [           4:0] burst;
  logic  [   CreditW-1:0] reserved_q;
  logic                   issue;
  logic                   pop;
  // Only the handshakes of the buffer are used
  // verilator lint_off UNUSEDSIGNAL
  logic                   fifo_ready;
  logic  [    CountW-1:0] fifo_count;
  logic                   fifo_full;
  logic                   fifo_empty;
  logic                   fifo_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  assign command_ready = rst_n && !busy_q;
  assign burst = left_q > BeatCountW'(AxiMaxBeats) ? 5'(AxiMaxBeats) : 5'(left_q);
  assign ar_valid = busy_q && reserved_q + CreditW'(burst) <= CreditW'(DEPTH);
  assign ar_addr = addr_q;
  assign ar_len = MemLenW'(burst - 1'b1);
  assign ar_tag = TAG;
  assign issue = ar_valid && ar_ready;
  assign pop = beat_valid && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      reserved_q <= '0;
    end else begin
      if (command_valid && command_ready) begin
        busy_q <= command_beats != '0;
      end else if (issue && left_q == BeatCountW'(burst)) begin
        busy_q <= 1'b0;
      end
      reserved_q <= reserved_q + (issue ? CreditW'(burst) : '0) - CreditW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (command_valid && command_ready) begin
      addr_q <= {command_addr[AxiAddrW-1:4], 4'd0};
      left_q <= command_beats;
    end else if (issue) begin
      addr_q <= addr_q + (AxiAddrW'(burst) << 4);
      left_q <= left_q - BeatCountW'(burst);
    end
  end

  // The buffer never refuses a beat, because every beat was reserved at its request
  fj_fifo #(
      .WIDTH(AxiDataW),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_in_valid),
      .in_ready   (fifo_ready),
      .in_data    (beat_in_data),
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out_data   (beat_data),
      .count      (fifo_count),
      .full       (fifo_full),
      .empty      (fifo_empty),
      .almost_full(fifo_almost_full)
  );

endmodule
