// DRAM port: read and write arbiters in front of the one AXI4 master. Each
// side arbitrates its clients round robin, splits bursts at 4 KiB boundaries
// and returns responses to the client named in the ID. Every valid and ready
// at both boundaries comes from a register and stays low during reset. A
// client must take every R beat and B response in the cycle it is offered,
// so r_ready and b_ready are only checked, never used.
module fj_mem
  import fj_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           fj_mem_rd_if.mem                rd           [ NumReadClients],
           fj_mem_wr_if.mem                wr           [NumWriteClients],
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic            [  AxiIdW-1:0] m_axi_awid,
    output logic            [AxiAddrW-1:0] m_axi_awaddr,
    output logic            [         7:0] m_axi_awlen,
    output logic            [         2:0] m_axi_awsize,
    output logic            [         1:0] m_axi_awburst,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic            [AxiDataW-1:0] m_axi_wdata,
    output logic            [AxiStrbW-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic            [  AxiIdW-1:0] m_axi_bid,
    input  logic            [         1:0] m_axi_bresp,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic            [  AxiIdW-1:0] m_axi_arid,
    output logic            [AxiAddrW-1:0] m_axi_araddr,
    output logic            [         7:0] m_axi_arlen,
    output logic            [         2:0] m_axi_arsize,
    output logic            [         1:0] m_axi_arburst,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic            [  AxiIdW-1:0] m_axi_rid,
    input  logic            [AxiDataW-1:0] m_axi_rdata,
    input  logic            [         1:0] m_axi_rresp,
    input  logic                           m_axi_rlast
);

  logic                                      enable_q;
  logic  [ NumReadClients-1:0]               read_ar_valid;
  logic  [ NumReadClients-1:0]               read_ar_ready;
  addr_t [ NumReadClients-1:0]               read_ar_addr;
  logic  [ NumReadClients-1:0][ MemLenW-1:0] read_ar_len;
  logic  [ NumReadClients-1:0][ MemTagW-1:0] read_ar_tag;
  logic  [ NumReadClients-1:0]               read_r_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which asserts that every beat is taken
  logic  [ NumReadClients-1:0]               read_r_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic  [ NumReadClients-1:0][AxiDataW-1:0] read_r_data;
  logic  [ NumReadClients-1:0]               read_r_last;
  logic  [ NumReadClients-1:0]               read_r_error;
  logic  [ NumReadClients-1:0][ MemTagW-1:0] read_r_tag;
  logic  [NumWriteClients-1:0]               write_aw_valid;
  logic  [NumWriteClients-1:0]               write_aw_ready;
  addr_t [NumWriteClients-1:0]               write_aw_addr;
  logic  [NumWriteClients-1:0][ MemLenW-1:0] write_aw_len;
  logic  [NumWriteClients-1:0][ MemTagW-1:0] write_aw_tag;
  logic  [NumWriteClients-1:0]               write_w_valid;
  logic  [NumWriteClients-1:0]               write_w_ready;
  logic  [NumWriteClients-1:0][AxiDataW-1:0] write_w_data;
  logic  [NumWriteClients-1:0][AxiStrbW-1:0] write_w_strb;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which compares it with the piece lengths
  logic  [NumWriteClients-1:0]               write_w_last;
  // verilator lint_on UNUSEDSIGNAL
  logic  [NumWriteClients-1:0]               write_b_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which asserts that every response is taken
  logic  [NumWriteClients-1:0]               write_b_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic  [NumWriteClients-1:0]               write_b_error;
  logic  [NumWriteClients-1:0][ MemTagW-1:0] write_b_tag;

  // Port enable
  // Readies come from skid registers that clear to empty, which would raise
  // them during reset. They are gated with this flag, which is high from the
  // second cycle after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Read clients
  for (genvar client = 0; client < NumReadClients; client++) begin : g_read_client
    assign read_ar_valid[client] = rd[client].ar_valid;
    assign read_ar_addr[client]  = rd[client].ar_addr;
    assign read_ar_len[client]   = rd[client].ar_len;
    assign read_ar_tag[client]   = rd[client].ar_tag;
    assign read_r_ready[client]  = rd[client].r_ready;
    assign rd[client].ar_ready   = read_ar_ready[client];
    assign rd[client].r_valid    = read_r_valid[client];
    assign rd[client].r_data     = read_r_data[client];
    assign rd[client].r_last     = read_r_last[client];
    assign rd[client].r_error    = read_r_error[client];
    assign rd[client].r_tag      = read_r_tag[client];
  end

  // Write clients
  // The client's w_last is not used. W beats are counted against the
  // request length instead.
  for (genvar client = 0; client < NumWriteClients; client++) begin : g_write_client
    assign write_aw_valid[client] = wr[client].aw_valid;
    assign write_aw_addr[client]  = wr[client].aw_addr;
    assign write_aw_len[client]   = wr[client].aw_len;
    assign write_aw_tag[client]   = wr[client].aw_tag;
    assign write_w_valid[client]  = wr[client].w_valid;
    assign write_w_data[client]   = wr[client].w_data;
    assign write_w_strb[client]   = wr[client].w_strb;
    assign write_w_last[client]   = wr[client].w_last;
    assign write_b_ready[client]  = wr[client].b_ready;
    assign wr[client].aw_ready    = write_aw_ready[client];
    assign wr[client].w_ready     = write_w_ready[client];
    assign wr[client].b_valid     = write_b_valid[client];
    assign wr[client].b_error     = write_b_error[client];
    assign wr[client].b_tag       = write_b_tag[client];
  end

  fj_mem_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable_q),
      .client_ar_valid(read_ar_valid),
      .client_ar_ready(read_ar_ready),
      .client_ar_addr (read_ar_addr),
      .client_ar_len  (read_ar_len),
      .client_ar_tag  (read_ar_tag),
      .client_r_valid (read_r_valid),
      .client_r_data  (read_r_data),
      .client_r_last  (read_r_last),
      .client_r_error (read_r_error),
      .client_r_tag   (read_r_tag),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  fj_mem_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable_q),
      .client_aw_valid(write_aw_valid),
      .client_aw_ready(write_aw_ready),
      .client_aw_addr (write_aw_addr),
      .client_aw_len  (write_aw_len),
      .client_aw_tag  (write_aw_tag),
      .client_w_valid (write_w_valid),
      .client_w_ready (write_w_ready),
      .client_w_data  (write_w_data),
      .client_w_strb  (write_w_strb),
      .client_b_valid (write_b_valid),
      .client_b_error (write_b_error),
      .client_b_tag   (write_b_tag),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

endmodule
