// Frame geometry and coding settings, as loaded from the frame context
package fj_frame_pkg;
  import fj_pkg::*;
  import fj_regs_pkg::*;

  // Quantizer step of one subband, as a QSTEP word holds it twice
  localparam int unsigned QuantStepW = RegCfgQstep0Step0Width;
  localparam int unsigned QuantMantissaW = 11;
  localparam int unsigned QuantExponentW = QuantStepW - QuantMantissaW;
  localparam int unsigned FlagsAppliedLsb = 0;

  typedef struct packed {
    logic [QuantExponentW-1:0] exponent;
    logic [QuantMantissaW-1:0] mantissa;
  } quant_step_t;

  // The geometry sits in context words FcFormat to FcPrecinct1, which a unit
  // reads in that order
  localparam int unsigned GeometryWords = 7;

  typedef struct packed {
    format_e                                        format;
    logic [RegCfgFormatDepthWidth-1:0]              depth;
    mct_e                                           mct;
    filter_e                                        filter;
    logic [LevelW-1:0]                              levels;
    logic                                           block_32;
    logic                                           tile_parts;
    logic [LayerW-1:0]                              last_layer;
    logic [RegCfgFormatOrderWidth-1:0]              order;
    logic [CoordW-1:0]                              frame_width;
    logic [CoordW-1:0]                              frame_height;
    logic [TileWidthW-1:0]                          tile_width;
    logic [TileHeightW-1:0]                         tile_height;
    logic [RegCfgImageOffsetXWidth-1:0]             image_x;
    logic [RegCfgImageOffsetYWidth-1:0]             image_y;
    logic [RegCfgTileOffsetXWidth-1:0]              tile_x;
    logic [RegCfgTileOffsetYWidth-1:0]              tile_y;
    logic [MaxLevels:0][RegCfgPrecinct0R0Width-1:0] precincts;
  } frame_geometry_t;

  // One context word into the geometry; other words leave it as it is
  function automatic frame_geometry_t geometry_load(input frame_geometry_t geometry,
                                                    input logic [ContextWordW-1:0] word,
                                                    input logic [ContextDataW-1:0] data);
    frame_geometry_t loaded;
    loaded = geometry;
    case (word)
      FcFormat: begin
        loaded.format     = format_e'(data[RegCfgFormatFormatLsb+:RegCfgFormatFormatWidth]);
        loaded.depth      = data[RegCfgFormatDepthLsb+:RegCfgFormatDepthWidth];
        loaded.mct        = mct_e'(data[RegCfgFormatMctLsb+:RegCfgFormatMctWidth]);
        loaded.filter     = filter_e'(data[RegCfgFormatFilterLsb]);
        loaded.levels     = data[RegCfgFormatLevelsLsb+:RegCfgFormatLevelsWidth];
        loaded.block_32   = data[RegCfgFormatBlock32Lsb];
        loaded.tile_parts = data[RegCfgFormatTilePartsLsb];
        loaded.last_layer = data[RegCfgFormatLayersM1Lsb+:RegCfgFormatLayersM1Width];
        loaded.order      = data[RegCfgFormatOrderLsb+:RegCfgFormatOrderWidth];
      end
      FcFrameSize: begin
        loaded.frame_width  = data[RegCfgFrameSizeWidthLsb+:CoordW];
        loaded.frame_height = data[RegCfgFrameSizeHeightLsb+:CoordW];
      end
      FcTileSize: begin
        loaded.tile_width  = data[RegCfgTileSizeWidthLsb+:TileWidthW];
        loaded.tile_height = data[RegCfgTileSizeHeightLsb+:TileHeightW];
      end
      FcImageOffset: begin
        loaded.image_x = data[RegCfgImageOffsetXLsb+:RegCfgImageOffsetXWidth];
        loaded.image_y = data[RegCfgImageOffsetYLsb+:RegCfgImageOffsetYWidth];
      end
      FcTileOffset: begin
        loaded.tile_x = data[RegCfgTileOffsetXLsb+:RegCfgTileOffsetXWidth];
        loaded.tile_y = data[RegCfgTileOffsetYLsb+:RegCfgTileOffsetYWidth];
      end
      FcPrecinct0: loaded.precincts[3:0] = data;
      FcPrecinct1: loaded.precincts[MaxLevels:4] = data[15:0];
      default: ;
    endcase
    return loaded;
  endfunction

  // Coding settings, ring and descriptor words, FcQuant to FcFlags. A unit
  // holds this and the geometry in flops, and synthesis keeps only the fields
  // that the unit reads.
  typedef struct packed {
    logic [RegCfgQuantGuardWidth-1:0]                       guard;
    logic [RegCfgBudgetBytesWidth-1:0]                      budget;
    logic                                                   threshold_load;
    logic [RegCfgThresholdValueWidth-1:0]                   threshold;
    logic [MaxLayers-1:0][RegCfgLayerOffsetL0Width-1:0]     layer_offset;
    logic [RegCfgSchedWeightWidth-1:0]                      weight;
    logic [RegCfgSchedCommonCapWidth-1:0]                   common_cap;
    logic [RegCfgSchedJobCapWidth-1:0]                      job_cap;
    quant_step_t [NumSubbands-1:0]                          steps;
    addr_t                                                  out_ring_base;
    addr_t                                                  out_ring_size;
    addr_t                                                  coef_ring_base;
    addr_t                                                  coef_ring_size;
    addr_t                                                  coded_ring_base;
    addr_t                                                  coded_ring_size;
    logic [NumComponents-1:0][AxiAddrW-1:0]                 planes;
    logic [NumComponents-1:0][RegDescStride0BytesWidth-1:0] strides;
    logic [RegDescTagTagWidth-1:0]                          tag;
    logic [ContextDataW-1:0]                                sequence_number;
    logic                                                   applied;
  } frame_coding_t;

  // Step of the even or odd subband of a QSTEP word
  function automatic quant_step_t word_step(input logic [ContextDataW-1:0] data, input logic odd);
    return odd ? data[2*QuantStepW-1:QuantStepW] : data[QuantStepW-1:0];
  endfunction

  // One context word into the coding settings; other words leave them as they are
  function automatic frame_coding_t coding_load(input frame_coding_t coding,
                                                input logic [ContextWordW-1:0] word,
                                                input logic [ContextDataW-1:0] data);
    frame_coding_t loaded;
    loaded = coding;
    case (word)
      FcQuant:         loaded.guard = data[RegCfgQuantGuardLsb+:RegCfgQuantGuardWidth];
      FcBudget:        loaded.budget = data[RegCfgBudgetBytesLsb+:RegCfgBudgetBytesWidth];
      FcThreshold: begin
        loaded.threshold_load = data[RegCfgThresholdLoadLsb];
        loaded.threshold      = data[RegCfgThresholdValueLsb+:RegCfgThresholdValueWidth];
      end
      FcLayerOffset:   loaded.layer_offset = data;
      FcSched: begin
        loaded.weight     = data[RegCfgSchedWeightLsb+:RegCfgSchedWeightWidth];
        loaded.common_cap = data[RegCfgSchedCommonCapLsb+:RegCfgSchedCommonCapWidth];
        loaded.job_cap    = data[RegCfgSchedJobCapLsb+:RegCfgSchedJobCapWidth];
      end
      FcOutRingBase:   loaded.out_ring_base = data;
      FcOutRingSize:   loaded.out_ring_size = data;
      FcCoefRingBase:  loaded.coef_ring_base = data;
      FcCoefRingSize:  loaded.coef_ring_size = data;
      FcCodedRingBase: loaded.coded_ring_base = data;
      FcCodedRingSize: loaded.coded_ring_size = data;
      FcTag:           loaded.tag = data;
      FcSeq:           loaded.sequence_number = data;
      FcFlags:         loaded.applied = data[FlagsAppliedLsb];
      default:         ;
    endcase

    // Step, plane and stride words
    for (int k = 0; k < NumSubbands / 2; k++) begin
      if (word == FcQstep0 + ContextWordW'(k)) begin
        loaded.steps[2*k]   = word_step(data, 1'b0);
        loaded.steps[2*k+1] = word_step(data, 1'b1);
      end
    end
    for (int c = 0; c < NumComponents; c++) begin
      if (word == FcPlane0 + ContextWordW'(c)) loaded.planes[c] = data;
      if (word == FcStride0 + ContextWordW'(c)) begin
        loaded.strides[c] = data[RegDescStride0BytesLsb+:RegDescStride0BytesWidth];
      end
    end
    return loaded;
  endfunction

endpackage
