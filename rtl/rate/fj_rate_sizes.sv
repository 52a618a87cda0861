// Per-frame sizes of the rate unit: the fixed costs, the margin, the
// allotment, the kept units and the final bytes. The sums are long and rare,
// so each step adds its operands a part at a time, and the final bytes come
// from a shift-and-subtract division by seven.
module fj_rate_sizes
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Steps
    input  size_step_e step,
    input  logic       setup,
    input  logic       divide_clear,
    output logic       part_last,
    output logic       divide_done,

    // Frame figures
    input logic        [     CostW-1:0] empty_units,
    input logic        [          31:0] precinct_count,
    input logic        [PartCountW-1:0] part_count,
    input logic        [          31:0] budget,
    input logic        [    BytesW-1:0] coded_length,
    input logic signed [    AllotW-1:0] kept_left,
    input format_e                      format,
    input filter_e                      filter,
    input logic        [    LevelW-1:0] levels,
    input logic        [    LayerW-1:0] layers_m1,
    input logic                         precincts_coded,

    // Results
    output logic signed [AllotW-1:0] allotment,
    output logic        [      31:0] fixed_bytes,
    output logic        [      31:0] kept_bytes,
    output logic        [BytesW-1:0] coded_bytes
);

  localparam int unsigned DivideW = CostW + 2;
  localparam int unsigned DivideStepW = 6;
  localparam int unsigned PartW = 11;
  localparam int unsigned NumParts = 4;
  localparam int unsigned SelectW = $clog2(NumParts);
  localparam int unsigned PartIndexW = $clog2(NumParts + 1);
  localparam int unsigned WideW = PartW * NumParts;

  // The per-frame sums run to WideW bits, one part a cycle, and only their
  // low bits are read
  logic [     BytesW-1:0] main_bytes_q;
  logic [     BytesW-1:0] packets_q;
  logic [     BytesW-1:0] tile_bytes_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      WideW-1:0] fixed_q;
  logic [      WideW-1:0] margin_q;
  logic [      WideW-1:0] allotment_q;
  logic [      WideW-1:0] kept_units_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ PartIndexW-1:0] part_q;
  logic [    SelectW-1:0] part_select;
  logic                   part_state;
  logic [      WideW-1:0] sum_a;
  logic [      WideW-1:0] sum_b;
  logic [      WideW-1:0] sum_c;
  logic [            1:0] sum_first_carry;
  logic [      PartW-1:0] sum_a_q;
  logic [      PartW-1:0] sum_b_q;
  logic [      PartW-1:0] sum_c_q;
  logic [            1:0] sum_first_carry_q;
  logic                   sum_first_q;
  logic                   sum_valid_q;
  logic [            1:0] sum_carry_q;
  logic [      PartW+1:0] part_sum;
  // Division of the kept units by seven, rounded up
  logic [      WideW-1:0] dividend_q;
  // The quotient's top bit and the remainder's top bit stay zero, because
  // the kept units fit CostW + 1 bits and the remainder is below seven
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    DivideW-1:0] quotient_q;
  logic [            3:0] remainder_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DivideStepW-1:0] divide_step_q;
  logic [            3:0] remainder_shift;

  // Coded bytes of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      WideW-1:0] coded_total_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   coded_total_carry_q;
  logic [        PartW:0] coded_total_part;
  logic [      WideW-1:0] coded_length_wide;

  // Fixed costs: SOC, SIZ, COD and QCD, EOC, SOT and SOD per tile-part, and
  // one byte per packet
  always_ff @(posedge clk) begin
    if (setup) begin
      main_bytes_q <= BytesW'(2 + 40 + 14 + 5) + (format == FORMAT_MONO ? BytesW'(3) : BytesW'(9)) +
          (precincts_coded ? BytesW'(levels) + BytesW'(1) : '0) +
          (BytesW'(levels) * BytesW'(3) + BytesW'(1)) * (filter == FILTER_53 ? BytesW'(1) : BytesW'(2));
      packets_q <= BytesW'(precinct_count) * (BytesW'(layers_m1) + BytesW'(1));
      tile_bytes_q <= BytesW'(part_count) * BytesW'(14);
    end
  end

  // Per-frame sums: the fixed costs, the margin (budget less fixed costs),
  // the allotment (seven times the margin less the empty-block units), the
  // kept units (allotment less what is left) and the dividend (empty and
  // kept units plus six). Each state adds three operands in parts of PartW
  // bits from the low part up, one part a cycle, with the carry between
  // parts registered. The parts of the operands are picked into registers a
  // cycle ahead of their add, so a state lasts NumParts + 1 cycles.
  // Subtrahends go in inverted, with their ones in the first carry.
  assign part_state  = step inside {SIZE_FIXED, SIZE_MARGIN, SIZE_ALLOT, SIZE_KEPT, SIZE_DIVIDEND};
  assign part_last   = part_q == PartIndexW'(NumParts);
  assign part_select = SelectW'(part_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q      <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      part_q      <= !part_state || part_last ? '0 : part_q + 1'b1;
      sum_valid_q <= part_state && !part_last;
    end
  end

  always_comb begin
    sum_a           = '0;
    sum_b           = '0;
    sum_c           = '0;
    sum_first_carry = '0;
    case (step)
      SIZE_FIXED: begin
        sum_a           = WideW'(main_bytes_q);
        sum_b           = WideW'(tile_bytes_q);
        sum_c           = WideW'(packets_q);
        sum_first_carry = 2'd2;
      end
      SIZE_MARGIN: begin
        sum_a           = WideW'(budget);
        sum_b           = ~WideW'(fixed_q[BytesW-1:0]);
        sum_first_carry = 2'd1;
      end
      SIZE_ALLOT: begin
        sum_a           = margin_q << 3;
        sum_b           = ~margin_q;
        sum_c           = ~WideW'(empty_units);
        sum_first_carry = 2'd2;
      end
      SIZE_KEPT: begin
        sum_a           = allotment_q;
        sum_b           = ~WideW'($unsigned(kept_left));
        sum_first_carry = 2'd1;
      end
      SIZE_DIVIDEND: begin
        sum_a = WideW'(empty_units);
        sum_b = WideW'($signed(kept_units_q[AllotW-1:0]));
        sum_c = WideW'(UnitsPerByte - 1);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    sum_a_q           <= sum_a[PartW*part_select+:PartW];
    sum_b_q           <= sum_b[PartW*part_select+:PartW];
    sum_c_q           <= sum_c[PartW*part_select+:PartW];
    sum_first_carry_q <= sum_first_carry;
    sum_first_q       <= part_select == '0;
  end

  assign part_sum = (PartW + 2)'(sum_a_q) + (PartW + 2)'(sum_b_q) + (PartW + 2)'(sum_c_q) +
      (PartW + 2)'(sum_first_q ? sum_first_carry_q : sum_carry_q);

  // Each part enters its result at the top and the parts before it move
  // down, so after the last part every result sits in place
  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      sum_carry_q <= part_sum[PartW+1:PartW];
      if (step == SIZE_FIXED) fixed_q <= {part_sum[PartW-1:0], fixed_q[WideW-1:PartW]};
      if (step == SIZE_MARGIN) margin_q <= {part_sum[PartW-1:0], margin_q[WideW-1:PartW]};
      if (step == SIZE_ALLOT) allotment_q <= {part_sum[PartW-1:0], allotment_q[WideW-1:PartW]};
      if (step == SIZE_KEPT) kept_units_q <= {part_sum[PartW-1:0], kept_units_q[WideW-1:PartW]};
    end
  end

  // The allotment and the margin before it wrap at AllotW bits
  assign allotment = allotment_q[AllotW-1:0];

  // Kept bytes: ceil((empty units + kept units) / 7) by shift and subtract
  assign remainder_shift = {remainder_q[2:0], dividend_q[DivideW-1]};

  always_ff @(posedge clk) begin
    if (divide_clear) begin
      quotient_q <= '0;
      remainder_q <= '0;
      divide_step_q <= '0;
    end else if (step == SIZE_DIVIDEND && sum_valid_q) begin
      dividend_q <= {part_sum[PartW-1:0], dividend_q[WideW-1:PartW]};
    end else if (step == SIZE_DIVIDE && divide_step_q != DivideStepW'(DivideW)) begin
      dividend_q    <= dividend_q << 1;
      divide_step_q <= divide_step_q + 1'b1;
      if (remainder_shift >= 4'(UnitsPerByte)) begin
        remainder_q <= remainder_shift - 4'(UnitsPerByte);
        quotient_q  <= {quotient_q[DivideW-2:0], 1'b1};
      end else begin
        remainder_q <= remainder_shift;
        quotient_q  <= {quotient_q[DivideW-2:0], 1'b0};
      end
    end
  end

  // Coded bytes of the frame, formed part by part beside the margin, from
  // the fixed costs and the summed pass lengths
  assign coded_length_wide = WideW'(coded_length);
  assign coded_total_part = (PartW + 1)'(fixed_q[PartW*part_select+:PartW]) +
      (PartW + 1)'(coded_length_wide[PartW*part_select+:PartW]) +
      (PartW + 1)'(part_select != '0 && coded_total_carry_q);

  always_ff @(posedge clk) begin
    if (step == SIZE_MARGIN && !part_last) begin
      coded_total_q[PartW*part_select+:PartW] <= coded_total_part[PartW-1:0];
      coded_total_carry_q                     <= coded_total_part[PartW];
    end
  end

  assign divide_done = divide_step_q == DivideStepW'(DivideW);
  assign fixed_bytes = fixed_q[31:0];
  assign kept_bytes  = quotient_q[31:0];
  assign coded_bytes = coded_total_q[BytesW-1:0];

endmodule
