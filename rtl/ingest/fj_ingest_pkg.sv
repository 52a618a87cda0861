// Sizes and internal messages of the tile fetch
package fj_ingest_pkg;
  import fj_pkg::*;

  // Line buffer: one ring of DRAM beats per component
  localparam int unsigned WordSamples = BeatBytes / 2;
  localparam int unsigned ContainerW = 16;
  localparam int unsigned RingWords = 256;
  localparam int unsigned RingAddrW = $clog2(RingWords);
  localparam int unsigned RingCountW = RingAddrW + 1;
  localparam int unsigned OffsetW = $clog2(WordSamples);
  // A line of 1024 samples at an odd offset covers 129 beats
  localparam int unsigned LineWordsW = 8;
  localparam int unsigned LineQueueDepth = 32;
  localparam int unsigned WordQueueDepth = 4;

  // DRAM requests
  localparam int unsigned NumTags = 1 << MemTagW;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;

  // Tiles between the request side and the end of emission
  localparam int unsigned TileSeqW = 2;
  localparam int unsigned MaxTilesInFlight = 1 << TileSeqW;
  localparam int unsigned TileCountW = TileSeqW + 1;

  // Sample datapath
  localparam int unsigned MaxDepth = 12;
  localparam int unsigned ShiftedW = MaxDepth + 1;
  localparam int unsigned IctCoefW = 15;
  localparam int unsigned IctProductW = ShiftedW + IctCoefW;
  localparam int unsigned IctSumW = IctProductW + 1;
  localparam int unsigned FractionBits = 18;
  localparam int unsigned TransformLatency = 4;
  localparam int unsigned OutputDepth = 8;

  // Tile as the emitter needs it
  typedef struct packed {
    tile_cmd_t                                cmd;
    logic [NumComponents-1:0][TileWidthW-1:0] width;
    logic [TileHeightW-1:0]                   height;
    logic [ComponentW-1:0]                    last_component;
    logic                                     rct;
    logic                                     ict;
  } tile_desc_t;

  // One line of one component, in the order of its ring
  typedef struct packed {
    logic [OffsetW-1:0]    offset;
    logic [LineWordsW-1:0] words;
    logic                  shared;
  } line_entry_t;

  // One line of one component still to be requested
  typedef struct packed {
    logic [ComponentW-1:0] component;
    logic [BeatAddrW-1:0]  beat_addr;
    logic [LineWordsW-1:0] words;
    frame_ref_t            frame;
    logic [TileSeqW-1:0]   seq;
  } line_job_t;

  // Where the next beat of a tag's burst goes
  typedef struct packed {
    logic [ComponentW-1:0] component;
    logic [RingAddrW-1:0]  addr;
    frame_ref_t            frame;
    logic [TileSeqW-1:0]   seq;
  } tag_entry_t;

  typedef logic [WordSamples-1:0][ContainerW-1:0] ring_word_t;
  typedef logic [1:0][ContainerW-1:0] container_pair_t;

  // Component index clamped to the three components, so that a read by a
  // two-bit index never passes the end of a per-component array
  function automatic logic [ComponentW-1:0] component_slot(logic [ComponentW-1:0] component);
    return component > ComponentW'(NumComponents - 1) ? ComponentW'(NumComponents - 1) : component;
  endfunction

endpackage
