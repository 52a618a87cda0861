// Widths, messages and arithmetic helpers of the rate unit
package fj_rate_pkg;
  import fj_pkg::*;

  // Costs in sevenths of a byte
  localparam int unsigned UnitsPerByte = 7;
  localparam int unsigned CostW = 40;
  localparam int unsigned AllotW = CostW + 1;

  // Cumulative pass length and distortion of one block
  localparam int unsigned LenSumW = 22;
  localparam int unsigned DistSumW = 62;
  localparam int unsigned PointW = 6;
  localparam int unsigned CrossPieces = 4;

  // Hull engines working on consecutive blocks, and the stages of a walk
  localparam int unsigned NumHulls = 8;
  localparam int unsigned HullW = $clog2(NumHulls);
  localparam int unsigned WalkDepth = 8;

  // Log2 domain and slope bins
  localparam int unsigned SlopeW = 16;
  localparam int unsigned SlopeBinShift = 5;
  localparam int unsigned BinW = 11;
  localparam int unsigned BinGroupW = 6;
  localparam int unsigned BinLaneW = BinW - BinGroupW;
  localparam int unsigned NumBinGroups = 2 ** BinGroupW;
  localparam int unsigned BinLanes = 2 ** BinLaneW;
  localparam logic signed [SlopeW-1:0] LowestSlope = 16'sh8000;
  localparam logic signed [SlopeW-1:0] HighestSlope = 16'sh7fff;

  // Subband weights of the irreversible path, in the log2 domain
  localparam int unsigned SubbandW = 4;
  localparam int unsigned WeightW = 16;
  localparam int unsigned StepExponentW = 5;
  localparam int unsigned StepKeepW = StepExponentW + 5;
  typedef logic [NumSubbands-1:0][WeightW-1:0] weight_table_t;

  // Byte counts of a frame
  localparam int unsigned BytesW = 40;

  // Steps of the per-frame sizes
  typedef enum logic [2:0] {
    SIZE_IDLE,
    SIZE_FIXED,
    SIZE_MARGIN,
    SIZE_ALLOT,
    SIZE_KEPT,
    SIZE_DIVIDEND,
    SIZE_DIVIDE
  } size_step_e;

  // Reference-grid coordinates of the block walk, and the low part of a
  // corner that is rounded up in one step, the high part in the next
  localparam int unsigned GeoW = 17;
  localparam int unsigned GeoLowW = 9;

  // Tile-parts of a frame, at most six a tile
  localparam int unsigned PartCountW = TileIndexW + 3;

  // Tag-tree levels of a precinct band
  localparam int unsigned TreeW = 4;

  // Header bits that every pass and block may cost, and the difference
  // between the bound and the exact bits of a group
  localparam int unsigned HeaderW = 12;
  localparam int unsigned RefundW = HeaderW + 1;

  // Pass counts of the layers before the last, from the record
  typedef logic [MaxLayers-2:0][PassW-1:0] layer_passes_t;

  // One code-block of the frame walk
  typedef struct packed {
    logic [TileIndexW-1:0]  tile_index;
    logic [BlockIndexW-1:0] block_index;
    addr_t                  record_addr;
    logic [SubbandW-1:0]    subband;
    logic [TreeW-1:0]       tree_levels;
    logic                   first_of_precinct;
    logic                   tile_last;
    logic                   frame_last;
  } rate_block_t;

  // One pass entry of a record, or the end of the block
  typedef struct packed {
    logic                    block_end;
    logic [PassLengthW-1:0]  length;
    logic signed [DistW-1:0] distortion;
    logic [PlaneW-1:0]       plane;
    rate_block_t             block;
    logic [PlaneW-1:0]       zero_planes;
    layer_passes_t           layer_passes;
    logic                    overflow;
    logic                    error;
  } pass_item_t;

  // One convex-hull group of a block
  typedef struct packed {
    logic [PassW-1:0] first_pass;
    logic [PassW-1:0] end_pass;
    logic [CostW-1:0] cost;
    logic [BinW-1:0] bin;
    logic signed [RefundW-1:0] refund;
  } rate_group_t;

  // L(x) of the log2 domain: 256 times the top bit position plus a table of the
  // five bits below it
  function automatic logic [7:0] log2_table(input logic [4:0] mantissa);
    case (mantissa)
      5'd0:    log2_table = 8'd0;
      5'd1:    log2_table = 8'd11;
      5'd2:    log2_table = 8'd22;
      5'd3:    log2_table = 8'd33;
      5'd4:    log2_table = 8'd44;
      5'd5:    log2_table = 8'd54;
      5'd6:    log2_table = 8'd63;
      5'd7:    log2_table = 8'd73;
      5'd8:    log2_table = 8'd82;
      5'd9:    log2_table = 8'd92;
      5'd10:   log2_table = 8'd100;
      5'd11:   log2_table = 8'd109;
      5'd12:   log2_table = 8'd118;
      5'd13:   log2_table = 8'd126;
      5'd14:   log2_table = 8'd134;
      5'd15:   log2_table = 8'd142;
      5'd16:   log2_table = 8'd150;
      5'd17:   log2_table = 8'd157;
      5'd18:   log2_table = 8'd165;
      5'd19:   log2_table = 8'd172;
      5'd20:   log2_table = 8'd179;
      5'd21:   log2_table = 8'd186;
      5'd22:   log2_table = 8'd193;
      5'd23:   log2_table = 8'd200;
      5'd24:   log2_table = 8'd207;
      5'd25:   log2_table = 8'd213;
      5'd26:   log2_table = 8'd220;
      5'd27:   log2_table = 8'd226;
      5'd28:   log2_table = 8'd232;
      5'd29:   log2_table = 8'd238;
      5'd30:   log2_table = 8'd244;
      default: log2_table = 8'd250;
    endcase
  endfunction

  // Pass-count codeword bits of a block that carries the first k passes
  function automatic logic [4:0] codeword_bits(input logic [PassW-1:0] passes);
    if (passes == '0) codeword_bits = 5'd0;
    else if (passes == PassW'(1)) codeword_bits = 5'd1;
    else if (passes == PassW'(2)) codeword_bits = 5'd2;
    else if (passes <= PassW'(5)) codeword_bits = 5'd4;
    else if (passes <= PassW'(36)) codeword_bits = 5'd9;
    else codeword_bits = 5'd16;
  endfunction

  // Exact header bits of one packet of a block: the pass-count codeword, the
  // Lblock increment and one length field per pass, for m passes whose
  // longest length has the given bit length, with Lblock before the packet
  function automatic logic [HeaderW-1:0] packet_bits(
      input logic [PassW-1:0] passes, input logic [4:0] longest, input logic [4:0] lblock);
    logic [4:0] increment;
    logic [4:0] width;
    increment = longest > lblock ? longest - lblock : '0;
    width = longest > lblock ? longest : lblock;
    packet_bits = HeaderW'(codeword_bits(passes)) + HeaderW'(increment) + HeaderW'(1) +
        HeaderW'(passes) * HeaderW'(width);
  endfunction

  // 512 (g - e) + 2 T[u >> 6], the part of a subband weight that its step
  // gives, from the exponent and the top five mantissa bits
  function automatic logic signed [WeightW-1:0] step_weight(input logic [1:0] gain,
                                                            input logic [StepKeepW-1:0] step);
    logic signed [StepExponentW+1:0] gain_less_exponent;
    gain_less_exponent = $signed({5'b0, gain}) - $signed({2'b0, step[StepKeepW-1-:StepExponentW]});
    step_weight = (WeightW'(gain_less_exponent) <<< 9) + WeightW'({log2_table(step[4:0]), 1'b0});
  endfunction

  // Levels of a tag tree over a grid whose larger side is n (1 + ceil(log2 n))
  function automatic logic [TreeW-1:0] tree_levels(input logic [12:0] n);
    tree_levels = TreeW'(1);
    for (int unsigned k = 0; k < 13; k++) begin
      if (n > (13'd1 << k)) tree_levels = TreeW'(k + 2);
    end
  endfunction

endpackage
