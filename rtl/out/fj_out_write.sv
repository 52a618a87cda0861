// Write path of the output stage. A burst is issued on AW once all its beats
// are queued, and its W beats follow from the data queue, or from the burst
// itself for a Psot patch, which writes only the lanes that hold Psot. Every
// burst carries its channel as the tag, so the writes of one ring share one
// AXI ID and complete in order. Responses are taken at once.
module fj_out_write
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queued bursts and data beats
    input  logic        burst_valid,
    output logic        burst_ready,
    input  burst_t      burst,
    input  logic        data_valid,
    output logic        data_ready,
    input  beat_bytes_t data_beat,

    // DRAM client
    fj_mem_wr_if.client mem_wr,

    // Write responses
    output logic     response_valid,
    output channel_t response_channel,
    output logic     response_error
);

  logic                      info_in_ready;
  logic                      info_valid;
  logic                      info_ready;
  write_info_t               info_in;
  write_info_t               info;
  logic        [MemLenW-1:0] beat_q;
  logic                      w_fire;
  logic                      w_last;

  // Address
  assign mem_wr.aw_valid      = burst_valid && info_in_ready;
  assign mem_wr.aw_addr       = burst.addr;
  assign mem_wr.aw_len        = burst.len;
  assign mem_wr.aw_tag        = MemTagW'(burst.channel);
  assign burst_ready          = mem_wr.aw_ready && info_in_ready;

  assign info_in.len          = burst.len;
  assign info_in.patch        = burst.patch;
  assign info_in.patch_value  = burst.patch_value;
  assign info_in.patch_offset = burst.patch_offset;

  fj_fifo #(
      .WIDTH($bits(write_info_t)),
      .DEPTH(WriteInfoDepth)
  ) u_info (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (burst_valid && mem_wr.aw_ready),
      .in_ready   (info_in_ready),
      .in_data    (info_in),
      .out_valid  (info_valid),
      .out_ready  (info_ready),
      .out_data   (info),
      /* verilator lint_off PINCONNECTEMPTY */
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Data
  assign w_last = beat_q == info.len;
  assign mem_wr.w_valid = info_valid && (info.patch || data_valid);
  assign mem_wr.w_data = info.patch ? patch_beat(
      '0, info.patch_value, info.patch_offset
  ) : data_beat;
  assign mem_wr.w_strb = info.patch ? patch_mask(info.patch_offset) : '1;
  assign mem_wr.w_last = w_last;
  assign w_fire = mem_wr.w_valid && mem_wr.w_ready;
  assign data_ready = w_fire && !info.patch;
  assign info_ready = w_fire && w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else if (w_fire) beat_q <= w_last ? '0 : beat_q + 1'b1;
  end

  // Responses
  assign mem_wr.b_ready   = rst_n;
  assign response_valid   = mem_wr.b_valid && rst_n;
  assign response_channel = channel_t'(mem_wr.b_tag);
  assign response_error   = mem_wr.b_error;

endmodule
