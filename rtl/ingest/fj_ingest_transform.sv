// Sample transform pipeline, two samples a cycle in four stages: mask and
// level shift, then the RCT or the ICT products, then the ICT sum or the 9/7
// scaling, then the ICT rounding shift. The ICT multiplies by 15-bit
// constants chosen per output component, one small multiply per stage.
module fj_ingest_transform
  import fj_pkg::*;
  import fj_ingest_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic            [              3:0]              in_depth,
    input  filter_e                                          in_filter,
    input  logic                                             in_rct,
    input  logic                                             in_ict,
    input  logic            [   ComponentW-1:0]              in_component,
    input  container_pair_t [NumComponents-1:0]              in_samples,
    input  logic            [       SIDE_W-1:0]              in_side,
    output logic                                             out_valid,
    output logic            [              1:0][SampleW-1:0] out_samples,
    output logic            [       SIDE_W-1:0]              out_side
);

  localparam int unsigned DepthW = 4;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned RctW = ShiftedW + 2;
  localparam int unsigned Lanes = 2;

  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic signed [IctCoefW-1:0] coef_t;
  typedef logic signed [IctProductW-1:0] product_t;
  typedef logic signed [IctSumW-1:0] sum_t;
  typedef logic signed [RctW-1:0] integer_t;
  typedef logic signed [SampleW-1:0] sample_t;

  // ICT rows with 14 fractional bits, each summing to 16384, 0 and 0
  localparam coef_t IctY[NumComponents] = '{coef_t'(4899), coef_t'(9617), coef_t'(1868)};
  localparam coef_t IctCb[NumComponents] = '{-coef_t'(2765), -coef_t'(5427), coef_t'(8192)};
  localparam coef_t IctCr[NumComponents] = '{coef_t'(8192), -coef_t'(6860), -coef_t'(1332)};

  typedef struct packed {
    logic [DepthW-1:0]     depth;
    filter_e               filter;
    logic                  rct;
    logic                  ict;
    logic [ComponentW-1:0] component;
    logic [SIDE_W-1:0]     side;
  } control_t;

  logic     [TransformLatency-1:0]            valid_q;
  control_t                                   control_q [TransformLatency];
  shifted_t [   NumComponents-1:0][Lanes-1:0] shifted_q;
  coef_t    [   NumComponents-1:0]            coef_q;
  integer_t [           Lanes-1:0]            integer_q;
  product_t [   NumComponents-1:0][Lanes-1:0] product_q;
  sample_t  [           Lanes-1:0]            scaled_q;
  sum_t     [           Lanes-1:0]            sum_q;
  sample_t  [           Lanes-1:0]            result_q;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TransformLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    control_q[0].depth     <= in_depth;
    control_q[0].filter    <= in_filter;
    control_q[0].rct       <= in_rct;
    control_q[0].ict       <= in_ict;
    control_q[0].component <= in_component;
    control_q[0].side      <= in_side;
    for (int s = 1; s < TransformLatency; s++) begin
      control_q[s].depth     <= control_q[s-1].depth;
      control_q[s].filter    <= control_q[s-1].filter;
      control_q[s].rct       <= control_q[s-1].rct;
      control_q[s].ict       <= control_q[s-1].ict;
      control_q[s].component <= control_q[s-1].component;
      control_q[s].side      <= control_q[s-1].side;
    end
  end

  // Stage 1: mask and level shift
  always_ff @(posedge clk) begin
    logic [MaxDepth-1:0] mask;
    logic [MaxDepth-1:0] half;
    mask = MaxDepth'((1 << in_depth) - 1);
    half = MaxDepth'(1 << (in_depth - 1'b1));
    for (int c = 0; c < NumComponents; c++) begin
      for (int l = 0; l < Lanes; l++) begin
        shifted_q[c][l] <= shifted_t'({1'b0, in_samples[c][l][MaxDepth-1:0] & mask}) -
            shifted_t'({1'b0, half});
      end
    end
    for (int c = 0; c < NumComponents; c++) begin
      case (in_component)
        ComponentW'(1): coef_q[c] <= IctCb[c];
        ComponentW'(2): coef_q[c] <= IctCr[c];
        default: coef_q[c] <= IctY[c];
      endcase
    end
  end

  // Stage 2: RCT or the plain component, and the ICT products
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      integer_t red;
      integer_t green;
      integer_t blue;
      integer_t own;
      red   = integer_t'(shifted_q[0][l]);
      green = integer_t'(shifted_q[1][l]);
      blue  = integer_t'(shifted_q[2][l]);
      own   = integer_t'(shifted_q[component_slot(control_q[0].component)][l]);
      if (control_q[0].rct) begin
        case (control_q[0].component)
          ComponentW'(1): integer_q[l] <= blue - green;
          ComponentW'(2): integer_q[l] <= red - green;
          default: integer_q[l] <= (red + (green <<< 1) + blue) >>> 2;
        endcase
      end else begin
        integer_q[l] <= own;
      end
      for (int c = 0; c < NumComponents; c++) begin
        product_q[c][l] <= shifted_q[c][l] * coef_q[c];
      end
    end
  end

  // Stage 3: ICT sum with its rounding term, or the 9/7 fixed-point scaling
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      sum_q[l] <= sum_t'(product_q[0][l]) + sum_t'(product_q[1][l]) + sum_t'(product_q[2][l]) +
          (sum_t'(1) <<< (control_q[1].depth - DepthW'(5)));
      if (control_q[1].filter == FILTER_97) begin
        scaled_q[l] <= sample_t'(integer_q[l]) <<< (ShiftW'(FractionBits) - ShiftW'(control_q[1].depth));
      end else begin
        scaled_q[l] <= sample_t'(integer_q[l]);
      end
    end
  end

  // Stage 4: ICT rounding shift and output select
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (control_q[2].ict) begin
        result_q[l] <= sample_t'(sum_q[l] >>> (control_q[2].depth - DepthW'(4)));
      end else begin
        result_q[l] <= scaled_q[l];
      end
    end
  end

  assign out_valid = valid_q[TransformLatency-1];
  assign out_side  = control_q[TransformLatency-1].side;
  for (genvar l = 0; l < Lanes; l++) begin : g_out
    assign out_samples[l] = result_q[l];
  end

endmodule
