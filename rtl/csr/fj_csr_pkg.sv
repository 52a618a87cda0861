// Register decode helpers shared by the register file modules
package fj_csr_pkg;
  import fj_pkg::*;
  import fj_regs_pkg::*;

  localparam int unsigned StrbW = AxilDataW / 8;
  localparam int unsigned RegBytes = StrbW;
  localparam int unsigned OffsetW = $clog2(ChannelStride);
  localparam int unsigned WordW = OffsetW - $clog2(StrbW);
  localparam int unsigned NumShadow = (int'(RegCfgQstep7) - int'(RegCfgFormat)) / RegBytes + 1;

  // Offsets are compared by word within the channel window
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordW-1:0] word_of(logic [15:0] offset);
    return offset[OffsetW-1:OffsetW-WordW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] field(int unsigned lsb, int unsigned width);
    return 32'(((33'(1) << width) - 33'(1)) << lsb);
  endfunction

  function automatic logic [15:0] shadow_offset(int unsigned index);
    return RegCfgFormat + 16'(index * RegBytes);
  endfunction

  function automatic logic [31:0] shadow_mask(logic [15:0] offset);
    logic [31:0] mask;
    mask = '0;
    case (offset)
      RegCfgFormat: begin
        mask |= field(RegCfgFormatFormatLsb, RegCfgFormatFormatWidth);
        mask |= field(RegCfgFormatDepthLsb, RegCfgFormatDepthWidth);
        mask |= field(RegCfgFormatMctLsb, RegCfgFormatMctWidth);
        mask |= field(RegCfgFormatFilterLsb, RegCfgFormatFilterWidth);
        mask |= field(RegCfgFormatLevelsLsb, RegCfgFormatLevelsWidth);
        mask |= field(RegCfgFormatBlock32Lsb, RegCfgFormatBlock32Width);
        mask |= field(RegCfgFormatLayersM1Lsb, RegCfgFormatLayersM1Width);
        mask |= field(RegCfgFormatOrderLsb, RegCfgFormatOrderWidth);
        mask |= field(RegCfgFormatTilePartsLsb, RegCfgFormatTilePartsWidth);
      end
      RegCfgFrameSize: begin
        mask |= field(RegCfgFrameSizeWidthLsb, RegCfgFrameSizeWidthWidth);
        mask |= field(RegCfgFrameSizeHeightLsb, RegCfgFrameSizeHeightWidth);
      end
      RegCfgTileSize: begin
        mask |= field(RegCfgTileSizeWidthLsb, RegCfgTileSizeWidthWidth);
        mask |= field(RegCfgTileSizeHeightLsb, RegCfgTileSizeHeightWidth);
      end
      RegCfgImageOffset: begin
        mask |= field(RegCfgImageOffsetXLsb, RegCfgImageOffsetXWidth);
        mask |= field(RegCfgImageOffsetYLsb, RegCfgImageOffsetYWidth);
      end
      RegCfgTileOffset: begin
        mask |= field(RegCfgTileOffsetXLsb, RegCfgTileOffsetXWidth);
        mask |= field(RegCfgTileOffsetYLsb, RegCfgTileOffsetYWidth);
      end
      RegCfgPrecinct0: begin
        mask |= field(RegCfgPrecinct0R0Lsb, RegCfgPrecinct0R0Width);
        mask |= field(RegCfgPrecinct0R1Lsb, RegCfgPrecinct0R1Width);
        mask |= field(RegCfgPrecinct0R2Lsb, RegCfgPrecinct0R2Width);
        mask |= field(RegCfgPrecinct0R3Lsb, RegCfgPrecinct0R3Width);
      end
      RegCfgPrecinct1: begin
        mask |= field(RegCfgPrecinct1R4Lsb, RegCfgPrecinct1R4Width);
        mask |= field(RegCfgPrecinct1R5Lsb, RegCfgPrecinct1R5Width);
      end
      RegCfgQuant: begin
        mask |= field(RegCfgQuantGuardLsb, RegCfgQuantGuardWidth);
      end
      RegCfgBudget: begin
        mask |= field(RegCfgBudgetBytesLsb, RegCfgBudgetBytesWidth);
      end
      RegCfgThreshold: begin
        mask |= field(RegCfgThresholdValueLsb, RegCfgThresholdValueWidth);
        mask |= field(RegCfgThresholdLoadLsb, RegCfgThresholdLoadWidth);
      end
      RegCfgLayerOffset: begin
        mask |= field(RegCfgLayerOffsetL0Lsb, RegCfgLayerOffsetL0Width);
        mask |= field(RegCfgLayerOffsetL1Lsb, RegCfgLayerOffsetL1Width);
        mask |= field(RegCfgLayerOffsetL2Lsb, RegCfgLayerOffsetL2Width);
        mask |= field(RegCfgLayerOffsetL3Lsb, RegCfgLayerOffsetL3Width);
      end
      RegCfgSched: begin
        mask |= field(RegCfgSchedWeightLsb, RegCfgSchedWeightWidth);
        mask |= field(RegCfgSchedCommonCapLsb, RegCfgSchedCommonCapWidth);
        mask |= field(RegCfgSchedJobCapLsb, RegCfgSchedJobCapWidth);
      end
      RegCfgQstep0: begin
        mask |= field(RegCfgQstep0Step0Lsb, RegCfgQstep0Step0Width);
        mask |= field(RegCfgQstep0Step1Lsb, RegCfgQstep0Step1Width);
      end
      RegCfgQstep1: begin
        mask |= field(RegCfgQstep1Step2Lsb, RegCfgQstep1Step2Width);
        mask |= field(RegCfgQstep1Step3Lsb, RegCfgQstep1Step3Width);
      end
      RegCfgQstep2: begin
        mask |= field(RegCfgQstep2Step4Lsb, RegCfgQstep2Step4Width);
        mask |= field(RegCfgQstep2Step5Lsb, RegCfgQstep2Step5Width);
      end
      RegCfgQstep3: begin
        mask |= field(RegCfgQstep3Step6Lsb, RegCfgQstep3Step6Width);
        mask |= field(RegCfgQstep3Step7Lsb, RegCfgQstep3Step7Width);
      end
      RegCfgQstep4: begin
        mask |= field(RegCfgQstep4Step8Lsb, RegCfgQstep4Step8Width);
        mask |= field(RegCfgQstep4Step9Lsb, RegCfgQstep4Step9Width);
      end
      RegCfgQstep5: begin
        mask |= field(RegCfgQstep5Step10Lsb, RegCfgQstep5Step10Width);
        mask |= field(RegCfgQstep5Step11Lsb, RegCfgQstep5Step11Width);
      end
      RegCfgQstep6: begin
        mask |= field(RegCfgQstep6Step12Lsb, RegCfgQstep6Step12Width);
        mask |= field(RegCfgQstep6Step13Lsb, RegCfgQstep6Step13Width);
      end
      RegCfgQstep7: begin
        mask |= field(RegCfgQstep7Step14Lsb, RegCfgQstep7Step14Width);
        mask |= field(RegCfgQstep7Step15Lsb, RegCfgQstep7Step15Width);
      end
      default: ;
    endcase
    return mask;
  endfunction

  function automatic logic [31:0] shadow_reset(logic [15:0] offset);
    case (offset)
      RegCfgFormat:      return RegCfgFormatReset;
      RegCfgFrameSize:   return RegCfgFrameSizeReset;
      RegCfgTileSize:    return RegCfgTileSizeReset;
      RegCfgImageOffset: return RegCfgImageOffsetReset;
      RegCfgTileOffset:  return RegCfgTileOffsetReset;
      RegCfgPrecinct0:   return RegCfgPrecinct0Reset;
      RegCfgPrecinct1:   return RegCfgPrecinct1Reset;
      RegCfgQuant:       return RegCfgQuantReset;
      RegCfgBudget:      return RegCfgBudgetReset;
      RegCfgThreshold:   return RegCfgThresholdReset;
      RegCfgLayerOffset: return RegCfgLayerOffsetReset;
      RegCfgSched:       return RegCfgSchedReset;
      RegCfgQstep0:      return RegCfgQstep0Reset;
      RegCfgQstep1:      return RegCfgQstep1Reset;
      RegCfgQstep2:      return RegCfgQstep2Reset;
      RegCfgQstep3:      return RegCfgQstep3Reset;
      RegCfgQstep4:      return RegCfgQstep4Reset;
      RegCfgQstep5:      return RegCfgQstep5Reset;
      RegCfgQstep6:      return RegCfgQstep6Reset;
      RegCfgQstep7:      return RegCfgQstep7Reset;
      default:           return '0;
    endcase
  endfunction

  // Frame-context word of each shadow register
  function automatic logic [ContextWordW-1:0] shadow_context_word(logic [15:0] offset);
    case (offset)
      RegCfgFormat:      return FcFormat;
      RegCfgFrameSize:   return FcFrameSize;
      RegCfgTileSize:    return FcTileSize;
      RegCfgImageOffset: return FcImageOffset;
      RegCfgTileOffset:  return FcTileOffset;
      RegCfgPrecinct0:   return FcPrecinct0;
      RegCfgPrecinct1:   return FcPrecinct1;
      RegCfgQuant:       return FcQuant;
      RegCfgBudget:      return FcBudget;
      RegCfgThreshold:   return FcThreshold;
      RegCfgLayerOffset: return FcLayerOffset;
      RegCfgSched:       return FcSched;
      RegCfgQstep0:      return FcQstep0;
      RegCfgQstep1:      return FcQstep1;
      RegCfgQstep2:      return FcQstep2;
      RegCfgQstep3:      return FcQstep3;
      RegCfgQstep4:      return FcQstep4;
      RegCfgQstep5:      return FcQstep5;
      RegCfgQstep6:      return FcQstep6;
      RegCfgQstep7:      return FcQstep7;
      default:           return '1;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(logic [StrbW-1:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < StrbW; b++) mask[b*8+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] bytes,
                                        logic [31:0] mask);
    return ((old & ~bytes) | (data & bytes)) & mask;
  endfunction

endpackage
