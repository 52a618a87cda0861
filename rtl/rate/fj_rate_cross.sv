// Exact slope comparison of two hull segments, dj * lt >= dt * lj, for signed
// distortions and unsigned lengths. The distortions arrive as four signed
// 16-bit-aligned pieces each (the difference of two points taken piece by
// piece, without carries), and each length is cut into two 11-bit halves.
// The first stage forms each piece's product with each half in carry-save
// form, so no carry chain follows the wide fan-out of the length bits, and
// the second stage adds the two vectors. The two after take the difference
// of the sides. We then fold the results into 16-bit columns over two stages
// and resolve the sign over four more.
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
  localparam int unsigned ProductW = 17 + HalfW + 1;
  localparam int unsigned ColumnW = ProductW + 1;
  localparam int unsigned PairW = ColumnW + 16 + 1;
  localparam int unsigned UpperW = PairW - 16;
  localparam int unsigned UpperLowW = 15;
  localparam int unsigned SideW = ProductW + 1;
  localparam int unsigned Columns = CrossPieces + 1;

  typedef logic [SideW-1:0] side_t;

  // Rows of one product, a piece times one length half, taken down to two
  // by rows of full adders. The sum and the carries are exact modulo
  // 2^SideW, which holds the signed product.
  function automatic logic [1:0][SideW-1:0] carry_save(input logic signed [16:0] piece,
                                                       input logic [HalfW-1:0] half);
    side_t rows[HalfW];
    side_t sum;
    side_t carry;
    int unsigned count;
    int unsigned next;

    for (int unsigned b = 0; b < HalfW; b++) begin
      rows[b] = half[b] ? side_t'($signed(piece)) << b : '0;
    end
    count = HalfW;
    for (int unsigned level = 0; level < HalfW; level++) begin
      if (count > 2) begin
        next = 0;
        for (int unsigned k = 0; k + 2 < HalfW; k += 3) begin
          if (k + 2 < count) begin
            sum          = rows[k] ^ rows[k+1] ^ rows[k+2];
            carry        = (rows[k] & rows[k+1]) | (rows[k] & rows[k+2]) | (rows[k+1] & rows[k+2]);
            rows[next]   = sum;
            rows[next+1] = carry << 1;
            next         = next + 2;
          end
        end
        for (int unsigned k = 0; k < HalfW; k++) begin
          if (k >= count - count % 3 && k < count) begin
            rows[next] = rows[k];
            next       = next + 1;
          end
        end
        count = next;
      end
    end
    carry_save = {rows[1], rows[0]};
  endfunction

  // Stage 1: carry-save products of each piece with each length half
  logic [1:0][1:0][SideW-1:0] left_q [CrossPieces];
  logic [1:0][1:0][SideW-1:0] right_q[CrossPieces];

  for (genvar i = 0; i < CrossPieces; i++) begin : g_products
    for (genvar k = 0; k < 2; k++) begin : g_half
      always_ff @(posedge clk) begin
        left_q[i][k]  <= carry_save(dj[i], lt[HalfW*k+:HalfW]);
        right_q[i][k] <= carry_save(dt[i], lj[HalfW*k+:HalfW]);
      end
    end
  end

  // Stage 2: the two vectors of each product added
  logic signed [SideW-1:0] left_low_q  [CrossPieces];
  logic signed [SideW-1:0] left_high_q [CrossPieces];
  logic signed [SideW-1:0] right_low_q [CrossPieces];
  logic signed [SideW-1:0] right_high_q[CrossPieces];

  for (genvar i = 0; i < CrossPieces; i++) begin : g_sides
    always_ff @(posedge clk) begin
      left_low_q[i]   <= left_q[i][0][0] + left_q[i][0][1];
      left_high_q[i]  <= left_q[i][1][0] + left_q[i][1][1];
      right_low_q[i]  <= right_q[i][0][0] + right_q[i][0][1];
      right_high_q[i] <= right_q[i][1][0] + right_q[i][1][1];
    end
  end

  // Stages 3 and 4: the difference of the two sides, the low 16 bits with
  // their borrow first and the upper bits a stage later. A low-half term of
  // piece i sits at bit 16 i and a high-half term at bit 16 i + 11, so each
  // splits into the part inside its column and the part carried into the
  // next. Stage 4 keeps the carried parts and sums the parts inside.
  localparam int unsigned UpperSideW = SideW - 16;
  localparam int unsigned OwnW = 17;
  localparam int unsigned HighCarriedW = SideW - 5;

  logic        [            15:0] difference_low_q   [          2] [CrossPieces];
  logic                           difference_borrow_q[          2] [CrossPieces];
  logic signed [  UpperSideW-1:0] left_upper_q       [          2] [CrossPieces];
  logic signed [  UpperSideW-1:0] right_upper_q      [          2] [CrossPieces];
  logic        [        OwnW-1:0] own_q              [CrossPieces];
  logic signed [  UpperSideW-1:0] low_carried_q      [CrossPieces];
  logic signed [HighCarriedW-1:0] high_carried_q     [CrossPieces];

  for (genvar i = 0; i < CrossPieces; i++) begin : g_differences
    for (genvar k = 0; k < 2; k++) begin : g_half
      logic signed [SideW-1:0] left;
      logic signed [SideW-1:0] right;
      logic        [     16:0] low;

      assign left  = k == 0 ? left_low_q[i] : left_high_q[i];
      assign right = k == 0 ? right_low_q[i] : right_high_q[i];
      assign low   = {1'b0, left[15:0]} - {1'b0, right[15:0]};

      always_ff @(posedge clk) begin
        difference_low_q[k][i]    <= low[15:0];
        difference_borrow_q[k][i] <= low[16];
        left_upper_q[k][i]        <= left[SideW-1:16];
        right_upper_q[k][i]       <= right[SideW-1:16];
      end
    end

    always_ff @(posedge clk) begin
      own_q[i] <= {1'b0, difference_low_q[0][i]} + {1'b0, difference_low_q[1][i][4:0], 11'd0};
      low_carried_q[i] <= left_upper_q[0][i] - right_upper_q[0][i] -
          UpperSideW'(difference_borrow_q[0][i]);
      high_carried_q[i] <= {
        left_upper_q[1][i] - right_upper_q[1][i] - UpperSideW'(difference_borrow_q[1][i]),
        difference_low_q[1][i][15:5]
      };
    end
  end

  // Stage 5: 16-bit columns, each the sum of the part inside it and the two
  // parts carried from the column below
  localparam int unsigned ColumnLowW = 15;

  logic        [        ColumnLowW-1:0] column_low_q  [Columns];
  logic        [                   1:0] column_carry_q[Columns];
  logic        [ColumnW-ColumnLowW-1:0] column_high_q [Columns];
  logic signed [           ColumnW-1:0] column_q      [Columns];

  for (genvar m = 0; m < Columns; m++) begin : g_columns
    logic signed [ColumnW-1:0] own_part;
    logic signed [ColumnW-1:0] low_part;
    logic signed [ColumnW-1:0] high_part;

    if (m < CrossPieces) begin : g_inside
      assign own_part = ColumnW'(own_q[m]);
    end else begin : g_no_inside
      assign own_part = '0;
    end

    if (m > 0) begin : g_carried
      assign low_part  = ColumnW'(low_carried_q[m-1]);
      assign high_part = ColumnW'(high_carried_q[m-1]);
    end else begin : g_no_carried
      assign low_part  = '0;
      assign high_part = '0;
    end

    // The three terms are summed as 15 low bits with their carries, and the
    // high bits without them, so that no carry chain passes 16 bits
    logic [ColumnLowW+1:0] low_sum;

    assign low_sum = (ColumnLowW + 2)'(own_part[ColumnLowW-1:0]) +
        (ColumnLowW + 2)'(low_part[ColumnLowW-1:0]) + (ColumnLowW + 2)'(high_part[ColumnLowW-1:0]);

    always_ff @(posedge clk) begin
      column_low_q[m] <= low_sum[ColumnLowW-1:0];
      column_carry_q[m] <= low_sum[ColumnLowW+1:ColumnLowW];
      column_high_q[m]  <= own_part[ColumnW-1:ColumnLowW] + low_part[ColumnW-1:ColumnLowW] +
          high_part[ColumnW-1:ColumnLowW];
    end

    // Stage 6: the low carries into the high bits
    always_ff @(posedge clk) begin
      column_q[m] <= {
        column_high_q[m] + (ColumnW - ColumnLowW)'(column_carry_q[m]), column_low_q[m]
      };
    end
  end

  // Stages 7 and 8: pairs of columns, 32 bits apart. The lower column's
  // low 16 bits pass, and the rest of the pair is the lower column's upper
  // bits plus the upper column, summed as 15 low bits with their carry and
  // the high bits a stage later.
  logic        [                15:0] low_column_q  [2];
  logic        [       UpperLowW-1:0] upper_low_q   [2];
  logic                               upper_carry_q [2];
  logic signed [UpperW-UpperLowW-1:0] lower_top_q   [2];
  logic signed [UpperW-UpperLowW-1:0] upper_top_q   [2];
  logic signed [         ColumnW-1:0] high_column_q;

  for (genvar k = 0; k < 2; k++) begin : g_pair_parts
    logic signed [ UpperW-1:0] lower_rest;
    logic signed [ UpperW-1:0] upper_column;
    logic        [UpperLowW:0] upper_low;

    assign lower_rest = UpperW'(column_q[2*k] >>> 16);
    assign upper_column = UpperW'(column_q[2*k+1]);
    assign upper_low    = (UpperLowW + 1)'(lower_rest[UpperLowW-1:0]) +
        (UpperLowW + 1)'(upper_column[UpperLowW-1:0]);

    always_ff @(posedge clk) begin
      low_column_q[k]  <= column_q[2*k][15:0];
      upper_low_q[k]   <= upper_low[UpperLowW-1:0];
      upper_carry_q[k] <= upper_low[UpperLowW];
      lower_top_q[k]   <= lower_rest[UpperW-1:UpperLowW];
      upper_top_q[k]   <= upper_column[UpperW-1:UpperLowW];
    end
  end

  always_ff @(posedge clk) high_column_q <= column_q[4];

  logic signed [  PairW-1:0] pair_low_q;
  logic signed [  PairW-1:0] pair_mid_q;
  logic signed [ColumnW-1:0] pair_high_q;

  always_ff @(posedge clk) begin
    pair_low_q <= {
      lower_top_q[0] + upper_top_q[0] + (UpperW - UpperLowW)'(upper_carry_q[0]),
      upper_low_q[0],
      low_column_q[0]
    };
    pair_mid_q <= {
      lower_top_q[1] + upper_top_q[1] + (UpperW - UpperLowW)'(upper_carry_q[1]),
      upper_low_q[1],
      low_column_q[1]
    };
    pair_high_q <= high_column_q;
  end

  // Stage 9: the carry of the low pair into the middle one. The low 32 bits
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

  // Stage 10: the sign of everything above the low 64 bits
  logic signed [ColumnW+1:0] upper;

  assign upper = (ColumnW + 2)'(top_q) + (ColumnW + 2)'(middle_high_q) + (ColumnW + 2)'(middle_q >>> 32);

  always_ff @(posedge clk) begin
    greater_equal <= !upper[ColumnW+1];
  end

endmodule
