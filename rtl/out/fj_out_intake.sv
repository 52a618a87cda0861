// Chunk intake of the output stage. A frame start reads the frame context,
// and the chunks then become byte items for the packer: the main header with
// the first tile-part, SOT and SOD, the packet bytes, the tile-part length at
// each tile-part end, and EOC. A PART_START closes the tile-part before it
// and opens the next one, so it gives two items. The header waits until the channel's previous frame
// has retired, so the write pointer it starts from is final. A frame that ends
// without a tile-part writes nothing.
module fj_out_intake
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chunks
    input  logic       chunk_valid,
    output logic       chunk_ready,
    input  out_chunk_t chunk,

    // Frame context
    fj_ctx_rd_if.reader ctx_rd,

    // Ring state
    input logic [NumChannels-1:0][OffsetW-1:0] write_pointer,
    input logic [NumChannels-1:0]              retire,

    // Items
    output logic  item_valid,
    input  logic  item_ready,
    output item_t item
);

  localparam logic [ReadIndexW-1:0] LastRead = ReadIndexW'(ContextReads - 1);
  localparam logic [StepW-1:0] LastStep = StepW'(HeaderSteps - 1);

  // Header steps
  localparam logic [StepW-1:0] StepSizeFirst = 4'd0;
  localparam logic [StepW-1:0] StepSizeOffsets = 4'd1;
  localparam logic [StepW-1:0] StepSizeComponents = 4'd2;
  localparam logic [StepW-1:0] StepSizeLast = 4'd3;
  localparam logic [StepW-1:0] StepCod = 4'd4;
  localparam logic [StepW-1:0] StepPrecincts = 4'd5;
  localparam logic [StepW-1:0] StepQcd = 4'd6;
  localparam logic [StepW-1:0] StepQuantLow = 4'd7;

  // Read positions of the words after QUANT
  localparam int unsigned ReadQstep0 = 8;
  localparam int unsigned ReadRingBase = 16;
  localparam int unsigned ReadRingSize = 17;

  // Frame state
  channel_t                                channel_q;
  context_t                                context_q;
  logic                                    header_active_q;
  logic                                    header_done_q;
  logic                                    eoc_sent_q;
  logic            [       StepW-1:0]      step_q;
  logic            [            31:0]      tile_bytes_q;
  logic            [             7:0]      part_index_q;
  logic            [             7:0]      part_count_q;
  logic                                    part_closed_q;
  logic                                    close_part;
  logic            [            31:0]      frame_bytes_q;
  logic            [ NumChannels-1:0]      busy_q;

  // Context reads
  logic                                    reading_q;
  logic            [  ReadIndexW-1:0]      request_index_q;
  logic            [  ReadIndexW-1:0]      response_index_q;
  logic                                    context_done_q;
  logic            [ContextWordW-1:0]      request_word;
  logic            [ContextWordW-1:0]      response_word;
  // Only the header fields, the ring and the tag are read here
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                         geometry_q;
  frame_coding_t                           coding_q;
  // verilator lint_on UNUSEDSIGNAL

  // Item register
  logic                                    item_valid_q;
  item_t                                   item_q;
  logic                                    item_free;
  logic                                    emit;
  logic                                    take;
  logic                                    frame_start;
  logic                                    begin_header;
  logic                                    header_step;
  logic                                    add_tile;
  logic                                    start_tile;
  logic                                    send_eoc;
  logic                                    frame_end;
  item_t                                   next_item;

  // Header fields
  logic            [             1:0]      format;
  logic            [             3:0]      depth;
  logic                                    colour_transform;
  logic                                    reversible_colour;
  logic                                    reversible;
  logic            [      LevelW-1:0]      levels;
  logic            [             2:0]      guard;
  logic                                    three_components;
  logic            [            31:0]      xsiz;
  logic            [            31:0]      ysiz;
  logic            [             7:0]      component_size;
  logic            [             7:0]      chroma_xr;
  logic            [             7:0]      block_exponent;
  logic            [             7:0]      layers;
  logic            [             7:0]      order;
  logic                                    precincts_coded;
  logic            [             4:0]      subbands;
  logic            [             5:0]      quant_bytes;
  logic            [            31:0][7:0] quant;
  beat_bytes_t                             segment;
  logic            [ ChunkCountW-1:0]      segment_count;

  // -------------------------------------------------------------------------
  // Context reads, FORMAT to QUANT, QSTEP0 to QSTEP7, ring base and size, TAG

  function automatic logic [ContextWordW-1:0] read_word(input logic [ReadIndexW-1:0] index);
    if (index < ReadIndexW'(ReadQstep0)) begin
      read_word = ContextWordW'(index);
    end else if (index < ReadIndexW'(ReadRingBase)) begin
      read_word = FcQstep0 + ContextWordW'(index - ReadIndexW'(ReadQstep0));
    end else if (index == ReadIndexW'(ReadRingBase)) begin
      read_word = FcOutRingBase;
    end else if (index == ReadIndexW'(ReadRingSize)) begin
      read_word = FcOutRingSize;
    end else begin
      read_word = FcTag;
    end
  endfunction

  assign request_word  = read_word(request_index_q);
  assign response_word = read_word(response_index_q);

  assign ctx_rd.req_valid   = reading_q;
  assign ctx_rd.req_channel = channel_q;
  assign ctx_rd.req_context = context_q;
  assign ctx_rd.req_word    = request_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q        <= 1'b0;
      request_index_q  <= '0;
      response_index_q <= '0;
      context_done_q   <= 1'b0;
    end else begin
      if (frame_start) begin
        reading_q        <= 1'b1;
        request_index_q  <= '0;
        response_index_q <= '0;
        context_done_q   <= 1'b0;
      end else begin
        if (ctx_rd.req_valid && ctx_rd.req_ready) begin
          request_index_q <= request_index_q + 1'b1;
          if (request_index_q == LastRead) reading_q <= 1'b0;
        end
        if (ctx_rd.rsp_valid) begin
          response_index_q <= response_index_q + 1'b1;
          if (response_index_q == LastRead) context_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_rd.rsp_valid) begin
      geometry_q <= geometry_load(geometry_q, response_word, ctx_rd.rsp_data);
      coding_q   <= coding_load(coding_q, response_word, ctx_rd.rsp_data);
    end
  end

  // -------------------------------------------------------------------------
  // Header fields

  assign format = geometry_q.format;
  assign depth = geometry_q.depth;
  assign colour_transform = geometry_q.mct != MCT_NONE;
  assign reversible_colour = geometry_q.mct == MCT_RCT;
  assign reversible = geometry_q.filter == FILTER_53;
  assign guard = coding_q.guard;
  assign three_components = format != FORMAT_MONO;
  assign component_size = {4'd0, depth - 4'd1};
  assign chroma_xr = format == FORMAT_YUV422 ? 8'd2 : 8'd1;
  assign block_exponent = geometry_q.block_32 ? 8'd3 : 8'd4;
  assign layers = 8'(geometry_q.last_layer) + 8'd1;
  assign order = 8'(geometry_q.order);

  // A level count past the maximum is rejected at frame start and never gets here
  always_comb begin
    levels = geometry_q.levels;
    if (levels > LevelW'(MaxLevels)) levels = LevelW'(MaxLevels);
  end

  assign xsiz = 32'(geometry_q.image_x) + 32'(geometry_q.frame_width);
  assign ysiz = 32'(geometry_q.image_y) + 32'(geometry_q.frame_height);

  always_comb begin
    precincts_coded = 1'b0;
    for (int r = 0; r <= MaxLevels; r++) begin
      if (LevelW'(r) <= levels && geometry_q.precincts[r] != 8'hff) precincts_coded = 1'b1;
    end
  end

  assign subbands = 5'd1 + 5'(levels) + 5'(levels) + 5'(levels);
  assign quant_bytes = reversible ? 6'(subbands) : {subbands, 1'b0};

  // Exponents of the reversible path, or the step sizes, in the standard's
  // subband order. Subband s > 0 is HL, LH or HH by (s - 1) mod 3.
  always_comb begin
    quant = '0;
    for (int s = 0; s < NumSubbands; s++) begin
      logic [ 4:0] exponent;
      logic [ 1:0] gain;
      logic [15:0] step;
      gain = s == 0 ? 2'd0 : ((s - 1) % 3 == 2 ? 2'd2 : 2'd1);
      exponent = 5'(depth) + 5'(gain) + 5'(reversible_colour);
      step = coding_q.steps[s];
      if (reversible) begin
        quant[s] = {exponent, 3'd0};
      end else begin
        quant[2*s]   = step[15:8];
        quant[2*s+1] = step[7:0];
      end
    end
  end

  // One header step: SOC and SIZ up to Ysiz, the offsets and nominal tile
  // size, XTOsiz to the second component, the third component, COD, the
  // precinct sizes, QCD up to Sqcd, and the quantization bytes in two parts.
  always_comb begin
    segment = '0;
    segment_count = '0;
    unique case (step_q)
      StepSizeFirst: begin
        segment[1:0]   = big16(16'hff4f);
        segment[3:2]   = big16(16'hff51);
        segment[5:4]   = big16(three_components ? 16'd47 : 16'd41);
        segment[7:6]   = big16(16'd0);
        segment[11:8]  = big32(xsiz);
        segment[15:12] = big32(ysiz);
        segment_count  = ChunkCountW'(16);
      end
      StepSizeOffsets: begin
        segment[3:0]   = big32(32'(geometry_q.image_x));
        segment[7:4]   = big32(32'(geometry_q.image_y));
        segment[11:8]  = big32(32'(geometry_q.tile_width));
        segment[15:12] = big32(32'(geometry_q.tile_height));
        segment_count  = ChunkCountW'(16);
      end
      StepSizeComponents: begin
        segment[3:0]  = big32(32'(geometry_q.tile_x));
        segment[7:4]  = big32(32'(geometry_q.tile_y));
        segment[9:8]  = big16(three_components ? 16'd3 : 16'd1);
        segment[10]   = component_size;
        segment[11]   = 8'd1;
        segment[12]   = 8'd1;
        segment[13]   = component_size;
        segment[14]   = chroma_xr;
        segment[15]   = 8'd1;
        segment_count = three_components ? ChunkCountW'(16) : ChunkCountW'(13);
      end
      StepSizeLast: begin
        segment[0] = component_size;
        segment[1] = chroma_xr;
        segment[2] = 8'd1;
        segment_count = three_components ? ChunkCountW'(3) : '0;
      end
      StepCod: begin
        segment[1:0]  = big16(16'hff52);
        segment[3:2]  = big16(precincts_coded ? 16'(levels) + 16'd13 : 16'd12);
        segment[4]    = {7'd0, precincts_coded};
        segment[5]    = order;
        segment[7:6]  = big16({8'd0, layers});
        segment[8]    = {7'd0, colour_transform};
        segment[9]    = 8'(levels);
        segment[10]   = block_exponent;
        segment[11]   = block_exponent;
        segment[12]   = 8'h0e;
        segment[13]   = {7'd0, reversible};
        segment_count = ChunkCountW'(14);
      end
      StepPrecincts: begin
        segment[MaxLevels:0] = geometry_q.precincts;
        segment_count = precincts_coded ? ChunkCountW'(levels) + 1'b1 : '0;
      end
      StepQcd: begin
        segment[1:0] = big16(16'hff5c);
        segment[3:2] = big16(16'(quant_bytes) + 16'd3);
        segment[4] = {guard, 3'd0, !reversible, 1'b0};
        segment_count = ChunkCountW'(5);
      end
      StepQuantLow: begin
        segment = quant[15:0];
        segment_count = quant_bytes > 6'd16 ? ChunkCountW'(16) : ChunkCountW'(quant_bytes);
      end
      default: begin
        segment = quant[31:16];
        segment_count = quant_bytes > 6'd16 ? ChunkCountW'(quant_bytes - 6'd16) : '0;
      end
    endcase
  end

  // -------------------------------------------------------------------------
  // Chunks to items

  assign item_free = !item_valid_q || item_ready;

  always_comb begin
    next_item            = '0;
    next_item.channel    = channel_q;
    next_item.context_id = context_q;
    next_item.kind       = ITEM_BYTES;
    emit                 = 1'b0;
    take                 = 1'b0;
    frame_start          = 1'b0;
    begin_header         = 1'b0;
    header_step          = 1'b0;
    add_tile             = 1'b0;
    start_tile           = 1'b0;
    close_part           = 1'b0;
    send_eoc             = 1'b0;
    frame_end            = 1'b0;

    if (header_active_q) begin
      header_step     = item_free;
      emit            = item_free && segment_count != '0;
      next_item.data  = segment;
      next_item.count = segment_count;
    end else if (chunk_valid) begin
      unique case (chunk.chunk)
        CHUNK_FRAME_START: begin
          frame_start = 1'b1;
          take        = 1'b1;
        end
        CHUNK_TILE_START: begin
          if (header_done_q) begin
            next_item.data[1:0] = big16(16'hff90);
            next_item.data[3:2] = big16(16'd10);
            next_item.data[5:4] = big16(chunk.tile_index);
            next_item.data[11] = chunk.data[0];
            next_item.data[13:12] = big16(16'hff93);
            next_item.count = ChunkCountW'(SotSodBytes);
            next_item.sot = 1'b1;
            emit = item_free;
            take = item_free;
            start_tile = item_free;
          end else if (context_done_q && !busy_q[channel_q]) begin
            next_item.kind = ITEM_BEGIN;
            next_item.base = {coding_q.out_ring_base[AxiAddrW-1:LaneW], LaneW'(0)};
            next_item.size_less_beat =
                {coding_q.out_ring_size[OffsetW-1:LaneW], LaneW'(0)} - OffsetW'(BeatBytes);
            next_item.offset = write_pointer[channel_q];
            emit = item_free;
            begin_header = item_free;
          end
        end
        CHUNK_PART_START: begin
          if (!part_closed_q) begin
            next_item.kind       = ITEM_TILE_END;
            next_item.part_end   = 1'b1;
            next_item.tile_index = chunk.tile_index;
            next_item.length     = tile_bytes_q;
            emit                 = item_free;
            close_part           = item_free;
          end else begin
            next_item.data[1:0] = big16(16'hff90);
            next_item.data[3:2] = big16(16'd10);
            next_item.data[5:4] = big16(chunk.tile_index);
            next_item.data[10] = part_index_q + 8'd1;
            next_item.data[11] = part_count_q;
            next_item.data[13:12] = big16(16'hff93);
            next_item.count = ChunkCountW'(SotSodBytes);
            next_item.sot = 1'b1;
            emit = item_free;
            take = item_free;
            start_tile = item_free;
          end
        end
        CHUNK_DATA: begin
          next_item.data  = chunk.data;
          next_item.count = chunk.count;
          emit            = item_free;
          take            = item_free;
          add_tile        = item_free;
        end
        CHUNK_TILE_END: begin
          next_item.kind       = ITEM_TILE_END;
          next_item.tile_index = chunk.tile_index;
          next_item.length     = tile_bytes_q;
          emit                 = item_free;
          take                 = item_free;
        end
        default: begin
          next_item.kind           = ITEM_END;
          next_item.status         = chunk.status;
          next_item.coder_overflow = chunk.coder_overflow;
          next_item.clip           = chunk.clip;
          next_item.wrote          = header_done_q;
          next_item.offset         = write_pointer[channel_q];
          next_item.length         = frame_bytes_q;
          next_item.tag            = coding_q.tag;
          if (header_done_q && !eoc_sent_q) begin
            next_item.kind      = ITEM_BYTES;
            next_item.data[1:0] = big16(16'hffd9);
            next_item.count     = ChunkCountW'(2);
            emit                = item_free;
            send_eoc            = item_free;
          end else if (header_done_q || (context_done_q && !busy_q[channel_q])) begin
            emit      = item_free;
            take      = item_free;
            frame_end = item_free;
          end
        end
      endcase
    end
  end

  assign chunk_ready = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
    end else if (item_free) begin
      item_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) item_q <= next_item;
  end

  assign item_valid = item_valid_q;
  assign item       = item_q;

  // -------------------------------------------------------------------------
  // Frame state

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_active_q <= 1'b0;
      header_done_q   <= 1'b0;
      eoc_sent_q      <= 1'b0;
      step_q          <= '0;
      busy_q          <= '0;
    end else begin
      if (frame_start) begin
        header_done_q <= 1'b0;
        eoc_sent_q    <= 1'b0;
      end
      if (begin_header) begin
        header_active_q <= 1'b1;
        step_q          <= '0;
      end
      if (header_step) begin
        step_q <= step_q + 1'b1;
        if (step_q == LastStep) begin
          header_active_q <= 1'b0;
          header_done_q   <= 1'b1;
        end
      end
      if (send_eoc) eoc_sent_q <= 1'b1;

      // A channel is busy from its frame's end item until that frame retires
      for (int c = 0; c < NumChannels; c++) begin
        if (frame_end && channel_q == channel_t'(c)) busy_q[c] <= 1'b1;
        else if (retire[c]) busy_q[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      channel_q <= chunk.channel;
      context_q <= chunk.context_id;
    end
  end

  // Tile-part of the tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_closed_q <= 1'b0;
    end else if (close_part) begin
      part_closed_q <= 1'b1;
    end else if (start_tile) begin
      part_closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_tile) begin
      if (chunk.chunk == CHUNK_TILE_START) begin
        part_index_q <= '0;
        part_count_q <= chunk.data[0];
      end else begin
        part_index_q <= part_index_q + 8'd1;
      end
    end
  end

  // Byte counts of the tile-part and the codestream
  always_ff @(posedge clk) begin
    if (frame_start) frame_bytes_q <= '0;
    else if (emit && next_item.kind == ITEM_BYTES)
      frame_bytes_q <= frame_bytes_q + 32'(next_item.count);

    if (start_tile) tile_bytes_q <= 32'(SotSodBytes);
    else if (add_tile) tile_bytes_q <= tile_bytes_q + 32'(chunk.count);
  end

endmodule
