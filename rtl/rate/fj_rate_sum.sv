// Running sum kept in parts of PART_WIDTH bits. Each part takes its slice
// of the addend and the registered carry of the part below, so no carry
// chain is longer than a part, and the sum is exact once no add has come
// for as many cycles as there are parts above the lowest.
module fj_rate_sum #(
    parameter int unsigned WIDTH = 40,
    parameter int unsigned ADD_WIDTH = 12,
    parameter int unsigned PART_WIDTH = 12
) (
    input  logic                 clk,
    input  logic                 clear,
    input  logic                 add_valid,
    input  logic [ADD_WIDTH-1:0] add_value,
    output logic [    WIDTH-1:0] sum
);

  localparam int unsigned NumParts = (WIDTH + PART_WIDTH - 1) / PART_WIDTH;

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    localparam int unsigned Lsb = p * PART_WIDTH;
    localparam int unsigned Width = p == NumParts - 1 ? WIDTH - Lsb : PART_WIDTH;

    logic [Width-1:0] part_q;
    logic [Width-1:0] addend;
    logic             carry_in;
    // The top part's carry is dropped, so the sum wraps at WIDTH bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic             carry_q;
    logic [  Width:0] part_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Lsb < ADD_WIDTH) begin : g_addend
      localparam int unsigned SliceW = ADD_WIDTH - Lsb < Width ? ADD_WIDTH - Lsb : Width;

      assign addend = add_valid ? Width'(add_value[Lsb+:SliceW]) : '0;
    end else begin : g_no_addend
      assign addend = '0;
    end

    if (p == 0) begin : g_first
      assign carry_in = 1'b0;
    end else begin : g_carried
      assign carry_in = g_part[p-1].carry_q;
    end

    assign part_sum = {1'b0, part_q} + (Width + 1)'(addend) + (Width + 1)'(carry_in);

    always_ff @(posedge clk) begin
      if (clear) begin
        part_q  <= '0;
        carry_q <= 1'b0;
      end else begin
        part_q  <= part_sum[Width-1:0];
        carry_q <= part_sum[Width];
      end
    end

    assign sum[Lsb+:Width] = part_q;
  end

endmodule
