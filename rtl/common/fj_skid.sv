// Two-entry skid buffer. Both out_valid and in_ready come from registers, so
// no combinational path crosses it in either direction. A transfer that
// arrives while the output is stalled waits in the skid register, and
// in_ready drops until that register drains.
module fj_skid #(
    parameter int unsigned WIDTH = 32,
    // At a block output, valid comes straight from its flop so that no path
    // runs from the reset input to the port. It is then low from the first
    // clock edge in reset rather than at once.
    parameter bit VALID_FROM_FLOP = 1'b0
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

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             out_load;
  logic             push;

  // The registers ignore the reset input, which overrides them anyway
  assign push     = in_valid && !skid_valid_q;
  assign out_load = !out_valid_q || out_ready;

  // Data registers
  always_ff @(posedge clk) begin
    if (out_load) out_data_q <= skid_valid_q ? skid_data_q : in_data;
    if (push && !out_load) skid_data_q <= in_data;
  end

  // Valid registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q  <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Nothing is taken or offered during reset
  assign in_ready  = rst_n && !skid_valid_q;
  assign out_valid = (VALID_FROM_FLOP || rst_n) && out_valid_q;
  assign out_data  = out_data_q;

endmodule
