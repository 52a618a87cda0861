// AXI4-Lite slave protocol checker of the register file
module fj_csr_axil_chk
  import fj_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic [AxilDataW-1:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp
);

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Accesses between request and response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (aw_fire) aw_open_q <= 1'b1;
      else if (b_fire) aw_open_q <= 1'b0;
      if (w_fire) w_open_q <= 1'b1;
      else if (b_fire) w_open_q <= 1'b0;
      if (ar_fire) ar_open_q <= 1'b1;
      else if (r_fire) ar_open_q <= 1'b0;
    end
  end

  // Quiet from the second reset cycle, since every output comes from a flop
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(s_axil_awready || s_axil_wready ||
      s_axil_arready || s_axil_bvalid || s_axil_rvalid))
  else $error("%m: ready or valid high in reset");

  // Responses hold until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("%m: write response changed before bready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("%m: read data changed before rready");

  // One access outstanding each way
  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q |-> !s_axil_awready)
  else $error("%m: second write address accepted before the response");

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_open_q |-> !s_axil_wready)
  else $error("%m: second write data accepted before the response");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q |-> !s_axil_arready)
  else $error("%m: second read accepted before the data");

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q && w_open_q)
  else $error("%m: write response without address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q)
  else $error("%m: read data without a read address");

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("%m: read answered with an error");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("%m: unknown ready or valid");

endmodule
