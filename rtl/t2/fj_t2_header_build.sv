// Packet header builder. It takes the header path's meta entries in order
// with their record beats. The scan entries of a packet fill the tag trees and
// collect the layers in which the precinct sends passes. The code entries then
// emit each block's inclusion, zero bit planes at first inclusion, pass-count
// codeword, Lblock increment and lengths as bit runs for the packer. Items
// between packets become header entries of their own.
module fj_t2_header_build
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // work and record beats
    input  logic                         meta_valid,
    output logic                         meta_ready,
    input  meta_t                        meta,
    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  logic          [AxiDataW-1:0] beat_data,
    // header entries out
    output logic                         header_valid,
    input  logic                         header_ready,
    output header_entry_t                header
);

  typedef enum logic [3:0] {
    B_IDLE      = 4'd0,
    B_CONTROL   = 4'd1,
    B_SETUP     = 4'd2,
    B_SCAN_BEAT = 4'd3,
    B_SCAN_WALK = 4'd4,
    B_ANY       = 4'd5,
    B_CODE_BEAT = 4'd6,
    B_INCLUSION = 4'd7,
    B_ZERO      = 4'd8,
    B_PASSES    = 4'd9,
    B_CODEWORD  = 4'd10,
    B_LBLOCK    = 4'd11,
    B_LENGTHS   = 4'd12,
    B_FLUSH     = 4'd13,
    B_EMPTY     = 4'd14
  } build_state_e;

  localparam int unsigned RunW = BitCountW + BitChunkW + 1;
  localparam int unsigned RunFifoDepth = 4;

  build_state_e                                                 state_q;
  // Blocks and packets use different fields of the meta entry
  // verilator lint_off UNUSEDSIGNAL
  meta_t                                                        meta_q;
  meta_t                                                        packet_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                         meta_take;
  logic           [              TreeLevelW:0]                  level_q;
  logic           [             MaxLayers-1:0]                  send_mask_q;
  logic                                                         any_q;
  logic           [            InclusionW-1:0]                  sent_through_q;
  logic           [            InclusionW-1:0]                  first_layer;
  logic           [                 PassW-1:0]                  cumulative_now;
  logic           [                 PassW-1:0]                  cumulative_before;
  logic           [             MaxLayers-1:0]                  block_mask;
  logic           [                PlaneW-1:0]                  zero_planes;
  logic           [            InclusionW-1:0]                  first_layer_q;
  logic           [                 PassW-1:0]                  before_q;
  logic           [                 PassW-1:0]                  now_q;
  logic           [                PlaneW-1:0]                  zero_planes_q;
  logic           [                 PassW-1:0]                  new_passes;
  logic                                                         included_before;
  logic           [                 PassW-1:0]                  pass_beats_left_q;
  logic           [                 PassW-1:0]                  pass_index_q;
  logic           [           LengthBitsW-1:0]                  lblock_before_q;
  logic           [           LengthBitsW-1:0]                  needed_q;
  logic           [           LengthBitsW-1:0]                  lblock;
  logic           [           LengthBitsW-1:0]                  lblock_before_next;
  logic           [           LengthBitsW-1:0]                  needed_next;
  logic           [                       1:0]                  pass_new;
  logic           [                       1:0][      PassW-1:0] pass_slot;
  logic           [                       1:0][PassLengthW-1:0] pass_length;
  logic           [           LengthBitsW-1:0]                  increment;
  logic           [           LengthBitsW-1:0]                  lblock_new_q;
  logic           [             MaxPasses-1:0][PassLengthW-1:0] lengths_q;
  logic           [                 PassW-1:0]                  length_index_q;
  logic           [             MaxLayers-1:0]                  lower_mask;

  // Tag trees
  logic                                                         setup_start;
  logic                                                         setup_done;
  logic           [              NumBands-1:0][            3:0] band_levels;
  logic                                                         op_valid;
  logic                                                         op_scan;
  logic                                                         op_zero;
  logic                                                         op_first;
  logic           [            TreeLevelW-1:0]                  op_level;
  logic           [                  PlaneW:0]                  op_threshold;
  logic                                                         bits_valid;
  logic           [             BitCountW-1:0]                  bits_count;
  logic                                                         bits_value;
  logic           [                       3:0]                  walk_levels;

  // Runs
  logic                                                         run_push;
  logic           [             BitCountW-1:0]                  run_count;
  logic           [             BitChunkW-1:0]                  run_value;
  logic                                                         run_flush;
  logic                                                         own_run_valid;
  logic                                                         own_run_taken;
  logic                                                         run_in_ready;
  logic                                                         run_out_valid;
  logic                                                         run_out_ready;
  logic           [                  RunW-1:0]                  run_out;
  logic           [$clog2(RunFifoDepth+1)-1:0]                  run_fill;
  logic                                                         run_fifo_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                                                         run_fifo_full;
  logic                                                         run_fifo_almost_full;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                         op_room;

  // Packer
  logic                                                         entry_valid;
  logic                                                         entry_ready;
  logic           [             BeatBytes-1:0][            7:0] entry_data;
  logic           [           ChunkCountW-1:0]                  entry_count;
  logic                                                         entry_end;
  logic                                                         packer_idle;
  logic                                                         control_push;

  // Record beat 0 of the current block
  // verilator lint_off UNUSEDSIGNAL
  record_header_t                                               record;
  // verilator lint_on UNUSEDSIGNAL
  logic           [                      31:0]                  layer_word;

  assign record = record_header_t'(beat_data[31:0]);
  assign layer_word = beat_data[63:32];

  // Layers of the block: cumulative passes are the layer counts cut at the kept count,
  // and the kept count after the last layer
  always_comb begin
    first_layer = InclusionW'(meta_q.last_layer) + 1'b1;
    block_mask  = '0;
    for (int l = MaxLayers - 1; l >= 0; l--) begin
      logic [PassW-1:0] count;
      logic [PassW-1:0] previous;
      count = layer_cumulative(layer_word, LayerW'(l), meta_q.last_layer, meta_q.kept);
      previous = l == 0 ? '0 :
          layer_cumulative(layer_word, LayerW'(l - 1), meta_q.last_layer, meta_q.kept);
      if (LayerW'(l) <= meta_q.last_layer && count > previous) begin
        block_mask[l] = 1'b1;
        first_layer   = InclusionW'(l);
      end
    end
    cumulative_now = layer_cumulative(layer_word, meta_q.layer, meta_q.last_layer, meta_q.kept);
    cumulative_before = meta_q.layer == '0 ? '0 :
        layer_cumulative(layer_word, meta_q.layer - 1'b1, meta_q.last_layer, meta_q.kept);
    zero_planes = record.zero_planes;
  end

  assign new_passes = now_q - before_q;
  assign included_before = first_layer_q < InclusionW'(packet_q.layer);
  assign walk_levels = band_levels[band_index(meta_q.band)];

  // Last layer before this one in which the precinct sent passes, plus one
  always_comb begin
    lower_mask = '0;
    for (int l = 0; l < MaxLayers; l++) lower_mask[l] = LayerW'(l) < packet_q.layer;
  end

  // Control
  assign meta_take = meta_valid && meta_ready;
  assign meta_ready = rst_n && state_q == B_IDLE;
  assign op_room = run_fill < 3'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= B_IDLE;
    end else begin
      case (state_q)
        B_IDLE: begin
          if (meta_take) begin
            case (meta.kind)
              META_CONTROL, META_SKIP: state_q <= B_CONTROL;
              META_PACKET:             state_q <= B_SETUP;
              META_SCAN:               state_q <= B_SCAN_BEAT;
              default:                 state_q <= B_CODE_BEAT;
            endcase
          end
        end
        B_CONTROL: if (control_push && header_ready) state_q <= B_IDLE;
        B_SETUP: if (setup_done) state_q <= packet_q.empty ? B_EMPTY : B_IDLE;
        B_EMPTY: if (own_run_taken) state_q <= B_IDLE;
        B_SCAN_BEAT: if (beat_valid) state_q <= B_SCAN_WALK;
        B_SCAN_WALK: begin
          if (level_q == '0) state_q <= meta_q.last ? B_ANY : B_IDLE;
        end
        B_ANY: if (own_run_taken) state_q <= B_IDLE;
        B_CODE_BEAT: begin
          if (beat_valid) begin
            if (!any_q) begin
              state_q <= B_PASSES;
            end else begin
              state_q <= B_INCLUSION;
            end
          end
        end
        B_INCLUSION: begin
          if (included_before) begin
            if (own_run_taken) state_q <= B_PASSES;
          end else if (op_valid && level_q == '0) begin
            state_q <= (new_passes != '0) ? B_ZERO : B_PASSES;
          end
        end
        B_ZERO: if (op_valid && level_q == '0) state_q <= B_PASSES;
        B_PASSES: begin
          if (pass_beats_left_q == '0) begin
            if (!any_q) begin
              state_q <= B_IDLE;
            end else if (new_passes != '0) begin
              state_q <= B_CODEWORD;
            end else begin
              state_q <= meta_q.last ? B_FLUSH : B_IDLE;
            end
          end
        end
        B_CODEWORD: if (own_run_taken) state_q <= B_LBLOCK;
        B_LBLOCK: if (own_run_taken) state_q <= B_LENGTHS;
        B_LENGTHS: begin
          if (own_run_taken && length_index_q == new_passes - 1'b1) begin
            state_q <= meta_q.last ? B_FLUSH : B_IDLE;
          end
        end
        B_FLUSH: if (own_run_taken) state_q <= B_IDLE;
        default: state_q <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (meta_take) begin
      meta_q <= meta;
      if (meta.kind == META_PACKET || meta.kind == META_SKIP || meta.kind == META_CONTROL) begin
        packet_q <= meta;
      end
    end
  end

  // Per-packet layer summary
  always_ff @(posedge clk) begin
    if (meta_take && meta.kind == META_PACKET) begin
      send_mask_q <= '0;
    end else if (state_q == B_SCAN_BEAT && beat_valid) begin
      send_mask_q <= send_mask_q | block_mask;
    end
    if (state_q == B_ANY) begin
      any_q <= send_mask_q[packet_q.layer];
      sent_through_q <= '0;
      for (int l = 0; l < MaxLayers; l++) begin
        if (send_mask_q[l] && lower_mask[l]) sent_through_q <= InclusionW'(l + 1);
      end
    end
  end

  // Block values
  always_ff @(posedge clk) begin
    if ((state_q == B_SCAN_BEAT || state_q == B_CODE_BEAT) && beat_valid) begin
      first_layer_q <= first_layer;
      before_q      <= cumulative_before;
      now_q         <= cumulative_now;
      zero_planes_q <= zero_planes;
    end
  end

  // Tree walks, root first
  always_ff @(posedge clk) begin
    if ((state_q == B_SCAN_BEAT && beat_valid) || (state_q == B_CODE_BEAT && beat_valid)) begin
      level_q <= (TreeLevelW + 1)'(walk_levels - 1'b1);
    end else if (op_valid) begin
      level_q <= level_q == '0 ? (TreeLevelW + 1)'(walk_levels - 1'b1) : level_q - 1'b1;
    end
  end

  always_comb begin
    op_valid = 1'b0;
    op_scan = 1'b0;
    op_zero = 1'b0;
    op_threshold = '0;
    case (state_q)
      B_SCAN_WALK: begin
        op_valid = 1'b1;
        op_scan  = 1'b1;
      end
      B_INCLUSION: begin
        op_valid = !included_before && op_room;
        op_threshold = (PlaneW + 1)'(packet_q.layer) + 1'b1;
      end
      B_ZERO: begin
        op_valid = op_room;
        op_zero = 1'b1;
        op_threshold = (PlaneW + 1)'(zero_planes_q) + 1'b1;
      end
      default: ;
    endcase
  end

  assign op_first = level_q == (TreeLevelW + 1)'(walk_levels - 1'b1);
  assign op_level = TreeLevelW'(level_q);
  assign setup_start = meta_take && meta.kind == META_PACKET;

  fj_t2_tagtree u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup_start    (setup_start),
      .setup_columns  (meta.columns),
      .setup_rows     (meta.rows),
      .setup_done     (setup_done),
      .band_levels    (band_levels),
      .op_valid       (op_valid),
      .op_scan        (op_scan),
      .op_zero_tree   (op_zero),
      .op_walk_first  (op_first),
      .op_band        (meta_q.band),
      .op_level       (op_level),
      .op_x           (meta_q.x),
      .op_y           (meta_q.y),
      .op_inclusion   (first_layer_q),
      .op_zero_planes (zero_planes_q),
      .op_threshold   (op_threshold),
      .op_layer       (packet_q.layer),
      .op_sent_through(sent_through_q),
      .bits_valid     (bits_valid),
      .bits_count     (bits_count),
      .bits_value     (bits_value)
  );

  // Pass entries: lengths before this layer set Lblock, the new ones are kept
  always_ff @(posedge clk) begin
    if (state_q == B_CODE_BEAT && beat_valid) begin
      pass_beats_left_q <= meta_q.kept == '0 ? '0 : ((meta_q.kept - 1'b1) >> 1) + 1'b1;
      pass_index_q      <= '0;
      lblock_before_q   <= LengthBitsW'(LblockStart);
      needed_q          <= '0;
    end else if (state_q == B_PASSES && beat_valid && pass_beats_left_q != '0) begin
      pass_beats_left_q <= pass_beats_left_q - 1'b1;
      pass_index_q      <= pass_index_q + PassW'(2);
      lblock_before_q   <= lblock_before_next;
      needed_q          <= needed_next;
      for (int half = 0; half < 2; half++) begin
        if (pass_new[half]) lengths_q[pass_index(pass_slot[half])] <= pass_length[half];
      end
    end
  end

  // Both entries of a beat: lengths before this layer set Lblock, the new ones need their bits
  always_comb begin
    lblock_before_next = lblock_before_q;
    needed_next = needed_q;
    for (int half = 0; half < 2; half++) begin
      logic [PassW-1:0] index;
      logic [LengthBitsW-1:0] bits;
      index = pass_index_q + PassW'(half);
      pass_length[half] = beat_data[64*half+:PassLengthW];
      pass_slot[half] = index - before_q;
      bits = length_bits(pass_length[half]);
      pass_new[half] = index < now_q && index >= before_q;
      if (index < before_q && bits > lblock_before_next) lblock_before_next = bits;
      if (pass_new[half] && bits > needed_next) needed_next = bits;
    end
  end

  assign beat_ready = rst_n && (state_q == B_SCAN_BEAT || state_q == B_CODE_BEAT ||
                                (state_q == B_PASSES && pass_beats_left_q != '0));

  assign lblock = lblock_before_q;
  assign increment = needed_q > lblock ? needed_q - lblock : '0;

  always_ff @(posedge clk) begin
    if (state_q == B_LBLOCK) lblock_new_q <= lblock + increment;
    if (state_q == B_LBLOCK) begin
      length_index_q <= '0;
    end else if (state_q == B_LENGTHS && own_run_taken) begin
      length_index_q <= length_index_q + 1'b1;
    end
  end

  // Own runs
  always_comb begin
    own_run_valid = 1'b0;
    run_count = '0;
    run_value = '0;
    run_flush = 1'b0;
    case (state_q)
      B_EMPTY: begin
        own_run_valid = 1'b1;
        run_count = BitCountW'(1);
        run_flush = 1'b1;
      end
      B_ANY: begin
        own_run_valid = 1'b1;
        run_count = BitCountW'(1);
        run_value = BitChunkW'(send_mask_q[packet_q.layer]);
        run_flush = !send_mask_q[packet_q.layer];
      end
      B_INCLUSION: begin
        own_run_valid = included_before;
        run_count = BitCountW'(1);
        run_value = BitChunkW'(new_passes != '0);
      end
      B_CODEWORD: begin
        own_run_valid = 1'b1;
        if (new_passes == PassW'(1)) begin
          run_count = BitCountW'(1);
        end else if (new_passes == PassW'(2)) begin
          run_count = BitCountW'(2);
          run_value = BitChunkW'(2'b10);
        end else if (new_passes <= PassW'(5)) begin
          run_count = BitCountW'(4);
          run_value = BitChunkW'({2'b11, 2'(new_passes - 3'd3)});
        end else if (new_passes <= PassW'(36)) begin
          run_count = BitCountW'(9);
          run_value = BitChunkW'({4'b1111, 5'(new_passes - 6'd6)});
        end else begin
          run_count = BitCountW'(16);
          run_value = BitChunkW'({9'h1FF, 7'(new_passes - 6'd37)});
        end
      end
      B_LBLOCK: begin
        own_run_valid = 1'b1;
        run_count = BitCountW'(increment) + 1'b1;
        run_value = ((BitChunkW'(1) << increment) - 1'b1) << 1;
      end
      B_LENGTHS: begin
        own_run_valid = 1'b1;
        run_count = BitCountW'(lblock_new_q);
        run_value = BitChunkW'(lengths_q[pass_index(length_index_q)]);
      end
      B_FLUSH: begin
        own_run_valid = 1'b1;
        run_flush = 1'b1;
      end
      default: ;
    endcase
  end

  // Tree bits go first: a run of our own waits for the cycle after the walk
  assign own_run_taken = own_run_valid && !bits_valid && run_in_ready;
  assign run_push = (bits_valid && bits_count != '0) || own_run_taken;

  fj_fifo #(
      .WIDTH(RunW),
      .DEPTH(RunFifoDepth)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(run_push),
      .in_ready(run_in_ready),
      .in_data    (bits_valid ? {bits_count, BitChunkW'(bits_value), 1'b0} :
                                {run_count, run_value, run_flush}),
      .out_valid(run_out_valid),
      .out_ready(run_out_ready),
      .out_data(run_out),
      .count(run_fill),
      .full(run_fifo_full),
      .empty(run_fifo_empty),
      .almost_full(run_fifo_almost_full)
  );

  fj_t2_bits u_bits (
      .clk        (clk),
      .rst_n      (rst_n),
      .run_valid  (run_out_valid),
      .run_ready  (run_out_ready),
      .run_count  (run_out[RunW-1-:BitCountW]),
      .run_value  (run_out[BitChunkW:1]),
      .run_flush  (run_out[0]),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry_data (entry_data),
      .entry_count(entry_count),
      .entry_end  (entry_end),
      .idle       (packer_idle)
  );

  // Header entries: packed bytes, or an item once the packer is empty
  assign control_push = state_q == B_CONTROL && packer_idle && run_fifo_empty && !entry_valid;
  assign entry_ready  = header_ready;
  assign header_valid = entry_valid || control_push;

  always_comb begin
    header = '0;
    header.chunk.channel = packet_q.channel;
    header.chunk.context_id = packet_q.context_id;
    header.chunk.tile_index = packet_q.tile_index;
    header.chunk.status = packet_q.status;
    header.chunk.coder_overflow = packet_q.coder_overflow;
    header.chunk.clip = packet_q.clip;
    if (entry_valid) begin
      header.chunk.chunk  = CHUNK_DATA;
      header.chunk.data   = entry_data;
      header.chunk.count  = entry_count;
      header.body_follows = entry_end;
    end else begin
      header.chunk.chunk  = packet_q.kind == META_SKIP ? CHUNK_DATA : packet_q.chunk;
      header.body_follows = packet_q.kind == META_SKIP;
      // The tile-part count rides in byte 0 of TILE_START
      if (packet_q.kind == META_CONTROL && packet_q.chunk == CHUNK_TILE_START) begin
        header.chunk.data[0] = packet_q.part_count;
        header.chunk.count   = ChunkCountW'(1);
      end
    end
  end

endmodule
