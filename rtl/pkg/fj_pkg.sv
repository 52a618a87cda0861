// Shared sizes, field widths and message types of Firth-J2K
package fj_pkg;

  // Block dimensions
  localparam int unsigned NumChannels = 8;
  localparam int unsigned ChannelW = 3;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned ContextW = 1;
  localparam int unsigned NumCoders = 6;
  localparam int unsigned CoderW = 3;
  localparam int unsigned NumSlots = 24;
  localparam int unsigned SlotW = 5;
  // One block tag per slot and one per coder for a last job that drains
  // after its slot has gone back
  localparam int unsigned NumBlockTags = NumSlots + NumCoders;
  localparam int unsigned BlockTagW = 5;
  localparam int unsigned NumEngines = 8;
  localparam int unsigned EngineW = 3;
  localparam int unsigned NumComponents = 3;
  localparam int unsigned ComponentW = 2;
  localparam int unsigned MaxLevels = 5;
  localparam int unsigned LevelW = 3;
  localparam int unsigned MaxLayers = 4;
  localparam int unsigned LayerW = 2;
  localparam int unsigned MaxPlanes = 16;
  localparam int unsigned PlaneW = 5;
  localparam int unsigned MaxPasses = 46;
  localparam int unsigned PassW = 6;
  localparam int unsigned MaxJobs = 16;
  localparam int unsigned JobW = 5;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned ComplDepth = 4;
  localparam int unsigned QueueCountW = 3;
  localparam int unsigned NumSubbands = 16;

  // AXI4 master and AXI4-Lite slave
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiMaxBeats = 16;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned MaxReadsOutstanding = 32;
  localparam int unsigned MaxWritesOutstanding = 16;
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;

  // Memory clients: AXI ID = {client index, client tag}
  localparam int unsigned MemClientW = 2;
  localparam int unsigned MemTagW = AxiIdW - MemClientW;
  localparam int unsigned MemLenW = 4;
  localparam int unsigned NumReadClients = 4;
  localparam int unsigned NumWriteClients = 3;
  localparam int unsigned ReadClientIngest = 0;
  localparam int unsigned ReadClientReadback = 1;
  localparam int unsigned ReadClientRate = 2;
  localparam int unsigned ReadClientT2 = 3;
  localparam int unsigned WriteClientSpill = 0;
  localparam int unsigned WriteClientCoder = 1;
  localparam int unsigned WriteClientOut = 2;

  // Frame-context port readers
  localparam int unsigned NumContextReaders = 6;
  localparam int unsigned ContextReaderSched = 0;
  localparam int unsigned ContextReaderRdest = 1;
  localparam int unsigned ContextReaderRate = 2;
  localparam int unsigned ContextReaderT2 = 3;
  localparam int unsigned ContextReaderOut = 4;
  localparam int unsigned ContextReaderCbuild = 5;
  // Event and completion sources into fj_csr
  localparam int unsigned NumEventSources = 3;
  localparam int unsigned EventSourceCbuild = 0;
  localparam int unsigned EventSourceMq = 1;
  localparam int unsigned EventSourceDwt = 2;
  localparam int unsigned NumComplSources = 2;
  localparam int unsigned ComplSourceSched = 0;
  localparam int unsigned ComplSourceOut = 1;
  // Frame poison reports into fj_sched
  localparam int unsigned NumPoisonSources = 5;
  localparam int unsigned PoisonIngest = 0;
  localparam int unsigned PoisonSpill = 1;
  localparam int unsigned PoisonReadback = 2;
  localparam int unsigned PoisonRate = 3;
  localparam int unsigned PoisonT2 = 4;
  localparam int unsigned ContextWordW = 6;
  localparam int unsigned ContextDataW = 32;
  // cycles from a context request handshake to its rsp_valid
  localparam int unsigned ContextReadLatency = 3;

  // Geometry
  localparam int unsigned CoordW = 13;
  localparam int unsigned TileWidthW = 11;
  localparam int unsigned TileHeightW = 12;
  localparam int unsigned TileIndexW = 16;
  localparam int unsigned BlockIndexW = 16;
  localparam int unsigned BlockDimW = 7;
  localparam int unsigned StrideW = 16;

  // Samples, coefficients and slots
  localparam int unsigned SampleW = 22;
  localparam int unsigned CoefW = 18;
  localparam int unsigned MagW = 16;
  localparam int unsigned SlotCoefW = MagW + 1;
  localparam int unsigned SlotWordW = 39;
  localparam int unsigned SlotAddrW = 11;
  localparam int unsigned SlotReadLatency = 3;
  localparam int unsigned WorkW = 16;
  localparam int unsigned DistW = 24;
  localparam int unsigned PassLengthW = 16;
  localparam int unsigned ThresholdW = 16;

  // Block record and coded area
  localparam int unsigned RecordBytes = 512;
  localparam int unsigned RecordJobOffset = 16;
  localparam int unsigned RecordPassOffset = 80;
  localparam int unsigned RecordPassBytes = 8;
  localparam int unsigned CodedBytesPerCoef = 3;

  // Context labels of the block coder
  localparam int unsigned CxW = 5;
  localparam int unsigned NumCx = 19;
  localparam logic [CxW-1:0] CxRunLength = 5'd17;
  localparam logic [CxW-1:0] CxUniform = 5'd18;

  typedef logic [ChannelW-1:0] channel_t;
  typedef logic [ContextW-1:0] context_t;
  typedef logic [AxiAddrW-1:0] addr_t;

  typedef enum logic [1:0] {
    FORMAT_MONO   = 2'd0,
    FORMAT_YUV444 = 2'd1,
    FORMAT_YUV422 = 2'd2
  } format_e;

  typedef enum logic [1:0] {
    MCT_NONE = 2'd0,
    MCT_RCT  = 2'd1,
    MCT_ICT  = 2'd2
  } mct_e;

  typedef enum logic {
    FILTER_53 = 1'b0,
    FILTER_97 = 1'b1
  } filter_e;

  typedef enum logic [2:0] {
    ORDER_LRCP = 3'd0,
    ORDER_RLCP = 3'd1,
    ORDER_RPCL = 3'd2,
    ORDER_PCRL = 3'd3,
    ORDER_CPRL = 3'd4
  } order_e;

  typedef enum logic [1:0] {
    BAND_LL = 2'd0,
    BAND_HL = 2'd1,
    BAND_LH = 2'd2,
    BAND_HH = 2'd3
  } band_e;

  typedef enum logic [1:0] {
    PASS_CLEANUP    = 2'd0,
    PASS_SIGNIFICANCE = 2'd1,
    PASS_REFINEMENT = 2'd2
  } pass_type_e;

  // Frame completion status codes
  typedef enum logic [2:0] {
    STATUS_OK     = 3'd0,
    STATUS_CONFIG = 3'd1,
    STATUS_BUDGET = 3'd2,
    STATUS_AXI    = 3'd3,
    STATUS_RING   = 3'd4
  } status_e;

  // Sticky per-channel event bits, the layout of INT_STATUS
  localparam int unsigned NumEvents = 7;
  typedef struct packed {
    logic clip;
    logic coder_overflow;
    logic ring;
    logic axi;
    logic budget;
    logic config_error;
    logic done;
  } events_t;

  // Frame configuration as the front end needs it
  typedef struct packed {
    format_e           format;
    mct_e              mct;
    filter_e           filter;
    logic [LevelW-1:0] levels;
    logic              block_32;
    logic [3:0]        depth;
  } frame_cfg_t;

  // One admitted tile, sched to ingest to dwt to cbuild
  typedef struct packed {
    channel_t                               channel;
    context_t                               context_id;
    logic [TileIndexW-1:0]                  tile_index;
    logic                                   first_tile;
    logic                                   last_tile;
    frame_cfg_t                             cfg;
    logic [CoordW-1:0]                      x0;
    logic [CoordW-1:0]                      y0;
    logic [CoordW-1:0]                      x1;
    logic [CoordW-1:0]                      y1;
    logic [CoordW-1:0]                      image_x0;
    logic [CoordW-1:0]                      image_y0;
    logic [NumComponents-1:0][AxiAddrW-1:0] plane_addr;
    logic [NumComponents-1:0][StrideW-1:0]  plane_stride;
    addr_t                                  coef_base;
    addr_t                                  coded_base;
  } tile_cmd_t;

  // Two samples of one tile-component line, ingest to dwt
  typedef struct packed {
    logic [1:0][SampleW-1:0] sample;
    logic                            second_valid;
    logic [ComponentW-1:0]           component;
    logic                            line_first;
    logic                            line_last;
    logic                            tile_last;
  } sample_beat_t;

  // Two coefficients of one subband row, dwt to cbuild
  typedef struct packed {
    logic [1:0][CoefW-1:0]  coef;
    logic                   second_valid;
    logic [ComponentW-1:0]  component;
    logic [LevelW-1:0]      resolution;
    band_e                  band;
    logic [TileWidthW-1:0]  x;
    logic [TileHeightW-1:0] y;
    logic                   row_last;
    logic                   band_last;
    logic                   tile_last;
  } coef_beat_t;

  // Slot grant for a block about to be read back, sched to cbuild
  typedef struct packed {
    channel_t         channel;
    logic [SlotW-1:0] slot;
  } slot_grant_t;

  // Block being filled into a slot, cbuild to rdest, sent before its first fill beat
  typedef struct packed {
    channel_t               channel;
    context_t               context_id;
    logic [TileIndexW-1:0]  tile_index;
    logic [BlockIndexW-1:0] block_index;
    logic                   tile_last_block;
    logic [SlotW-1:0]       slot;
    logic [ComponentW-1:0]  component;
    logic [LevelW-1:0]      resolution;
    band_e                  band;
    logic [BlockDimW-1:0]   width;
    logic [BlockDimW-1:0]   height;
    addr_t                  record_addr;
  } block_info_t;

  // One vertical coefficient pair of a stripe column as written into a slot
  typedef struct packed {
    logic [1:0][SlotCoefW-1:0] coef;
    logic                      block_last;
    logic [PlaneW-1:0]         num_planes;
  } fill_beat_t;

  // Frame whose every block is coded, sched to rate
  typedef struct packed {
    channel_t              channel;
    context_t              context_id;
    logic [TileIndexW-1:0] tile_count;
    addr_t                 coded_base;
    logic                  poisoned;
  } frame_coded_t;

  // One tile of one channel
  typedef struct packed {
    channel_t              channel;
    context_t              context_id;
    logic [TileIndexW-1:0] tile_index;
  } tile_ref_t;

  // Rows of a subband whose coefficients are all in DRAM, spill to read-back
  typedef struct packed {
    tile_ref_t             tile;
    logic [ComponentW-1:0] component;
    logic [LevelW-1:0]     resolution;
    band_e                 band;
    logic [TileHeightW:0]  rows_done;
  } spill_progress_t;

  // Sizes of a decided frame, rate to rdest
  typedef struct packed {
    channel_t    channel;
    logic [31:0] sequence_number;
    logic [31:0] coded_bytes;
    logic [31:0] final_bytes;
    status_e     status;
  } rate_feedback_t;

  // Frame that owns a failed transaction
  typedef struct packed {
    channel_t channel;
    context_t context_id;
  } frame_ref_t;

  // One coder job, sched to t1 to mq
  typedef struct packed {
    channel_t                        channel;
    context_t                        context_id;
    logic [TileIndexW-1:0]           tile_index;
    logic [BlockIndexW-1:0]          block_index;
    logic [SlotW-1:0]                slot;
    logic [BlockTagW-1:0]            tag;
    band_e                           band;
    logic [BlockDimW-1:0]            width;
    logic [BlockDimW-1:0]            height;
    logic [PlaneW-1:0]               num_planes;
    logic [PlaneW-1:0]               zero_planes;
    logic [JobW-1:0]                 job_index;
    logic                            last_job;
    logic [PlaneW-1:0]               top_plane;
    logic [PlaneW-1:0]               plane_count;
    logic [MaxLayers-1:0][PassW-1:0] layer_passes;
    logic [WorkW-1:0]                work;
    addr_t                           record_addr;
  } job_t;

  // Job whose last coefficient has been read from its slot, t1 to sched
  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [BlockTagW-1:0] tag;
    logic                 last_job;
  } job_fetched_t;

  // One MQ decision
  typedef struct packed {
    logic [CxW-1:0] cx;
    logic           d;
  } symbol_t;

  // Exact statistics of one coded pass, t1 to mq
  typedef struct packed {
    logic [PassW-1:0]        pass_index;
    logic [PlaneW-1:0]       plane;
    pass_type_e              pass_type;
    logic signed [DistW-1:0] distortion;
  } pass_stat_t;

  // Block ready for coding, rdest to sched
  typedef struct packed {
    channel_t                        channel;
    context_t                        context_id;
    logic [TileIndexW-1:0]           tile_index;
    logic [BlockIndexW-1:0]          block_index;
    logic [SlotW-1:0]                slot;
    band_e                           band;
    logic [BlockDimW-1:0]            width;
    logic [BlockDimW-1:0]            height;
    logic [PlaneW-1:0]               num_planes;
    logic [PlaneW-1:0]               zero_planes;
    logic [MaxLayers-1:0][PassW-1:0] layer_passes;
    logic [JobW-1:0]                 job_count;
    logic [MaxJobs-1:0][PlaneW-1:0]  job_plane_count;
    logic [MaxJobs-1:0][WorkW-1:0]   job_work;
    addr_t                           record_addr;
  } block_ready_t;

  // Rate decision of one frame, rate to t2, ahead of the frame's block keeps
  typedef struct packed {
    channel_t              channel;
    context_t              context_id;
    logic [TileIndexW-1:0] tile_count;
    addr_t                 coded_base;
    status_e               status;
    logic                  coder_overflow;
    logic                  clip;
  } frame_decision_t;

  // Passes kept of one block, rate to t2, in frame order. error is set when
  // the second read of this or an earlier record of the frame failed, after
  // the decision went out, and makes the frame end with status AXI.
  typedef struct packed {
    channel_t               channel;
    context_t               context_id;
    logic [TileIndexW-1:0]  tile_index;
    logic [BlockIndexW-1:0] block_index;
    logic [PassW-1:0]       kept;
    logic                   error;
    logic                   tile_last;
  } block_keep_t;

  // Codestream pieces, t2 to out. TILE_START carries the tile's tile-part
  // count in data byte 0, and PART_START opens every later tile-part.
  typedef enum logic [2:0] {
    CHUNK_FRAME_START = 3'd0,
    CHUNK_TILE_START  = 3'd1,
    CHUNK_DATA        = 3'd2,
    CHUNK_TILE_END    = 3'd3,
    CHUNK_FRAME_END   = 3'd4,
    CHUNK_PART_START  = 3'd5
  } chunk_kind_e;

  localparam int unsigned ChunkCountW = $clog2(BeatBytes) + 1;

  typedef struct packed {
    chunk_kind_e               chunk;
    channel_t                  channel;
    context_t                  context_id;
    logic [TileIndexW-1:0]     tile_index;
    status_e                   status;
    logic                      coder_overflow;
    logic                      clip;
    logic [BeatBytes-1:0][7:0] data;
    logic [ChunkCountW-1:0]    count;
  } out_chunk_t;

  // Frame completion entry
  typedef struct packed {
    channel_t    channel;
    logic [31:0] tag;
    logic [31:0] offset;
    logic [31:0] length;
    status_e     status;
    logic        coder_overflow;
    logic        clip;
  } completion_t;

  // Sticky event report from any unit, with the frame context of the tile
  // or block that raised it
  typedef struct packed {
    channel_t channel;
    context_t context_id;
    events_t  events;
  } event_t;

  // Coefficient word in the coefficient area
  typedef struct packed {
    logic            sign;
    logic [MagW-1:0] magnitude;
    logic            spare;
  } coef_word_t;

  // Pass entry of a block record, low word first in memory
  typedef struct packed {
    logic signed [DistW+7:0] distortion;
    logic [7:0]              reserved;
    pass_type_e              pass_type;
    logic [PlaneW-1:0]       plane;
    logic                    kept;
    logic [PassLengthW-1:0]  length;
  } pass_entry_t;

  // Header word 0 of a block record
  typedef struct packed {
    logic              coded;
    logic              overflow;
    logic [8:0]        reserved;
    logic [JobW-1:0]   job_count;
    logic [PlaneW-1:0] zero_planes;
    logic [PlaneW-1:0] num_planes;
    logic [PassW-1:0]  pass_count;
  } record_header_t;

  // Passes of a block with num_planes magnitude planes
  function automatic logic [PassW-1:0] passes_of(input logic [PlaneW-1:0] num_planes);
    logic [PassW-1:0] three_planes;
    three_planes = {num_planes, 1'b0} + {1'b0, num_planes};
    passes_of = (num_planes == '0) ? '0 : three_planes - PassW'(2);
  endfunction

endpackage
