// Test top for the common library: every instance on flat ports for the C++ harness
module fj_common_tb #(
    parameter int unsigned FifoCount = 8,
    parameter int unsigned DataWidth = 32,
    parameter int unsigned CountWidth = 16,
    parameter int unsigned SliceCount = 2,
    parameter int unsigned Requesters = 5,
    parameter int unsigned RamCount = 3,
    parameter int unsigned RamAddrWidth = 16,
    parameter int unsigned RamDataWidth = 160
) (
    input logic clk,
    input logic rst_n,

    // FIFOs
    input  logic [FifoCount-1:0]                 fifo_in_valid,
    output logic [FifoCount-1:0]                 fifo_in_ready,
    input  logic [FifoCount-1:0][ DataWidth-1:0] fifo_in_data,
    output logic [FifoCount-1:0]                 fifo_out_valid,
    input  logic [FifoCount-1:0]                 fifo_out_ready,
    output logic [FifoCount-1:0][ DataWidth-1:0] fifo_out_data,
    output logic [FifoCount-1:0][CountWidth-1:0] fifo_count,
    output logic [FifoCount-1:0]                 fifo_full,
    output logic [FifoCount-1:0]                 fifo_empty,
    output logic [FifoCount-1:0]                 fifo_almost_full,

    // Skid buffer (0) and register slice (1)
    input  logic [SliceCount-1:0]                slice_in_valid,
    output logic [SliceCount-1:0]                slice_in_ready,
    input  logic [SliceCount-1:0][DataWidth-1:0] slice_in_data,
    output logic [SliceCount-1:0]                slice_out_valid,
    input  logic [SliceCount-1:0]                slice_out_ready,
    output logic [SliceCount-1:0][DataWidth-1:0] slice_out_data,

    // Arbiter
    input  logic [        Requesters-1:0] arb_request,
    input  logic                          arb_hold,
    input  logic                          arb_ready,
    output logic                          arb_grant_valid,
    output logic [        Requesters-1:0] arb_grant,
    output logic [$clog2(Requesters)-1:0] arb_grant_index,

    // Single-port RAMs
    input  logic [RamCount-1:0]                   sp_ce,
    input  logic [RamCount-1:0]                   sp_we,
    input  logic [RamCount-1:0][RamAddrWidth-1:0] sp_addr,
    input  logic [RamCount-1:0][RamDataWidth-1:0] sp_wdata,
    output logic [RamCount-1:0][RamDataWidth-1:0] sp_rdata,

    // Two-port RAMs
    input  logic [RamCount-1:0]                   tp_read_en,
    input  logic [RamCount-1:0][RamAddrWidth-1:0] tp_read_addr,
    output logic [RamCount-1:0][RamDataWidth-1:0] tp_read_data,
    input  logic [RamCount-1:0]                   tp_write_en,
    input  logic [RamCount-1:0][RamAddrWidth-1:0] tp_write_addr,
    input  logic [RamCount-1:0][RamDataWidth-1:0] tp_write_data
);

  // FIFO configurations: flops, flops with head register, power of two,
  // RAM storage held in flops, RAM storage on macros, single entry, and
  // deep flop arrays of other than a power of two with and without the head
  // register
  localparam int unsigned FifoWidth[FifoCount] = '{16, 16, 16, 16, 32, 16, 32, 24};
  localparam int unsigned FifoDepth[FifoCount] = '{5, 7, 16, 3, 300, 1, 48, 12};
  localparam bit FifoOutputReg[FifoCount] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  localparam string FifoStorage[FifoCount] = '{
      "auto",
      "auto",
      "auto",
      "ram",
      "auto",
      "auto",
      "flops",
      "auto"
  };
  localparam int unsigned FifoAlmostFull[FifoCount] = '{4, 5, 12, 2, 290, 1, 28, 11};

  // RAM configurations: macros tiled in depth, in depth and width, and flops
  localparam int unsigned SpDepth[RamCount] = '{1024, 300, 64};
  localparam int unsigned SpWidth[RamCount] = '{22, 130, 40};
  localparam int unsigned TpDepth[RamCount] = '{200, 64, 40};
  localparam int unsigned TpWidth[RamCount] = '{50, 100, 20};

  for (genvar i = 0; i < FifoCount; i++) begin : g_fifo
    localparam int unsigned Width = FifoWidth[i];
    localparam int unsigned Depth = FifoDepth[i];
    localparam int unsigned Counter = $clog2(Depth + 1);

    logic [Counter-1:0] count;

    fj_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth),
        .OUTPUT_REG(FifoOutputReg[i]),
        .STORAGE(FifoStorage[i]),
        .ALMOST_FULL_LEVEL(FifoAlmostFull[i])
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fifo_in_valid[i]),
        .in_ready   (fifo_in_ready[i]),
        .in_data    (fifo_in_data[i][Width-1:0]),
        .out_valid  (fifo_out_valid[i]),
        .out_ready  (fifo_out_ready[i]),
        .out_data   (fifo_out_data[i][Width-1:0]),
        .count      (count),
        .full       (fifo_full[i]),
        .empty      (fifo_empty[i]),
        .almost_full(fifo_almost_full[i])
    );

    assign fifo_count[i] = CountWidth'(count);
    if (Width < DataWidth) begin : g_pad
      assign fifo_out_data[i][DataWidth-1:Width] = '0;
    end
  end

  fj_skid #(
      .WIDTH(DataWidth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid[0]),
      .in_ready (slice_in_ready[0]),
      .in_data  (slice_in_data[0]),
      .out_valid(slice_out_valid[0]),
      .out_ready(slice_out_ready[0]),
      .out_data (slice_out_data[0])
  );

  fj_pipe #(
      .WIDTH(DataWidth)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid[1]),
      .in_ready (slice_in_ready[1]),
      .in_data  (slice_in_data[1]),
      .out_valid(slice_out_valid[1]),
      .out_ready(slice_out_ready[1]),
      .out_data (slice_out_data[1])
  );

  fj_rr_arb #(
      .N(Requesters)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .hold       (arb_hold),
      .ready      (arb_ready),
      .grant_valid(arb_grant_valid),
      .grant      (arb_grant),
      .grant_index(arb_grant_index)
  );

  for (genvar i = 0; i < RamCount; i++) begin : g_sp
    localparam int unsigned Depth = SpDepth[i];
    localparam int unsigned Width = SpWidth[i];
    localparam int unsigned AddrWidth = $clog2(Depth);

    fj_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (sp_ce[i]),
        .we   (sp_we[i]),
        .addr (sp_addr[i][AddrWidth-1:0]),
        .wdata(sp_wdata[i][Width-1:0]),
        .rdata(sp_rdata[i][Width-1:0])
    );

    assign sp_rdata[i][RamDataWidth-1:Width] = '0;

    // The test reads only words it has written
    fj_ram_chk #(
        .DEPTH(Depth),
        .CHECK_UNWRITTEN(1'b1)
    ) u_written_chk (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (sp_ce[i] && !sp_we[i]),
        .read_addr (sp_addr[i][AddrWidth-1:0]),
        .write_en  (sp_ce[i] && sp_we[i]),
        .write_addr(sp_addr[i][AddrWidth-1:0])
    );
  end

  for (genvar i = 0; i < RamCount; i++) begin : g_tp
    localparam int unsigned Depth = TpDepth[i];
    localparam int unsigned Width = TpWidth[i];
    localparam int unsigned AddrWidth = $clog2(Depth);

    fj_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (tp_read_en[i]),
        .read_addr (tp_read_addr[i][AddrWidth-1:0]),
        .read_data (tp_read_data[i][Width-1:0]),
        .write_en  (tp_write_en[i]),
        .write_addr(tp_write_addr[i][AddrWidth-1:0]),
        .write_data(tp_write_data[i][Width-1:0])
    );

    assign tp_read_data[i][RamDataWidth-1:Width] = '0;

    fj_ram_chk #(
        .DEPTH(Depth),
        .CHECK_UNWRITTEN(1'b1)
    ) u_written_chk (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (tp_read_en[i]),
        .read_addr (tp_read_addr[i][AddrWidth-1:0]),
        .write_en  (tp_write_en[i]),
        .write_addr(tp_write_addr[i][AddrWidth-1:0])
    );
  end

endmodule
