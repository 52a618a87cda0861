// Sizes and internal messages of the packet builder
package fj_t2_pkg;
  import fj_pkg::*;

  // Keep store: kept counts of two tiles, eight blocks to a word
  localparam int unsigned TileBlocks = 8192;
  localparam int unsigned TileBlockW = 13;
  localparam int unsigned KeepLanes = 8;
  localparam int unsigned KeepLaneW = 3;
  localparam int unsigned KeepWordW = KeepLanes * PassW;
  localparam int unsigned KeepWords = 2 * TileBlocks / KeepLanes;
  localparam int unsigned KeepAddrW = 11;

  // Block grid of one subband: up to 33 columns and 65 rows of 32x32 blocks
  localparam int unsigned ColumnW = 7;
  localparam int unsigned RowW = 7;
  localparam int unsigned NumBands = 3;
  localparam int unsigned SubbandsPerComponent = 16;
  localparam int unsigned SubbandIdW = 6;
  localparam int unsigned NumSubbandIds = NumComponents * SubbandsPerComponent;

  // Tag trees of one packet: 2145 leaves of one band, 2928 nodes with the levels above
  localparam int unsigned TreeLevels = 8;
  localparam int unsigned TreeLevelW = 3;
  localparam int unsigned NodeDepth = 4096;
  localparam int unsigned NodeAddrW = 12;
  localparam int unsigned InclusionW = 3;

  // Read tags and receive buffers
  localparam logic [MemTagW-1:0] TagHeader = MemTagW'(0);
  localparam logic [MemTagW-1:0] TagRecord = MemTagW'(1);
  localparam logic [MemTagW-1:0] TagData = MemTagW'(2);
  localparam int unsigned RecordFifoDepth = 128;
  localparam int unsigned DataFifoDepth = 256;
  localparam int unsigned BeatCountW = 11;

  // Record beats: header, job addresses, then two pass entries a beat
  localparam int unsigned RecordPassBeat = RecordPassOffset / BeatBytes;
  // Pass entry bits 27:24 name the job that coded the pass
  localparam int unsigned PassJobLsb = 24;
  localparam int unsigned PassJobW = 4;

  // Header bits: up to 32 bits a chunk, MSB first
  localparam int unsigned BitChunkW = 32;
  localparam int unsigned BitCountW = 6;
  localparam int unsigned LengthBitsW = 5;
  localparam int unsigned LblockStart = 3;

  localparam int unsigned HeaderFifoDepth = 32;
  localparam int unsigned ItemFifoDepth = 4;
  localparam int unsigned SegmentFifoDepth = 8;

  typedef logic [TileBlockW-1:0] block_t;

  // Bytes of one tile's area: 512 + 3 x nominal coefficients per block
  function automatic addr_t tile_bytes(input logic [TileBlockW:0] blocks, input logic block_32);
    addr_t wide;
    wide = addr_t'(blocks);
    tile_bytes = block_32 ? (wide << 11) + (wide << 10) + (wide << 9) :
        (wide << 13) + (wide << 12) + (wide << 9);
  endfunction

  // One subband's block grid within a tile
  typedef struct packed {
    block_t             first;
    logic [ColumnW-1:0] columns;
    logic [RowW-1:0]    rows;
  } band_grid_t;

  // Tile-component rectangle, narrow for 4:2:2 chroma
  typedef struct packed {
    logic              narrow;
    logic [CoordW-1:0] x0;
    logic [CoordW-1:0] y0;
    logic [CoordW-1:0] x1;
    logic [CoordW-1:0] y1;
  } component_box_t;

  // Reference-grid positions of precincts, with room for 4:2:2 chroma
  localparam int unsigned VisitW = CoordW + 2;

  // One packet: its precinct in the resolution's precinct grid, anchored at zero
  typedef struct packed {
    logic [ComponentW-1:0] component;
    logic [LevelW-1:0]     resolution;
    logic [CoordW-1:0]     px;
    logic [CoordW-1:0]     py;
    logic [LayerW-1:0]     layer;
    logic                  part_start;
  } precinct_request_t;

  // The packet with the block grids of its precinct bands
  typedef struct packed {
    logic [LayerW-1:0]         layer;
    logic                      part_start;
    logic [1:0]                band_count;
    band_grid_t [NumBands-1:0] bands;
  } precinct_grid_t;

  typedef enum logic [2:0] {
    ITEM_FRAME_START = 3'd0,
    ITEM_TILE_START  = 3'd1,
    ITEM_PACKET      = 3'd2,
    ITEM_TILE_END    = 3'd3,
    ITEM_FRAME_END   = 3'd4,
    ITEM_PART_START  = 3'd5
  } item_kind_e;

  // Work for the header and body paths, in codestream order
  typedef struct packed {
    item_kind_e                kind;
    channel_t                  channel;
    context_t                  context_id;
    logic [TileIndexW-1:0]     tile_index;
    status_e                   status;
    logic                      coder_overflow;
    logic                      clip;
    logic [LayerW-1:0]         layer;
    logic [LayerW-1:0]         last_layer;
    logic                      keep_buffer;
    addr_t                     tile_base;
    logic [1:0]                band_count;
    band_grid_t [NumBands-1:0] bands;
    logic [7:0]                part_count;
  } item_t;

  typedef enum logic [2:0] {
    META_CONTROL = 3'd0,
    META_SKIP    = 3'd1,
    META_PACKET  = 3'd2,
    META_SCAN    = 3'd3,
    META_CODE    = 3'd4
  } meta_kind_e;

  // Header work in request order: an item, a packet, or one block of it
  typedef struct packed {
    meta_kind_e                       kind;
    chunk_kind_e                      chunk;
    channel_t                         channel;
    context_t                         context_id;
    logic [TileIndexW-1:0]            tile_index;
    status_e                          status;
    logic                             coder_overflow;
    logic                             clip;
    logic [LayerW-1:0]                layer;
    logic [LayerW-1:0]                last_layer;
    logic                             empty;
    logic [NumBands-1:0][ColumnW-1:0] columns;
    logic [NumBands-1:0][RowW-1:0]    rows;
    logic [1:0]                       band;
    logic [ColumnW-1:0]               x;
    logic [RowW-1:0]                  y;
    logic [PassW-1:0]                 kept;
    logic                             last;
    logic [7:0]                       part_count;
  } meta_t;

  // Non-data chunk or header bytes, with the flag that the packet body follows
  typedef struct packed {
    out_chunk_t chunk;
    logic       body_follows;
  } header_entry_t;

  // Body work: one block's record, or the end of a packet
  typedef struct packed {
    logic              packet_end;
    logic [LayerW-1:0] layer;
    logic [LayerW-1:0] last_layer;
    logic [PassW-1:0]  kept;
  } body_meta_t;

  // One contiguous run of pass bytes in the coded area
  typedef struct packed {
    addr_t               address;
    logic [AxiAddrW-1:0] length;
    logic                packet_end;
  } segment_t;

  // Body bytes toward the output, or the end of a packet body
  typedef struct packed {
    logic [BeatBytes-1:0][7:0] data;
    logic [ChunkCountW-1:0]    count;
    logic                      packet_end;
  } body_chunk_t;

  // Passes a block has sent after a layer: its layer count cut at the kept
  // count, and every kept pass after the last layer
  function automatic logic [PassW-1:0] layer_cumulative(
      input logic [31:0] layer_word, input logic [LayerW-1:0] layer,
      input logic [LayerW-1:0] last_layer, input logic [PassW-1:0] kept);
    logic [PassW-1:0] count;
    count = layer_word[8*layer+:PassW];
    layer_cumulative = (layer == last_layer || count > kept) ? kept : count;
  endfunction

  // Index clamps, so that an index the design never uses cannot read past an array
  function automatic logic [1:0] band_index(input logic [1:0] band);
    band_index = band > 2'(NumBands - 1) ? 2'(NumBands - 1) : band;
  endfunction

  function automatic logic [PassW-1:0] pass_index(input logic [PassW-1:0] pass);
    pass_index = pass > PassW'(MaxPasses - 1) ? PassW'(MaxPasses - 1) : pass;
  endfunction

  // Bits of a pass length, at least one
  function automatic logic [LengthBitsW-1:0] length_bits(input logic [PassLengthW-1:0] length);
    length_bits = LengthBitsW'(1);
    for (int i = 1; i < PassLengthW; i++) begin
      if (length[i]) length_bits = LengthBitsW'(i + 1);
    end
  endfunction

endpackage
