// Constants, message types and helpers of the scheduler
package fj_sched_pkg;
  import fj_pkg::*;

  // Virtual time and weights
  localparam int unsigned VtimeW = 32;
  localparam int unsigned RecipW = 16;
  localparam int unsigned WeightW = 4;
  localparam int unsigned CapW = 4;
  localparam int unsigned DispatchCostShift = 8;
  // Sum of all channel weights
  localparam int unsigned WeightSumW = WeightW + ChannelW;
  localparam int unsigned AdmitCostShift = 12;

  // Slots
  localparam int unsigned NumReservedSlots = 2 * NumChannels;
  localparam int unsigned NumCommonSlots = NumSlots - NumReservedSlots;
  localparam int unsigned CommonCountW = 4;
  localparam int unsigned JobTableDepth = NumSlots * MaxJobs;
  localparam int unsigned JobTableAddrW = SlotW + $clog2(MaxJobs);
  localparam int unsigned JobEntryW = WorkW + PlaneW;

  // Jobs a coder holds: one that drains and the next, which it scans meanwhile
  localparam int unsigned CoderJobs = 2;
  localparam int unsigned CoderJobsW = 2;

  // Tiles open for coding per channel, indexed by the frame context and the
  // low tile-index bits, so that a frame's tiles and the next frame's share
  // no entry
  localparam int unsigned FrameTileEntries = 4;
  localparam int unsigned FrameTileEntryW = 2;
  localparam int unsigned TileEntries = NumContexts * FrameTileEntries;
  localparam int unsigned TileEntryW = ContextW + FrameTileEntryW;
  // Tiles holding coefficient space per channel
  localparam int unsigned CoefFifoDepth = 4;
  localparam int unsigned CoefFifoPtrW = 2;

  // Frame sizes
  localparam int unsigned FrameBlockW = 32;
  localparam int unsigned NeedW = 40;
  localparam int unsigned TileCountW = TileIndexW + 1;
  localparam int unsigned GridW = CoordW + 1;

  // The two constants below are stated for the checkers and the testbench
  /* verilator lint_off UNUSEDPARAM */
  // Cycles from an alloc request handshake to its rsp_valid
  localparam int unsigned AllocLatency = 3;
  // Cycles a channel waits to start a frame after a completion or frame
  // release, so the register file's completion count has caught up
  localparam int unsigned StartSettleCycles = 4;
  localparam int unsigned SettleW = 3;

  // Lag bounds of dispatch, in virtual time. A channel's start is never more
  // than two largest charges (65535 work at weight 1) ahead of the system
  // virtual time, nor more than two behind it. One of the charges ahead is
  // the charge just served, while the system virtual time catches up. Behind,
  // one is the credit a backlogged channel keeps, and the other is the most
  // that one catch-up can move the system virtual time past the floor.
  localparam int unsigned MaxCharge = ((2 ** WorkW - 1) * (2 ** (RecipW - 1))) >> DispatchCostShift;
  localparam int unsigned LagAhead = 2 * MaxCharge;
  localparam int unsigned LagBehind = 2 * MaxCharge;
  // Credit a channel keeps between two jobs of a block
  localparam int unsigned KeepBehind = MaxCharge;
  // Cycles a channel sits out after it wins, while its next candidate comes
  // through the dispatch pipeline
  localparam int unsigned DispatchHold = 5;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [VtimeW-1:0] vtime_t;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_READY   = 2'd2,
    SLOT_CODING  = 2'd3
  } slot_state_e;

  typedef enum logic [2:0] {
    CTX_FREE    = 3'd0,
    CTX_STARTED = 3'd1,
    CTX_SETUP   = 3'd2,
    CTX_ADMIT   = 3'd3,
    CTX_CODING  = 3'd4,
    CTX_CODED   = 3'd5,
    CTX_FAIL    = 3'd6
  } ctx_state_e;

  // Next tile of a channel, walker to admission
  typedef struct packed {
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
    logic [BlockIndexW-1:0]                 blocks;
    logic [AxiAddrW-1:0]                    coef_need;
    logic [AxiAddrW-1:0]                    coded_need;
    logic [AxiAddrW-1:0]                    frame_coded_need;
    vtime_t                                 cost;
  } tile_offer_t;

  // Scratch ring settings of a channel
  typedef struct packed {
    addr_t coef_base;
    addr_t coef_size;
    addr_t coded_base;
    addr_t coded_size;
  } ring_cfg_t;

  // Block whose last job is done, dispatch to the frame and tile counters
  typedef struct packed {
    channel_t              channel;
    context_t              context_id;
    logic [TileIndexW-1:0] tile_index;
    logic                  error;
  } block_done_t;

  // Reciprocal of a weight, 32768 / weight rounded
  function automatic logic [RecipW-1:0] weight_recip(input logic [WeightW-1:0] weight);
    case (weight)
      4'd2:    weight_recip = 16'd16384;
      4'd3:    weight_recip = 16'd10923;
      4'd4:    weight_recip = 16'd8192;
      4'd5:    weight_recip = 16'd6554;
      4'd6:    weight_recip = 16'd5461;
      4'd7:    weight_recip = 16'd4681;
      4'd8:    weight_recip = 16'd4096;
      4'd9:    weight_recip = 16'd3641;
      4'd10:   weight_recip = 16'd3277;
      4'd11:   weight_recip = 16'd2979;
      4'd12:   weight_recip = 16'd2731;
      4'd13:   weight_recip = 16'd2521;
      4'd14:   weight_recip = 16'd2341;
      4'd15:   weight_recip = 16'd2185;
      default: weight_recip = 16'd32768;
    endcase
  endfunction

  // Entry of a tile in its channel's part of the tile table, from the low
  // tile-index bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TileEntryW-1:0] tile_entry(input context_t context_id,
                                                       input logic [TileIndexW-1:0] tile_index);
    tile_entry = {context_id, tile_index[FrameTileEntryW-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a strictly earlier than b, modulo the counter width
  function automatic logic vtime_before(input vtime_t a, input vtime_t b);
    vtime_t difference;
    difference   = a - b;
    vtime_before = difference[VtimeW-1];
  endfunction

  // Reciprocal of a weight sum of up to 120, from the weight table. Sums above
  // 15 are rounded up to a multiple of 2, 4 or 8, which slows the system
  // virtual time by at most an eighth and never speeds it up.
  function automatic logic [RecipW-1:0] weight_sum_recip(input logic [WeightSumW-1:0] total);
    if (total <= WeightSumW'(15)) begin
      weight_sum_recip = weight_recip(WeightW'(total));
    end else if (total <= WeightSumW'(30)) begin
      weight_sum_recip = weight_recip(WeightW'((total + WeightSumW'(1)) >> 1)) >> 1;
    end else if (total <= WeightSumW'(60)) begin
      weight_sum_recip = weight_recip(WeightW'((total + WeightSumW'(3)) >> 2)) >> 2;
    end else begin
      weight_sum_recip = weight_recip(WeightW'((total + WeightSumW'(7)) >> 3)) >> 3;
    end
  endfunction

  // a at most bound past b, modulo the counter width; bound is below half the
  // counter range
  function automatic logic vtime_within(input vtime_t a, input vtime_t b, input vtime_t bound);
    vtime_t difference;
    difference   = a - b;
    vtime_within = difference[VtimeW-1] || difference <= bound;
  endfunction

  // Nominal block region in the coefficient ring: 9216 or 2304 bytes
  function automatic logic [NeedW-1:0] coef_bytes(input logic [FrameBlockW-1:0] blocks,
                                                  input logic block_32);
    logic [NeedW-1:0] wide;
    wide = NeedW'(blocks);
    coef_bytes = block_32 ? (wide << 11) + (wide << 8) : (wide << 13) + (wide << 10);
  endfunction

  // Record and coded data of a block in the coded ring: 12800 or 3584 bytes
  function automatic logic [NeedW-1:0] coded_bytes(input logic [FrameBlockW-1:0] blocks,
                                                   input logic block_32);
    logic [NeedW-1:0] wide;
    wide = NeedW'(blocks);
    coded_bytes = block_32 ? (wide << 11) + (wide << 10) + (wide << 9) :
        (wide << 13) + (wide << 12) + (wide << 9);
  endfunction

endpackage
