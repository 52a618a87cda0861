// Datapath of one quantizer lane, four stages from coefficient to word
module fj_cbuild_spill_quant_lane
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                     clk,
    input  logic                     load,
    input  logic         [CoefW-1:0] coef,
    input  quant_param_t             param,
    output coef_word_t               word,
    output logic                     clip
);

  localparam int unsigned MagInW = CoefW;
  localparam int unsigned RecipHighW = RecipW - ProductLowW;
  localparam int unsigned SumW = ProductW - ProductLowW;

  // Stage 1: magnitude
  logic                                      s1_negative_q;
  logic         [                MagInW-1:0] s1_magnitude_q;
  quant_param_t                              s1_param_q;

  // Stage 2: partial products
  logic                                      s2_negative_q;
  logic         [         2*ProductLowW-1:0] s2_low_q;
  logic         [ProductLowW+RecipHighW-1:0] s2_middle_q;
  logic         [                  SumW-1:0] s2_top_q;
  logic         [           QuantShiftW-1:0] s2_shift_q;
  logic         [                PlaneW-1:0] s2_planes_q;

  // Stage 3: product
  logic                                      s3_negative_q;
  logic         [              ProductW-1:0] s3_product_q;
  logic         [           QuantShiftW-1:0] s3_shift_q;
  logic         [                PlaneW-1:0] s3_planes_q;

  // Stage 4: shift and clip
  logic         [              ProductW-1:0] shifted;
  logic         [                  MagW-1:0] limit;
  logic                                      over;
  logic         [                  MagW-1:0] magnitude;

  // The magnitude of -2^17 is 2^17, which the 18-bit unsigned word holds
  always_ff @(posedge clk) begin
    if (load) begin
      s1_negative_q  <= coef[CoefW-1];
      s1_magnitude_q <= coef[CoefW-1] ? MagInW'(-coef) : coef;
      s1_param_q     <= param;
    end
  end

  // The low 16 bits of the magnitude by both slices of the reciprocal, and
  // its top two bits, which are at most 2, by the whole reciprocal
  always_ff @(posedge clk) begin
    s2_negative_q <= s1_negative_q;
    s2_low_q      <= s1_magnitude_q[ProductLowW-1:0] * s1_param_q.recip[ProductLowW-1:0];
    s2_middle_q   <= s1_magnitude_q[ProductLowW-1:0] * s1_param_q.recip[RecipW-1:ProductLowW];
    s2_top_q      <= s1_magnitude_q[MagInW-1:ProductLowW] * s1_param_q.recip;
    s2_shift_q    <= s1_param_q.shift;
    s2_planes_q   <= s1_param_q.planes;
  end

  always_ff @(posedge clk) begin
    s3_negative_q <= s2_negative_q;
    s3_product_q <= {
      SumW'(s2_low_q[2*ProductLowW-1:ProductLowW]) + SumW'(s2_middle_q) + SumW'(s2_top_q),
      s2_low_q[ProductLowW-1:0]
    };
    s3_shift_q <= s2_shift_q;
    s3_planes_q <= s2_planes_q;
  end

  // Clip to 2^M - 1. Zero keeps sign 0, also where M is 0 and every
  // magnitude clips to zero.
  assign shifted = s3_product_q >> s3_shift_q;
  assign limit = MagW'((32'(1) << s3_planes_q) - 1);
  assign over = shifted[ProductW-1:MagW] != '0 || (shifted[MagW-1:0] & ~limit) != '0;
  assign magnitude = over ? limit : shifted[MagW-1:0];

  always_ff @(posedge clk) begin
    word.sign      <= s3_negative_q && magnitude != '0;
    word.magnitude <= magnitude;
    word.spare     <= 1'b0;
    clip           <= over;
  end

endmodule
