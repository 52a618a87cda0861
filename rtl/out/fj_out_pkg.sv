// Sizes and message types of the output stage
package fj_out_pkg;
  import fj_pkg::*;

  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned OffsetW = 32;

  // Frame-context words read at frame start
  localparam int unsigned ContextReads = 19;
  localparam int unsigned ReadIndexW = 5;

  // Main header steps, each one item of up to 16 bytes
  localparam int unsigned HeaderSteps = 9;
  localparam int unsigned StepW = 4;

  // SOT and SOD, with Psot at bytes 6 to 9
  localparam int unsigned SotSodBytes = 14;
  localparam int unsigned PsotByte = 6;
  localparam int unsigned PsotBytes = 4;

  // Write path
  localparam int unsigned DataDepth = 32;
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned WriteInfoDepth = 4;
  localparam int unsigned OutstandingW = 8;

  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;

  // Lane of Psot's first byte relative to a beat, -3 to 15
  typedef logic signed [LaneW:0] patch_offset_t;

  typedef enum logic [1:0] {
    ITEM_BEGIN    = 2'd0,
    ITEM_BYTES    = 2'd1,
    ITEM_TILE_END = 2'd2,
    ITEM_END      = 2'd3
  } item_kind_e;

  // Intake to packer. BEGIN opens the frame at the write pointer, BYTES
  // carries 1 to 16 codestream bytes, TILE_END the tile-part length (with
  // part_end when more tile-parts of the tile follow) and END the frame's
  // outcome from fj_t2.
  typedef struct packed {
    item_kind_e             kind;
    channel_t               channel;
    context_t               context_id;
    beat_bytes_t            data;
    logic [ChunkCountW-1:0] count;
    logic                   sot;
    logic                   part_end;
    logic [TileIndexW-1:0]  tile_index;
    status_e                status;
    logic                   coder_overflow;
    logic                   clip;
    logic                   wrote;
    addr_t                  base;
    logic [OffsetW-1:0]     size_less_beat;
    logic [OffsetW-1:0]     offset;
    logic [31:0]            length;
    logic [31:0]            tag;
  } item_t;

  // One write burst: data beats of the stream, or one Psot patch beat
  typedef struct packed {
    addr_t              addr;
    logic [MemLenW-1:0] len;
    channel_t           channel;
    logic               patch;
    logic [31:0]        patch_value;
    patch_offset_t      patch_offset;
  } burst_t;

  // W-side copy of an issued burst
  typedef struct packed {
    logic [MemLenW-1:0] len;
    logic               patch;
    logic [31:0]        patch_value;
    patch_offset_t      patch_offset;
  } write_info_t;

  // Packer to completion, once every burst of the frame is queued
  typedef struct packed {
    channel_t           channel;
    context_t           context_id;
    logic [31:0]        tag;
    logic [OffsetW-1:0] offset;
    logic [31:0]        length;
    logic [OffsetW-1:0] commit_pointer;
    status_e            status;
    logic               coder_overflow;
    logic               clip;
    logic               dropped;
  } frame_record_t;

  // Lanes of a beat that hold Psot bytes, and the beat with them in place.
  // Psot is big-endian, so its byte i is bits 31 - 8i to 24 - 8i.
  function automatic logic [BeatBytes-1:0] patch_mask(input patch_offset_t offset);
    logic signed [LaneW+1:0] relative;
    patch_mask = '0;
    for (int k = 0; k < BeatBytes; k++) begin
      relative = (LaneW + 2)'(k) - (LaneW + 2)'(offset);
      patch_mask[k] = relative >= 0 && relative < (LaneW + 2)'(PsotBytes);
    end
  endfunction

  function automatic beat_bytes_t patch_beat(input beat_bytes_t beat, input logic [31:0] value,
                                             input patch_offset_t offset);
    logic signed [LaneW+1:0] relative;
    patch_beat = beat;
    for (int k = 0; k < BeatBytes; k++) begin
      relative = (LaneW + 2)'(k) - (LaneW + 2)'(offset);
      case (relative)
        (LaneW + 2)'(0): patch_beat[k] = value[31:24];
        (LaneW + 2)'(1): patch_beat[k] = value[23:16];
        (LaneW + 2)'(2): patch_beat[k] = value[15:8];
        (LaneW + 2)'(3): patch_beat[k] = value[7:0];
        default:         patch_beat[k] = beat[k];
      endcase
    end
  endfunction

  // Big-endian marker fields, first byte in the lowest lane
  function automatic logic [1:0][7:0] big16(input logic [15:0] value);
    big16 = {value[7:0], value[15:8]};
  endfunction

  function automatic logic [3:0][7:0] big32(input logic [31:0] value);
    big32 = {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

endpackage
