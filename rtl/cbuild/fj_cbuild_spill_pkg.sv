// Sizes and internal messages of the coefficient spill path
package fj_cbuild_spill_pkg;
  import fj_pkg::*;

  // Staging columns. A tile 1024 samples wide with three 4:4:4 components,
  // 32x32 blocks and five levels touches at most 330 block columns at once,
  // counting the partial columns of odd subband origins. Small precincts
  // shrink the blocks, and a frame whose tile needs more columns is refused
  // at frame start.
  localparam int unsigned StageColumns = 330;
  localparam int unsigned StageColumnW = 9;
  localparam int unsigned ColumnCountW = StageColumnW;

  // Block indices within a tile, below the 8192 blocks a tile may have
  localparam int unsigned TileBlockW = 13;

  // Block and precinct exponents of one resolution on its subband grid
  localparam int unsigned ExponentW = 4;
  localparam int unsigned BandOffsetW = CoordW;
  typedef struct packed {
    logic [ExponentW-1:0] block_x;
    logic [ExponentW-1:0] block_y;
    logic [ExponentW-1:0] precinct_x;
    logic [ExponentW-1:0] precinct_y;
  } resolution_grid_t;

  // Groups of 64 words in nine beats. The last beat of a group travels with
  // the group, so a column stages at most eight beats in RAM.
  localparam int unsigned GroupBeats = 9;
  localparam int unsigned StagedBeats = 8;
  localparam int unsigned StagedBeatW = 3;
  localparam int unsigned BeatIndexW = 4;
  localparam int unsigned GroupIndexW = 6;
  localparam int unsigned FillW = 7;
  localparam int unsigned BeatRamDepth = StageColumns * StagedBeats;

  // Beats queued for fj_mem. A burst's address waits until its nine beats are
  // queued, so the queue holds three groups: one sending, one waiting for its
  // address to reach DRAM and one filling.
  localparam int unsigned SendBeats = 3 * GroupBeats;
  localparam int unsigned SendCountW = $clog2(SendBeats + 1);

  // Region sizes in bytes, as shift pairs: 9216 = 8192 + 1024, 2304 = 2048 + 256
  localparam int unsigned Region64HighShift = 13;
  localparam int unsigned Region64LowShift = 10;
  localparam int unsigned Region32HighShift = 11;
  localparam int unsigned Region32LowShift = 8;

  // Subband table: component in the high bits, 0 for LL and 3 (r - 1) + band above
  localparam int unsigned SubbandIndexW = 4;
  localparam int unsigned SubbandIdW = ComponentW + SubbandIndexW;
  localparam int unsigned SubbandEntries = NumComponents * NumSubbands;
  localparam int unsigned RowCountW = TileHeightW + 1;

  localparam int unsigned CoefWordW = $bits(coef_word_t);
  localparam int unsigned PieceBitsW = 2 * CoefWordW;
  localparam int unsigned WindowW = AxiDataW + PieceBitsW;

  typedef logic [StageColumnW-1:0] column_slot_t;
  typedef logic [SubbandIdW-1:0] subband_id_t;

  // Geometry of one subband of the current tile. The offsets are the
  // subband origin modulo the precinct size, whose low bits are its offset
  // within the first block.
  typedef struct packed {
    logic [TileBlockW-1:0]   first_block;
    column_slot_t            slot_base;
    logic [ColumnCountW-1:0] columns;
    logic [TileHeightW-1:0]  rows;
    logic [BandOffsetW-1:0]  x_offset;
    logic [BandOffsetW-1:0]  y_offset;
    logic [TileHeightW-1:0]  last_row;
  } subband_entry_t;

  // Staging state of one block column
  typedef struct packed {
    logic [AxiDataW-1:0]    partial;
    logic [FillW-1:0]       fill;
    logic [BeatIndexW-1:0]  beat;
    logic [GroupIndexW-1:0] group;
  } column_state_t;

  // What the read-back learns when a group's response returns
  typedef struct packed {
    logic                  progress;
    logic                  tile_end;
    logic [ComponentW-1:0] component;
    logic [LevelW-1:0]     resolution;
    band_e                 band;
    logic [RowCountW-1:0]  rows_done;
  } group_meta_t;

  // One or two finished beats of one column, pack to stage
  typedef struct packed {
    column_slot_t          slot;
    logic                  second;
    logic [AxiDataW-1:0]   data_first;
    logic [AxiDataW-1:0]   data_second;
    logic [BeatIndexW-1:0] beat_first;
    logic [BeatIndexW-1:0] beat_second;
    logic                  end_first;
    addr_t                 addr_first;
    addr_t                 addr_second;
    group_meta_t           meta;
  } beat_entry_t;

  // Finished group waiting to be sent
  typedef struct packed {
    addr_t                 addr;
    column_slot_t          slot;
    logic [BeatIndexW-1:0] staged;
    logic [AxiDataW-1:0]   last_data;
    group_meta_t           meta;
  } group_t;

  // Burst waiting for its address handshake
  typedef struct packed {
    addr_t       addr;
    group_meta_t meta;
  } burst_t;

  // Irreversible quantizer. A step field holds the exponent in its top five
  // bits and the mantissa below. The reciprocal floor(2^35 / (2048 + u)) takes
  // 25 bits, and the product of an 18-bit magnitude with it 42 bits.
  localparam int unsigned GuardW = 3;
  localparam int unsigned RecipW = 25;
  localparam int unsigned RecipRemainderW = fj_frame_pkg::QuantMantissaW + 1;
  localparam int unsigned RecipCountW = 5;
  localparam int unsigned QuantShiftW = 6;
  localparam int unsigned QuantShiftBase = 38;
  localparam int unsigned ProductW = CoefW + RecipW - 1;
  localparam int unsigned ProductLowW = 16;
  localparam int unsigned StepWords = NumSubbands / 2;

  // The reversible path multiplies by 2^24 and shifts it out again, so the
  // integer passes through the same datapath and clips at 16 magnitude bits
  localparam logic [RecipW-1:0] ReversibleRecip = RecipW'(1) << (RecipW - 1);
  localparam logic [QuantShiftW-1:0] ReversibleShift = QuantShiftW'(RecipW - 1);
  localparam logic [PlaneW-1:0] ReversiblePlanes = PlaneW'(MagW);

  // Quantizer setting of one subband
  typedef struct packed {
    logic [RecipW-1:0]      recip;
    logic [QuantShiftW-1:0] shift;
    logic [PlaneW-1:0]      planes;
  } quant_param_t;

  // Two quantized words of one subband row, quantizer to pack
  typedef struct packed {
    coef_word_t [1:0]       word;
    logic                   second_valid;
    logic [ComponentW-1:0]  component;
    logic [LevelW-1:0]      resolution;
    band_e                  band;
    logic [TileWidthW-1:0]  x;
    logic [TileHeightW-1:0] y;
    logic                   row_last;
    logic                   tile_last;
  } quant_beat_t;

  // Subband number clamped to the table, so that a read with component 3 in
  // the high bits never passes the end of the 48 entries
  function automatic subband_id_t subband_slot(subband_id_t id);
    return id > subband_id_t'(SubbandEntries - 1) ? subband_id_t'(SubbandEntries - 1) : id;
  endfunction

  // Resolution clamped to the per-resolution tables. A tile never has more
  // than MaxLevels levels, so this only bounds the read.
  function automatic logic [LevelW-1:0] resolution_slot(logic [LevelW-1:0] resolution);
    return resolution > LevelW'(MaxLevels) ? LevelW'(MaxLevels) : resolution;
  endfunction

  // Block and precinct exponents of resolution r from its precinct byte
  // (PPx in bits 3:0, PPy in bits 7:4). Above resolution 0 the precinct
  // spans 2^(PP - 1) subband samples, and the block is min(xcb, PP - 1).
  function automatic resolution_grid_t resolution_grid(
      input logic [7:0] exponents, input logic resolution_zero, input logic block_32);
    logic [ExponentW-1:0] band_x;
    logic [ExponentW-1:0] band_y;
    logic [ExponentW-1:0] nominal;
    band_x = resolution_zero ? exponents[3:0] : exponents[3:0] - 1'b1;
    band_y = resolution_zero ? exponents[7:4] : exponents[7:4] - 1'b1;
    nominal = block_32 ? ExponentW'(5) : ExponentW'(6);
    resolution_grid = '{
        block_x: band_x < nominal ? band_x : nominal,
        block_y: band_y < nominal ? band_y : nominal,
        precinct_x: band_x,
        precinct_y: band_y
    };
  endfunction

endpackage
