// AXI4-Lite slave of the register file. Write address and write data are
// taken independently and held until both are in, then the access is
// launched into a two-cycle register pipeline, a waiting write ahead of a
// waiting read. The first cycle samples (read data per channel, write
// checks), the second commits a write or picks the read data, and the
// response register follows.
module fj_csr_axil
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [    StrbW-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Register pipeline
    output logic                   access_first,
    output logic                   access_second,
    output logic                   access_write,
    output logic                   access_global,
    output logic [NumChannels-1:0] access_channel,
    output logic [      WordW-1:0] access_word,
    output logic [  AxilDataW-1:0] access_data,
    output logic [      StrbW-1:0] access_strb,
    input  logic                   write_error,
    input  logic [  AxilDataW-1:0] read_data
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int unsigned RegionW = AxilAddrW - OffsetW;
  localparam logic [RegionW-1:0] GlobalRegion = '0;
  localparam logic [RegionW-1:0] FirstChannelRegion = RegionW'(ChannelBase >> OffsetW);

  // Channel handshakes
  logic                   aw_ready_q;
  logic                   w_ready_q;
  logic                   ar_ready_q;
  logic                   aw_busy_q;
  logic                   w_busy_q;
  logic                   ar_busy_q;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   ar_fire;
  logic                   b_fire;
  logic                   r_fire;
  logic                   aw_busy_next;
  logic                   w_busy_next;
  logic                   ar_busy_next;

  // Held requests
  logic                   aw_held_q;
  logic                   w_held_q;
  logic                   ar_held_q;
  logic [  AxilAddrW-1:0] aw_addr_q;
  logic [  AxilAddrW-1:0] ar_addr_q;
  logic [  AxilDataW-1:0] w_data_q;
  logic [      StrbW-1:0] w_strb_q;

  // Launch and pipeline
  logic                   launch_write;
  logic                   launch_read;
  // The byte lane within a register is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AxilAddrW-1:0] launch_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    RegionW-1:0] launch_region;
  logic                   first_q;
  logic                   second_q;
  logic                   write_q;
  logic                   global_q;
  logic [NumChannels-1:0] channel_q;
  logic [      WordW-1:0] word_q;
  logic [  AxilDataW-1:0] data_q;
  logic [      StrbW-1:0] strb_q;

  // Responses
  logic                   b_valid_q;
  logic [            1:0] b_resp_q;
  logic                   r_valid_q;
  logic [  AxilDataW-1:0] r_data_q;

  assign aw_fire = s_axil_awvalid && aw_ready_q;
  assign w_fire = s_axil_wvalid && w_ready_q;
  assign ar_fire = s_axil_arvalid && ar_ready_q;
  assign b_fire = b_valid_q && s_axil_bready;
  assign r_fire = r_valid_q && s_axil_rready;

  // A channel stays busy from its handshake until the response is taken,
  // so the ready of the next request is a register.
  assign aw_busy_next = (aw_busy_q || aw_fire) && !b_fire;
  assign w_busy_next = (w_busy_q || w_fire) && !b_fire;
  assign ar_busy_next = (ar_busy_q || ar_fire) && !r_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_busy_q  <= 1'b0;
      w_busy_q   <= 1'b0;
      ar_busy_q  <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_busy_q  <= aw_busy_next;
      w_busy_q   <= w_busy_next;
      ar_busy_q  <= ar_busy_next;
      aw_ready_q <= !aw_busy_next;
      w_ready_q  <= !w_busy_next;
      ar_ready_q <= !ar_busy_next;
    end
  end

  // Request capture
  always_ff @(posedge clk) begin
    if (aw_fire) aw_addr_q <= s_axil_awaddr;
    if (ar_fire) ar_addr_q <= s_axil_araddr;
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      if (aw_fire) aw_held_q <= 1'b1;
      else if (launch_write) aw_held_q <= 1'b0;
      if (w_fire) w_held_q <= 1'b1;
      else if (launch_write) w_held_q <= 1'b0;
      if (ar_fire) ar_held_q <= 1'b1;
      else if (launch_read) ar_held_q <= 1'b0;
    end
  end

  // Launch, write first
  assign launch_write  = !first_q && aw_held_q && w_held_q;
  assign launch_read   = !first_q && ar_held_q && !launch_write;
  assign launch_addr   = launch_write ? aw_addr_q : ar_addr_q;
  assign launch_region = launch_addr[AxilAddrW-1:OffsetW];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= launch_write || launch_read;
      second_q <= first_q;
    end
  end

  // Address decode
  always_ff @(posedge clk) begin
    if (launch_write || launch_read) begin
      write_q  <= launch_write;
      global_q <= launch_region == GlobalRegion;
      for (int c = 0; c < NumChannels; c++) begin
        channel_q[c] <= launch_region == FirstChannelRegion + RegionW'(c);
      end
      word_q <= launch_addr[OffsetW-1:OffsetW-WordW];
      data_q <= w_data_q;
      strb_q <= w_strb_q;
    end
  end

  assign access_first   = first_q;
  assign access_second  = second_q;
  assign access_write   = write_q;
  assign access_global  = global_q;
  assign access_channel = channel_q;
  assign access_word    = word_q;
  assign access_data    = data_q;
  assign access_strb    = strb_q;

  // Responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (second_q && write_q) b_valid_q <= 1'b1;
      else if (b_fire) b_valid_q <= 1'b0;
      if (second_q && !write_q) r_valid_q <= 1'b1;
      else if (r_fire) r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (second_q && write_q) b_resp_q <= write_error ? RespSlverr : RespOkay;
    if (second_q && !write_q) r_data_q <= read_data;
  end

  // Every ready and valid comes straight from its flop, so no path runs from
  // the reset input to the port. They are low from the first edge in reset.
  assign s_axil_awready = aw_ready_q;
  assign s_axil_wready  = w_ready_q;
  assign s_axil_arready = ar_ready_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = RespOkay;

endmodule
