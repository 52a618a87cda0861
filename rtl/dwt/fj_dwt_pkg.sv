// Types and sizes shared by the wavelet transform modules
package fj_dwt_pkg;
  import fj_pkg::*;

  // Line buffers
  localparam int unsigned MaxWidth = 1024;
  localparam int unsigned WordSamples = 4;
  localparam int unsigned TemporalLines = 4;
  localparam int unsigned TemporalEven = 0;
  localparam int unsigned TemporalHigh = 1;
  localparam int unsigned WordIndexW = 8;
  localparam int unsigned LineCountW = TileHeightW;
  localparam int unsigned QueueDepth = 2;

  // Output FIFOs of each level. The merge finishes a tile only once its
  // deepest level has drained, so level 1 holds the next tile's beats for
  // that long. Its FIFOs go to RAM macros, the deeper levels' stay in flops.
  localparam int unsigned Level1FifoDepth = 512;
  localparam int unsigned DeepFifoDepth = 32;

  // Merge sources: low and high streams of every level, then the zero-level path
  localparam int unsigned NumSources = 2 * MaxLevels + 1;
  localparam int unsigned BypassSource = 2 * MaxLevels;

  // 9/7 fixed point. Lifting constants are round(c * 2^LiftFracW), and a
  // coefficient leaves with OutShift fewer fractional bits than it is lifted with.
  localparam int unsigned LiftFracW = 22;
  localparam int unsigned LiftProductW = 48;
  localparam int unsigned StepStages = 3;
  localparam int signed Alpha = -6652730;
  localparam int signed Beta = -222215;
  localparam int signed Gamma = 3703197;
  localparam int signed Delta = 1860203;
  localparam int signed ScaleHigh = 5159724;
  localparam int signed ScaleLow = 3409521;
  localparam int unsigned OutShift = SampleW - CoefW;
  localparam int unsigned TemporalA = 1;
  localparam int unsigned TemporalB = 2;
  localparam int unsigned TemporalC = 3;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic [WordSamples-1:0][SampleW-1:0] word_t;

  // Input bounds of one tile-component at one level
  typedef struct packed {
    logic [TileWidthW-1:0]  width;
    logic [TileHeightW-1:0] height;
    logic                   x_odd;
    logic                   y_odd;
    logic [TileHeightW-1:0] low_rows;
    logic [TileHeightW-1:0] high_rows;
    logic [WordIndexW-1:0]  last_word;
    logic [1:0]             last_word_fill;
  } comp_geom_t;

  // One tile as one level sees it
  typedef struct packed {
    comp_geom_t [NumComponents-1:0] comp;
    logic [ComponentW-1:0]          last_component;
    filter_e                        filter;
    logic                           deepest;
    logic [LevelW-1:0]              resolution;
  } level_desc_t;

  // Two samples of a line into a level, or a tile-end token
  typedef struct packed {
    logic [1:0][SampleW-1:0] sample;
    logic                            second_valid;
    logic [ComponentW-1:0]           component;
    logic                            line_first;
    logic                            line_last;
    logic                            has_data;
    logic                            tile_end;
  } line_beat_t;

  // Coefficient beat on its way to the merge, or a tile-end token. A token
  // carries clip when a 9/7 value of its tile saturated on that stream.
  typedef struct packed {
    coef_beat_t beat;
    logic       tile_end;
    logic       clip;
  } merge_entry_t;

  // Tile as the merge sees it
  typedef struct packed {
    tile_cmd_t         cmd;
    logic [LevelW-1:0] levels;
  } merge_tile_t;

  // Vertically filtered word, vertical to horizontal stage
  typedef struct packed {
    word_t sample;
    logic [1:0]             fill;
    logic                   line_first;
    logic                   line_last;
    logic [ComponentW-1:0]  component;
    logic                   high;
    logic [TileHeightW-1:0] y;
    logic                   band_last;
    logic                   x_odd;
    filter_e                filter;
    logic                   deepest;
    logic [LevelW-1:0]      resolution;
    logic                   tile_end;
  } vword_t;

  // One output sample per band and cycle from the horizontal stage
  typedef struct packed {
    logic                   low_valid;
    sample_t                low;
    logic                   high_valid;
    sample_t                high;
    logic                   low_row_end;
    logic                   high_row_end;
    logic [ComponentW-1:0]  component;
    logic                   high_line;
    logic [TileHeightW-1:0] y;
    logic                   band_last;
    filter_e                filter;
    logic                   deepest;
    logic [LevelW-1:0]      resolution;
    logic                   tile_end;
  } hout_t;

  // One band's packed output
  typedef struct packed {
    logic [1:0][SampleW-1:0] sample;
    logic                            second_valid;
    logic [ComponentW-1:0]           component;
    logic                            high_line;
    logic [TileWidthW-1:0]           x;
    logic [TileHeightW-1:0]          y;
    logic                            row_last;
    logic                            band_last;
    filter_e                         filter;
    logic                            deepest;
    logic [LevelW-1:0]               resolution;
    logic                            tile_end;
  } pack_beat_t;

  // True when a 22-bit value fits the coefficient width
  function automatic logic fits_coef(logic [SampleW-1:0] value);
    return value == SampleW'(signed'(value[CoefW-1:0]));
  endfunction

  // True when a 9/7 level output saturates on its way to the coefficient grid
  function automatic logic coef_clips(logic [SampleW-1:0] value);
    return value[SampleW-1] == 1'b0 && value[SampleW-2:OutShift-1] == '1;
  endfunction

  function automatic logic pair_clips(logic [1:0][SampleW-1:0] sample, logic second_valid);
    return coef_clips(sample[0]) || second_valid && coef_clips(sample[1]);
  endfunction

  // A 9/7 level output: round half up to the coefficient grid, then saturate.
  // The sum wraps only where the value saturates.
  function automatic logic [CoefW-1:0] round_coef(logic [SampleW-1:0] value);
    // The bits below the coefficient grid are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SampleW-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = value + SampleW'(1 << (OutShift - 1));
    return coef_clips(value) ? CoefW'((1 << (CoefW - 1)) - 1) : sum[SampleW-1:OutShift];
  endfunction

  // Component index clamped to the three components, so that a read by a
  // two-bit index never passes the end of a per-component array
  function automatic logic [ComponentW-1:0] component_slot(logic [ComponentW-1:0] component);
    return component > ComponentW'(NumComponents - 1) ? ComponentW'(NumComponents - 1) : component;
  endfunction

endpackage
