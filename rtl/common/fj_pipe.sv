// Valid/ready register slice with one data register. Valid and data are
// registered but in_ready is !out_valid || out_ready, so out_ready reaches
// in_ready through one gate. Use fj_skid where ready must be registered too,
// as at every unit boundary.
module fj_pipe #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             valid_q;
  logic [WIDTH-1:0] data_q;

  logic             load;

  // Nothing is taken during reset, and out_valid comes from its flop. The
  // registers ignore the reset input, which overrides them anyway.
  assign load     = !valid_q || out_ready;
  assign in_ready = rst_n && load;

  always_ff @(posedge clk) begin
    if (in_valid && load) data_q <= in_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (load) valid_q <= in_valid;
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;

endmodule
