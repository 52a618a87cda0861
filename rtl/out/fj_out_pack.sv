// Byte packer of the output stage. Items of 1 to 16 bytes are rotated into a
// 16-byte assembly beat, and each full beat is checked against the ring's read
// pointer and queued at the running ring position. Beats are grouped into
// bursts that end at 256-byte boundaries and at the ring's end. At a tile end
// the Psot bytes are patched in place while their beat is still assembling,
// and otherwise rewritten by a one-beat patch burst queued behind the data.
module fj_out_pack
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Items
    input  logic  item_valid,
    output logic  item_ready,
    input  item_t item,

    // Read pointers in fj_csr
    input logic [NumChannels-1:0][OffsetW-1:0] read_pointer,

    // Data beats and bursts
    output logic        data_push,
    input  logic        data_ready,
    output beat_bytes_t data_beat,
    output logic        burst_push,
    input  logic        burst_ready,
    output burst_t      burst,

    // Reports
    output logic          record_valid,
    output frame_record_t record,
    output logic          drop_valid,
    output frame_ref_t    drop_frame,
    output logic          tile_valid,
    output tile_ref_t     tile_done
);

  localparam int unsigned FillW = LaneW;
  localparam int unsigned TotalW = LaneW + 1;
  localparam logic [FillW-1:0] SplitFirst = FillW'(BeatBytes - PsotByte - PsotBytes + 1);
  localparam logic [FillW-1:0] NextBeatFirst = FillW'(BeatBytes - PsotByte);

  typedef enum logic [1:0] {
    PATCH_CLOSE  = 2'd0,
    PATCH_FIRST  = 2'd1,
    PATCH_SECOND = 2'd2
  } patch_step_e;

  // Frame
  channel_t                  channel_q;
  context_t                  context_q;
  addr_t                     base_q;
  logic        [OffsetW-1:0] size_less_beat_q;
  logic        [OffsetW-1:0] start_q;
  logic                      dropped_q;

  // Assembly beat and ring position
  beat_bytes_t               assembly_q;
  logic        [  FillW-1:0] fill_q;
  logic        [OffsetW-1:0] here_q;
  logic        [OffsetW-1:0] next_q;
  addr_t                     addr_q;

  // Open burst
  logic                      open_q;
  addr_t                     burst_addr_q;
  logic        [MemLenW-1:0] burst_len_q;

  // Psot of the current tile-part
  logic        [  LaneW-1:0] psot_lane_q;
  logic                      psot_split_q;
  logic        [OffsetW-1:0] psot_first_q;
  logic        [OffsetW-1:0] psot_second_q;
  logic        [        1:0] psot_age_q;
  logic        [        2:0] patch_todo_q;
  logic                      patch_busy_q;
  logic        [        2:0] patch_todo;
  logic        [        2:0] patch_action;
  logic        [        2:0] patch_left;

  // Step
  logic                      room;
  logic                      step;
  logic        [ TotalW-1:0] total;
  beat_bytes_t               rotated;
  beat_bytes_t               merged;
  beat_bytes_t               flushed;
  logic                      full_beat;
  logic                      want_beat;
  logic                      flush;
  beat_bytes_t               beat;
  logic                      ring_full;
  logic                      drop;
  logic                      emit;
  logic                      close_after;
  logic                      close_only;
  logic                      wraps;
  logic                      end_frame;

  assign room = data_ready && burst_ready;
  assign step = item_valid && room;

  // -------------------------------------------------------------------------
  // Byte lanes

  assign total = TotalW'(fill_q) + TotalW'(item.count);
  assign full_beat = total >= TotalW'(BeatBytes);

  always_comb begin
    for (int k = 0; k < BeatBytes; k++) begin
      rotated[k] = item.data[LaneW'(LaneW'(k)-fill_q)];
      merged[k]  = LaneW'(k) < fill_q ? assembly_q[k] : rotated[k];
      flushed[k] = LaneW'(k) < fill_q ? assembly_q[k] : 8'h00;
    end
  end

  // -------------------------------------------------------------------------
  // Beat emission and the ring check

  assign end_frame = step && item.kind == ITEM_END;
  assign flush = item.kind == ITEM_END && item.wrote && fill_q != '0;
  assign want_beat = !dropped_q && step && ((item.kind == ITEM_BYTES && full_beat) || flush);
  assign beat = item.kind == ITEM_END ? flushed : merged;

  // Writing this beat would bring the write position onto the read pointer
  assign ring_full = next_q == read_pointer[channel_q];
  assign drop = want_beat && ring_full;
  assign emit = want_beat && !ring_full;

  assign wraps = next_q == '0;
  assign close_after = emit && (addr_q[7:LaneW] == '1 || wraps || item.kind == ITEM_END);

  // An open burst is closed without a beat by a drop, by a frame end with
  // nothing left to flush, and ahead of a patch burst
  always_comb begin
    patch_todo = '0;
    if (item.kind == ITEM_TILE_END && !dropped_q) begin
      patch_todo[PATCH_FIRST]  = psot_age_q != 2'd0;
      patch_todo[PATCH_SECOND] = psot_split_q && psot_age_q >= 2'd2;
      patch_todo[PATCH_CLOSE]  = open_q && patch_todo[2:1] != '0;
    end
    if (patch_busy_q) patch_todo = patch_todo_q;
    patch_action = patch_todo & (~patch_todo + 1'b1);
    patch_left   = patch_todo & ~patch_action;
  end

  assign close_only = step && open_q && !emit && (drop ||
      (item.kind == ITEM_END && !dropped_q) || patch_action[PATCH_CLOSE]);

  assign data_push = emit;
  assign data_beat = beat;

  always_comb begin
    burst = '0;
    burst.channel = channel_q;
    if (patch_action[PATCH_FIRST] || patch_action[PATCH_SECOND]) begin
      burst.patch = 1'b1;
      burst.patch_value = item.length;
      burst.len = '0;
      burst.addr = base_q + (patch_action[PATCH_FIRST] ? psot_first_q : psot_second_q);
      burst.patch_offset = patch_action[PATCH_FIRST] ? patch_offset_t'({1'b0, psot_lane_q}) :
          patch_offset_t'({1'b0, psot_lane_q}) - patch_offset_t'(BeatBytes);
    end else if (open_q) begin
      burst.addr = burst_addr_q;
      burst.len  = burst_len_q + MemLenW'(emit);
    end else begin
      burst.addr = addr_q;
    end
  end

  assign burst_push = step && (close_after || close_only ||
      patch_action[PATCH_FIRST] || patch_action[PATCH_SECOND]);

  assign item_ready = step && (item.kind != ITEM_TILE_END || patch_left == '0);

  // -------------------------------------------------------------------------
  // State

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q       <= '0;
      open_q       <= 1'b0;
      dropped_q    <= 1'b0;
      psot_age_q   <= '0;
      psot_split_q <= 1'b0;
      patch_busy_q <= 1'b0;
      patch_todo_q <= '0;
    end else if (step) begin
      unique case (item.kind)
        ITEM_BEGIN: begin
          fill_q    <= '0;
          open_q    <= 1'b0;
          dropped_q <= 1'b0;
        end
        ITEM_BYTES: begin
          if (!dropped_q) fill_q <= FillW'(total);
          if (item.sot) begin
            psot_split_q <= fill_q >= SplitFirst && fill_q < NextBeatFirst;
            psot_age_q   <= fill_q < NextBeatFirst && full_beat ? 2'd1 : 2'd0;
          end else if (emit && psot_age_q != 2'd3) begin
            psot_age_q <= psot_age_q + 2'd1;
          end
        end
        ITEM_TILE_END: begin
          patch_busy_q <= patch_left != '0;
          patch_todo_q <= patch_left;
        end
        default: begin
          fill_q <= '0;
        end
      endcase

      if (drop) dropped_q <= 1'b1;
      if (close_after || close_only) open_q <= 1'b0;
      else if (emit) open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      unique case (item.kind)
        ITEM_BEGIN: begin
          channel_q <= item.channel;
          context_q <= item.context_id;
          base_q <= item.base;
          size_less_beat_q <= item.size_less_beat;
          start_q <= item.offset;
          here_q <= item.offset;
          next_q <= item.offset == item.size_less_beat ? '0 : item.offset + OffsetW'(BeatBytes);
          addr_q <= item.base + item.offset;
        end
        ITEM_BYTES: begin
          if (!dropped_q) assembly_q <= full_beat ? rotated : merged;
          if (item.sot) begin
            psot_lane_q   <= LaneW'(fill_q + FillW'(PsotByte));
            psot_first_q  <= fill_q >= NextBeatFirst ? next_q : here_q;
            psot_second_q <= fill_q >= SplitFirst ? next_q : here_q;
          end
        end
        ITEM_TILE_END: begin
          // Psot bytes whose beat is still assembling
          if (!dropped_q && !patch_busy_q) begin
            if (psot_age_q == '0) begin
              assembly_q <=
                  patch_beat(assembly_q, item.length, patch_offset_t'({1'b0, psot_lane_q}));
            end else if (psot_split_q && psot_age_q == 2'd1) begin
              assembly_q <= patch_beat(
                  assembly_q,
                  item.length,
                  patch_offset_t'({1'b0, psot_lane_q}) - patch_offset_t'(BeatBytes)
              );
            end
          end
        end
        default: begin
        end
      endcase

      if (emit) begin
        here_q <= next_q;
        next_q <= next_q == size_less_beat_q ? '0 : next_q + OffsetW'(BeatBytes);
        addr_q <= wraps ? base_q : addr_q + addr_t'(BeatBytes);
        if (open_q) begin
          burst_len_q <= burst_len_q + 1'b1;
        end else begin
          burst_addr_q <= addr_q;
          burst_len_q  <= '0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reports

  always_comb begin
    record                = '0;
    record.channel        = channel_q;
    record.context_id     = context_q;
    record.tag            = item.tag;
    record.length         = item.length;
    record.status         = item.status;
    record.coder_overflow = item.coder_overflow;
    record.clip           = item.clip;
    record.dropped        = item.wrote && (dropped_q || drop);
    if (item.wrote) begin
      record.offset         = start_q;
      record.commit_pointer = emit ? next_q : here_q;
    end else begin
      record.channel        = item.channel;
      record.context_id     = item.context_id;
      record.offset         = item.offset;
      record.commit_pointer = item.offset;
    end
  end

  assign record_valid = end_frame;

  assign drop_valid = drop;
  assign drop_frame = '{channel: channel_q, context_id: context_q};

  // The tile is reported once, at the end of its last tile-part
  assign tile_valid = step && item.kind == ITEM_TILE_END && !patch_busy_q && !item.part_end;
  assign tile_done = '{channel: channel_q, context_id: context_q, tile_index: item.tile_index};

endmodule
