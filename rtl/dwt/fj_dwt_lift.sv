// One 9/7 lifting step on one lane: base + round(COEF * (prev + next) / 2^22),
// saturated to the sample width. The constant is applied as shift-add terms of
// its canonical signed digits, which a carry-save tree reduces to two words in
// the first stage. The carry-propagate add is split at the rounding point over
// the second and third stages, so no stage holds more than a 26-bit carry chain.
// In the third stage the bits above the result's sign are added for both
// carries in, so the saturation test waits only for the carry out of the rest.
module fj_dwt_lift
  import fj_pkg::*;
  import fj_dwt_pkg::*;
#(
    parameter int signed COEF = Alpha
) (
    input  logic    clk,
    input  sample_t base,
    input  sample_t prev,
    input  sample_t next,
    output sample_t result,
    output logic    clip
);

  localparam int unsigned DigitSpan = 26;
  localparam int unsigned HighW = LiftProductW - LiftFracW;
  localparam int unsigned KeepW = SampleW - 1;
  localparam int unsigned TopW = HighW - KeepW;

  typedef logic [LiftProductW-1:0] wide_t;

  // Canonical signed digit of a positive value at one bit position
  function automatic int digit_at(int value, int position);
    int rest = value;
    int digit = 0;
    for (int i = 0; i <= position; i++) begin
      digit = 0;
      if (rest % 2 != 0) begin
        digit = 2 - rest % 4;
        rest  = rest - digit;
      end
      rest = rest / 2;
    end
    return digit;
  endfunction

  function automatic int digits_below(int value, int position);
    int count = 0;
    for (int i = 0; i < position; i++) if (digit_at(value, i) != 0) count++;
    return count;
  endfunction

  function automatic int negatives(int value, int sign);
    int count = 0;
    for (int i = 0; i < DigitSpan; i++) if (digit_at(value, i) * sign < 0) count++;
    return count;
  endfunction

  // Rows left after each carry-save level
  function automatic int rows_at(int rows, int level);
    int count = rows;
    for (int i = 0; i < level; i++) count = count - count / 3;
    return count;
  endfunction

  function automatic int levels_for(int rows);
    int level = 0;
    while (rows_at(rows, level) > 2) level++;
    return level;
  endfunction

  localparam int Sign = COEF < 0 ? -1 : 1;
  localparam int Magnitude = COEF < 0 ? -COEF : COEF;
  localparam int Digits = digits_below(Magnitude, DigitSpan);
  localparam int Terms = 2 * Digits + 2;
  localparam int CsaLevels = levels_for(Terms);
  // Each negated term is an inverted shift, and its +1 joins the rounding constant
  localparam longint Constant = (longint'(1) << (LiftFracW - 1)) + 2 * negatives(Magnitude, Sign);

  wide_t                 terms         [Terms];
  wide_t                 sum_word;
  wide_t                 carry_word;
  wide_t                 sum_q;
  wide_t                 carry_q;
  logic                  low_carry;
  logic                  low_carry_q;
  logic  [    HighW-1:0] sum_high_q;
  logic  [    HighW-1:0] carry_high_q;
  logic  [    KeepW-1:0] keep;
  logic                  keep_carry;
  logic  [     TopW-1:0] top_plain;
  logic  [     TopW-1:0] top_carried;
  logic  [     TopW-1:0] top;
  logic                  over_plain;
  logic                  over_carried;
  logic                  under_plain;
  logic                  under_carried;
  logic  [LiftFracW-1:0] low_unused;
  logic  [     TopW-1:0] top_q;

  // Shift-add terms of prev and next, the base and the constant
  for (genvar i = 0; i < DigitSpan; i++) begin : g_digit
    localparam int Digit = digit_at(Magnitude, i) * Sign;
    localparam int Slot = digits_below(Magnitude, i);
    if (Digit > 0) begin : g_plus
      assign terms[2*Slot]   = wide_t'(prev) << i;
      assign terms[2*Slot+1] = wide_t'(next) << i;
    end else if (Digit < 0) begin : g_minus
      assign terms[2*Slot]   = ~(wide_t'(prev) << i);
      assign terms[2*Slot+1] = ~(wide_t'(next) << i);
    end
  end

  assign terms[Terms-2] = wide_t'(base) << LiftFracW;
  assign terms[Terms-1] = wide_t'(Constant);

  // Carry-save tree
  always_comb begin
    wide_t rows[Terms];
    wide_t reduced[Terms];
    rows = terms;
    for (int level = 0; level < CsaLevels; level++) begin
      automatic int count = rows_at(Terms, level);
      automatic int groups = count / 3;
      reduced = rows;
      for (int g = 0; g < Terms / 3; g++) begin
        if (g < groups) begin
          reduced[2*g] = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
          reduced[2*g+1] = (rows[3*g] & rows[3*g+1] | rows[3*g] & rows[3*g+2] |
                            rows[3*g+1] & rows[3*g+2]) << 1;
        end
      end
      for (int r = 0; r < Terms; r++) begin
        if (r >= 3 * groups && r < count) reduced[r-groups] = rows[r];
      end
      rows = reduced;
    end
    sum_word   = rows[0];
    carry_word = rows[1];
  end

  always_ff @(posedge clk) begin
    sum_q   <= sum_word;
    carry_q <= carry_word;
  end

  // Low half, which only decides the carry into the kept bits
  assign {low_carry, low_unused} = (LiftFracW + 1)'(sum_q[LiftFracW-1:0]) +
      (LiftFracW + 1)'(carry_q[LiftFracW-1:0]);

  always_ff @(posedge clk) begin
    low_carry_q  <= low_carry;
    sum_high_q   <= sum_q[LiftProductW-1:LiftFracW];
    carry_high_q <= carry_q[LiftProductW-1:LiftFracW];
  end

  // High half and saturation
  assign {keep_carry, keep} = (KeepW + 1)'(sum_high_q[KeepW-1:0]) +
      (KeepW + 1)'(carry_high_q[KeepW-1:0]) + (KeepW + 1)'(low_carry_q);
  assign top_plain = sum_high_q[HighW-1:KeepW] + carry_high_q[HighW-1:KeepW];
  assign top_carried = top_plain + 1'b1;
  assign over_plain = !top_plain[TopW-1] && top_plain[TopW-2:0] != '0;
  assign over_carried = !top_carried[TopW-1] && top_carried[TopW-2:0] != '0;
  assign under_plain = top_plain[TopW-1] && top_plain[TopW-2:0] != '1;
  assign under_carried = top_carried[TopW-1] && top_carried[TopW-2:0] != '1;
  assign top = keep_carry ? top_carried : top_plain;

  always_ff @(posedge clk) begin
    if (keep_carry ? over_carried : over_plain) begin
      result <= sample_t'({1'b0, {(SampleW - 1) {1'b1}}});
    end else if (keep_carry ? under_carried : under_plain) begin
      result <= sample_t'({1'b1, {(SampleW - 1) {1'b0}}});
    end else begin
      result <= {top[0], keep};
    end
    top_q <= top;
  end

  // The saturation flag is decoded from the registered top bits, so that it
  // leaves with the result but stays off the adder's critical path
  assign clip = top_q != '0 && top_q != '1;

endmodule
