// Sizes and internal messages of the block read-back of fj_cbuild
package fj_cbuild_readback_pkg;
  import fj_pkg::*;

  // Tiles waiting for a channel's walker, and blocks between walker and fill
  localparam int unsigned TileQueueDepth = 2;
  localparam int unsigned BlockRingDepth = 8;
  localparam int unsigned BlockRingW = 3;
  localparam int unsigned GrantDepth = 2;
  localparam int unsigned GrantCountW = 2;
  localparam int unsigned PrepStages = 3;

  // Prefetch buffer: 64 chunks of eight beats (8 KiB), at most 16 chunks per
  // channel, so one channel alone keeps 2 KiB in flight. Every channel may
  // always take FloorChunks, enough for its longest burst, and a channel
  // above that takes a chunk only while more than the sum of the floors is
  // free. Without the floor, channels that are not being filled can hold
  // every chunk while both fill ports wait for a burst that gets none.
  localparam int unsigned ChunkBeats = 8;
  localparam int unsigned ChunkBeatW = 3;
  localparam int unsigned NumChunks = 64;
  localparam int unsigned ChunkW = 6;
  localparam int unsigned ChannelChunks = 16;
  localparam int unsigned ChannelChunkW = 4;
  localparam int unsigned FloorChunks = 3;
  localparam int unsigned FreeCountW = ChunkW + 1;
  localparam int unsigned PrefetchBeats = NumChunks * ChunkBeats;
  localparam int unsigned PrefetchAddrW = ChunkW + ChunkBeatW;
  localparam int unsigned ChannelBeatW = ChannelChunkW + ChunkBeatW + 1;

  // Block regions
  localparam int unsigned BeatShift = 4;
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;
  localparam int unsigned BlockBeatsW = 10;
  localparam int unsigned BlockWordsW = 13;
  localparam int unsigned BurstBeatsW = 5;
  localparam int unsigned CoefWordW = $bits(coef_word_t);

  // Fill ports
  localparam int unsigned NumFillPorts = 2;
  localparam int unsigned PortBlocks = 4;
  localparam int unsigned PortBlockW = 2;
  localparam int unsigned PairColumns = 32;
  localparam int unsigned PairRowW = 5;
  localparam int unsigned ColumnW = 6;
  localparam int unsigned EventDepth = 4;

  // Subband number within a component: 0 for LL, 3 (r - 1) + band above
  localparam int unsigned SubbandIndexW = 4;
  localparam int unsigned SubbandIdW = ComponentW + SubbandIndexW;
  localparam int unsigned SubbandEntries = NumComponents * NumSubbands;
  localparam int unsigned RowCountW = TileHeightW + 1;

  typedef logic [SubbandIdW-1:0] subband_id_t;

  // Block and precinct exponents of a resolution, as the spill forms them
  localparam int unsigned ExponentW = fj_cbuild_spill_pkg::ExponentW;
  typedef fj_cbuild_spill_pkg::resolution_grid_t resolution_grid_t;

  // Tile as a walker keeps it
  typedef struct packed {
    context_t                context_id;
    logic [TileIndexW-1:0]   tile_index;
    format_e                 format;
    logic [LevelW-1:0]       levels;
    logic                    block_32;
    logic [MaxLevels:0][7:0] precincts;
    logic [CoordW-1:0]       x0;
    logic [CoordW-1:0]       y0;
    logic [CoordW-1:0]       x1;
    logic [CoordW-1:0]       y1;
    addr_t                   coef_base;
    addr_t                   coded_base;
  } walker_tile_t;

  // Block found by a walker, before its sizes and addresses are worked out
  typedef struct packed {
    context_t               context_id;
    logic [TileIndexW-1:0]  tile_index;
    logic [BlockIndexW-1:0] block_index;
    logic                   tile_last_block;
    logic [ComponentW-1:0]  component;
    logic [LevelW-1:0]      resolution;
    band_e                  band;
    logic [BlockDimW-1:0]   width;
    logic [BlockDimW-1:0]   height;
    logic                   block_32;
    addr_t                  coef_base;
    addr_t                  coded_base;
  } found_block_t;

  // Block waiting in a channel's ring for its read requests and its fill
  typedef struct packed {
    context_t               context_id;
    logic [TileIndexW-1:0]  tile_index;
    logic [BlockIndexW-1:0] block_index;
    logic                   tile_last_block;
    logic [ComponentW-1:0]  component;
    logic [LevelW-1:0]      resolution;
    band_e                  band;
    logic [BlockDimW-1:0]   width;
    logic [BlockDimW-1:0]   height;
    addr_t                  record_addr;
    logic [BeatAddrW-1:0]   beat_addr;
    logic [BlockBeatsW-1:0] beats;
  } block_entry_t;

  // Block handed to a fill port
  typedef struct packed {
    channel_t         channel;
    logic [SlotW-1:0] slot;
    block_entry_t     entry;
  } port_block_t;

  // Tile finished by a fill port
  typedef struct packed {
    tile_ref_t tile;
    logic      poison;
  } tile_event_t;

  // Subband number clamped to the table, so that a read with component 3 in
  // the high bits never passes the end of the 48 entries
  function automatic subband_id_t subband_slot(subband_id_t id);
    return id > subband_id_t'(SubbandEntries - 1) ? subband_id_t'(SubbandEntries - 1) : id;
  endfunction

endpackage
