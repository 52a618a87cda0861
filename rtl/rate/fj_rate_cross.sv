// Exact slope comparison of two hull segments, dj * lt >= dt * lj, for signed
// distortions and unsigned lengths. The distortions arrive as four signed
// 16-bit-aligned pieces each (the difference of two points taken piece by
// piece, without carries), and each length is cut into two 11-bit halves.
// Each half is multiplied in parts of 4, 4 and 3 bits, so the first stage
// holds only 17 x 4 multiplies, and the next stage sums the parts of both
// sides. We then fold the results into 16-bit columns and resolve the sign
// over three stages, so that no stage carries more than about 32 bits.
module fj_rate_cross
  import fj_rate_pkg::*;
(
    input  logic                                clk,
    input  logic signed [CrossPieces-1:0][16:0] dj,
    input  logic signed [CrossPieces-1:0][16:0] dt,
    input  logic        [    LenSumW-1:0]       lj,
    input  logic        [    LenSumW-1:0]       lt,
    output logic                                greater_equal
);

  localparam int unsigned HalfW = LenSumW / 2;
  localparam int unsigned NumParts = 3;
  localparam int unsigned PartW = 4;
  localparam int unsigned PartProductW = 17 + PartW + 1;
  localparam int unsigned ProductW = 17 + HalfW + 1;
  localparam int unsigned ColumnW = ProductW + 1;
  localparam int unsigned PairW = ColumnW + 16 + 1;
  localparam int unsigned Columns = CrossPieces + 1;

  logic [1:0][NumParts-1:0][PartW:0] lj_part;
  logic [1:0][NumParts-1:0][PartW:0] lt_part;

  for (genvar k = 0; k < 2; k++) begin : g_halves
    for (genvar p = 0; p < NumParts; p++) begin : g_parts
      localparam int unsigned Width = p == NumParts - 1 ? HalfW - PartW * (NumParts - 1) : PartW;

      assign lj_part[k][p] = (PartW + 1)'(lj[HalfW*k+PartW*p+:Width]);
      assign lt_part[k][p] = (PartW + 1)'(lt[HalfW*k+PartW*p+:Width]);
    end
  end

  // Stage 1: partial products of the length parts
  logic [1:0][NumParts-1:0][PartProductW-1:0] left_q [CrossPieces];
  logic [1:0][NumParts-1:0][PartProductW-1:0] right_q[CrossPieces];

  for (genvar i = 0; i < CrossPieces; i++) begin : g_products
    for (genvar k = 0; k < 2; k++) begin : g_half
      for (genvar p = 0; p < NumParts; p++) begin : g_part
        always_ff @(posedge clk) begin
          left_q[i][k][p]  <= PartProductW'($signed(dj[i]) * $signed(lt_part[k][p]));
          right_q[i][k][p] <= PartProductW'($signed(dt[i]) * $signed(lj_part[k][p]));
        end
      end
    end
  end

  // Stage 2: the difference of the two sides for each piece and half
  logic signed [ProductW:0] low_q [CrossPieces];
  logic signed [ProductW:0] high_q[CrossPieces];

  function automatic logic signed [ProductW:0] side_difference(
      input logic [NumParts-1:0][PartProductW-1:0] left,
      input logic [NumParts-1:0][PartProductW-1:0] right);
    side_difference = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      side_difference = side_difference + ((ProductW + 1)'($signed(left[p])) <<< (PartW * p)) -
          ((ProductW + 1)'($signed(right[p])) <<< (PartW * p));
    end
  endfunction

  for (genvar i = 0; i < CrossPieces; i++) begin : g_differences
    always_ff @(posedge clk) begin
      low_q[i]  <= side_difference(left_q[i][0], right_q[i][0]);
      high_q[i] <= side_difference(left_q[i][1], right_q[i][1]);
    end
  end

  // Stage 3: 16-bit columns. A low-half term of piece i sits at bit 16 i and
  // a high-half term at bit 16 i + 11, so each splits into the part inside
  // its column and the part carried into the next.
  logic signed [ColumnW-1:0] column_q[Columns];

  for (genvar m = 0; m < Columns; m++) begin : g_columns
    logic signed [ColumnW-1:0] own_part;
    logic signed [ColumnW-1:0] carried_part;

    if (m < CrossPieces) begin : g_inside
      assign own_part = ColumnW'({1'b0, low_q[m][15:0]}) + ColumnW'({1'b0, high_q[m][4:0], 11'd0});
    end else begin : g_no_inside
      assign own_part = '0;
    end

    if (m > 0) begin : g_carried
      assign carried_part = ColumnW'(low_q[m-1] >>> 16) + ColumnW'(high_q[m-1] >>> 5);
    end else begin : g_no_carried
      assign carried_part = '0;
    end

    always_ff @(posedge clk) column_q[m] <= own_part + carried_part;
  end

  // Stage 4: pairs of columns, 32 bits apart
  logic signed [  PairW-1:0] pair_low_q;
  logic signed [  PairW-1:0] pair_mid_q;
  logic signed [ColumnW-1:0] pair_high_q;

  always_ff @(posedge clk) begin
    pair_low_q  <= PairW'(column_q[0]) + (PairW'(column_q[1]) <<< 16);
    pair_mid_q  <= PairW'(column_q[2]) + (PairW'(column_q[3]) <<< 16);
    pair_high_q <= column_q[4];
  end

  // Stage 5: the carry of the low pair into the middle one. The low 32 bits
  // of each pair are not negative, so they cannot change the sign and only
  // the part above them is carried on.
  logic signed [33:0] middle_q;
  logic signed [PairW-33:0] middle_high_q;
  logic signed [ColumnW-1:0] top_q;

  always_ff @(posedge clk) begin
    middle_q      <= $signed({2'b00, pair_mid_q[31:0]}) + 34'(pair_low_q >>> 32);
    middle_high_q <= (PairW - 32)'(pair_mid_q >>> 32);
    top_q         <= pair_high_q;
  end

  // Stage 6: the sign of everything above the low 64 bits
  logic signed [ColumnW+1:0] upper;

  assign upper = (ColumnW + 2)'(top_q) + (ColumnW + 2)'(middle_high_q) + (ColumnW + 2)'(middle_q >>> 32);

  always_ff @(posedge clk) begin
    greater_equal <= !upper[ColumnW+1];
  end

endmodule
