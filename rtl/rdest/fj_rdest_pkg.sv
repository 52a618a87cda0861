// Widths, records and the log2 map of fj_rdest
package fj_rdest_pkg;
  import fj_pkg::*;

  localparam int unsigned NumFillPorts = 2;
  localparam int unsigned PortW = 1;

  // Per-plane statistics of one block
  localparam int unsigned CountW = 13;
  localparam int unsigned PlaneDistW = 21;
  localparam int unsigned CoefDistW = 9;
  localparam int unsigned PairDistW = 10;
  localparam int unsigned AreaW = 13;
  localparam int unsigned BitsW = 19;
  localparam int unsigned PlaneWorkW = 14;
  localparam int unsigned JobTotalW = 18;
  localparam int unsigned RoomW = 20;

  // Log2 domain, 8 fractional bits
  localparam int unsigned Log2InW = 34;
  localparam int unsigned ExponentW = 6;
  localparam int unsigned FractionW = 8;
  localparam int unsigned Log2W = ExponentW + FractionW;
  localparam int unsigned SlopeW = 19;
  localparam logic signed [SlopeW-1:0] SlopeFloor = -SlopeW'(32768);
  localparam int unsigned LayerThresholdW = 18;
  localparam int unsigned WeightW = 16;

  localparam int unsigned SequenceW = 32;
  localparam int unsigned BudgetW = 32;
  localparam int unsigned LayerOffsetW = 8;
  localparam int unsigned JobCapW = 16;
  localparam int unsigned GuardW = 3;
  localparam int unsigned DepthW = 4;
  localparam int unsigned SubbandW = 4;

  typedef struct packed {
    logic [CountW-1:0]            significant;
    logic signed [PlaneDistW-1:0] distortion;
  } plane_stat_t;

  typedef plane_stat_t [MaxPlanes-1:0] block_stat_t;

  // Frame settings kept per channel and frame context
  typedef struct packed {
    logic [SequenceW-1:0]                   sequence_number;
    logic [BudgetW-1:0]                     budget;
    logic signed [ThresholdW-1:0]           threshold;
    logic [MaxLayers-1:0][LayerOffsetW-1:0] layer_offset;
    logic [LayerW-1:0]                      layers_m1;
    logic [LevelW-1:0]                      levels;
    filter_e                                filter;
    mct_e                                   mct;
    logic [DepthW-1:0]                      depth;
    logic [GuardW-1:0]                      guard;
    logic [JobCapW-1:0]                     job_cap;
  } frame_params_t;

  // Fraction of the log2 map, round(256 log2(1 + m / 32))
  function automatic logic [FractionW-1:0] log2_fraction(input logic [4:0] mantissa);
    case (mantissa)
      5'd0:    return 8'd0;
      5'd1:    return 8'd11;
      5'd2:    return 8'd22;
      5'd3:    return 8'd33;
      5'd4:    return 8'd44;
      5'd5:    return 8'd54;
      5'd6:    return 8'd63;
      5'd7:    return 8'd73;
      5'd8:    return 8'd82;
      5'd9:    return 8'd92;
      5'd10:   return 8'd100;
      5'd11:   return 8'd109;
      5'd12:   return 8'd118;
      5'd13:   return 8'd126;
      5'd14:   return 8'd134;
      5'd15:   return 8'd142;
      5'd16:   return 8'd150;
      5'd17:   return 8'd157;
      5'd18:   return 8'd165;
      5'd19:   return 8'd172;
      5'd20:   return 8'd179;
      5'd21:   return 8'd186;
      5'd22:   return 8'd193;
      5'd23:   return 8'd200;
      5'd24:   return 8'd207;
      5'd25:   return 8'd213;
      5'd26:   return 8'd220;
      5'd27:   return 8'd226;
      5'd28:   return 8'd232;
      5'd29:   return 8'd238;
      5'd30:   return 8'd244;
      default: return 8'd250;
    endcase
  endfunction

  // Position of the top set bit, zero for zero
  function automatic logic [ExponentW-1:0] top_bit(input logic [Log2InW-1:0] value);
    logic [ExponentW-1:0] position;
    position = '0;
    for (int i = 0; i < Log2InW; i++) begin
      if (value[i]) position = ExponentW'(i);
    end
    return position;
  endfunction

  // 256 e + T[m] once the top bit e is known
  function automatic logic [Log2W-1:0] log2_value(input logic [Log2InW-1:0] value,
                                                  input logic [ExponentW-1:0] exponent);
    // Only the five bits below the top bit are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Log2InW+4:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    shifted = {value, 5'b0} >> exponent;
    return {exponent, log2_fraction(shifted[4:0])};
  endfunction

  // Subband index of the step table: 0 for LL and 3 (r - 1) + band above
  function automatic logic [SubbandW-1:0] subband_of(input logic [LevelW-1:0] resolution,
                                                     input band_e band);
    logic [SubbandW-1:0] three_r;
    if (resolution == '0) return '0;
    three_r = SubbandW'({resolution - 1'b1, 1'b0}) + SubbandW'(resolution - 1'b1);
    return three_r + SubbandW'(band);
  endfunction

endpackage
