// Header-path reads. For each packet we request the first record beat of
// every block (the scan, which fills the tag trees) and then the first beat and
// the pass entries up to the kept count (the code pass). Every request leaves a
// meta entry, so the builder knows what each returning beat belongs to.
// Requests run ahead of the builder as far as the receive buffer allows.
module fj_t2_header_issue
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // header items
    input  logic                    item_valid,
    output logic                    item_ready,
    input  item_t                   item,
    input  logic                    skip,
    // kept counts
    output logic                    keep_request,
    output logic                    keep_buffer,
    output block_t                  keep_block,
    input  logic                    keep_grant,
    input  logic   [     PassW-1:0] keep_kept,
    // record reads
    output logic                    command_valid,
    input  logic                    command_ready,
    output addr_t                   command_addr,
    output logic   [BeatCountW-1:0] command_beats,
    // builder work
    output logic                    meta_valid,
    input  logic                    meta_ready,
    output meta_t                   meta
);

  typedef enum logic [2:0] {
    I_IDLE   = 3'd0,
    I_ITEM   = 3'd1,
    I_LOOKUP = 3'd2,
    I_KEPT   = 3'd3,
    I_FIRST  = 3'd4,
    I_PASSES = 3'd5
  } issue_state_e;

  issue_state_e               state_q;
  item_t                      item_q;
  logic                       code_q;
  logic         [        1:0] band_q;
  logic         [ColumnW-1:0] x_q;
  logic         [   RowW-1:0] y_q;
  block_t                     block_q;
  logic         [  PassW-1:0] kept_q;
  logic                       band_last;
  logic                       block_last;
  logic                       packet_empty;
  logic         [        1:0] first_band;
  logic         [        1:0] next_band;
  logic                       next_band_found;
  logic                       meta_push;
  addr_t                      record_addr;

  // Bands in order, skipping empty ones
  always_comb begin
    first_band   = '0;
    packet_empty = 1'b1;
    for (int b = NumBands - 1; b >= 0; b--) begin
      if (2'(b) < item_q.band_count && item_q.bands[b].columns != '0 &&
          item_q.bands[b].rows != '0) begin
        first_band   = 2'(b);
        packet_empty = 1'b0;
      end
    end
    next_band = '0;
    next_band_found = 1'b0;
    for (int b = NumBands - 1; b >= 0; b--) begin
      if (2'(b) > band_q && 2'(b) < item_q.band_count && item_q.bands[b].columns != '0 &&
          item_q.bands[b].rows != '0) begin
        next_band = 2'(b);
        next_band_found = 1'b1;
      end
    end
  end

  assign band_last = x_q == item_q.bands[band_index(
      band_q
  )].columns - 1'b1 && y_q == RowW'(item_q.bands[band_index(
      band_q
  )].rows - 1'b1);
  assign block_last = band_last && !next_band_found;

  // Walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= I_IDLE;
      code_q  <= 1'b0;
    end else begin
      case (state_q)
        I_IDLE:   if (item_valid) state_q <= I_ITEM;
        I_ITEM: begin
          if (meta_ready) begin
            if (item_q.kind == ITEM_PACKET && !skip && !packet_empty) begin
              state_q <= I_LOOKUP;
              code_q  <= 1'b0;
            end else begin
              state_q <= I_IDLE;
            end
          end
        end
        I_LOOKUP: if (keep_grant) state_q <= I_KEPT;
        I_KEPT:   state_q <= I_FIRST;
        I_FIRST: begin
          if (command_ready && meta_ready) begin
            if (code_q && kept_q != '0) begin
              state_q <= I_PASSES;
            end else if (block_last) begin
              state_q <= code_q ? I_IDLE : I_LOOKUP;
              code_q  <= !code_q;
            end else begin
              state_q <= I_LOOKUP;
            end
          end
        end
        I_PASSES: begin
          if (command_ready) begin
            state_q <= (block_last && code_q) ? I_IDLE : I_LOOKUP;
            if (block_last) code_q <= 1'b0;
          end
        end
        default:  state_q <= I_IDLE;
      endcase
    end
  end

  assign item_ready = rst_n && state_q == I_IDLE;

  always_ff @(posedge clk) begin
    if (item_valid && item_ready) item_q <= item;
    if (state_q == I_KEPT) kept_q <= keep_kept;
  end

  // Block position and index
  always_ff @(posedge clk) begin
    if (state_q == I_ITEM || (state_q == I_FIRST && command_ready && meta_ready &&
                              block_last && !(code_q && kept_q != '0)) ||
        (state_q == I_PASSES && command_ready && block_last)) begin
      band_q  <= first_band;
      x_q     <= '0;
      y_q     <= '0;
      block_q <= item_q.bands[band_index(first_band)].first;
    end else if ((state_q == I_FIRST && command_ready && meta_ready && !(code_q && kept_q != '0)) ||
                 (state_q == I_PASSES && command_ready)) begin
      if (band_last) begin
        band_q  <= next_band;
        x_q     <= '0;
        y_q     <= '0;
        block_q <= item_q.bands[band_index(next_band)].first;
      end else if (x_q == item_q.bands[band_index(band_q)].columns - 1'b1) begin
        x_q     <= '0;
        y_q     <= y_q + 1'b1;
        block_q <= block_q + 1'b1;
      end else begin
        x_q     <= x_q + 1'b1;
        block_q <= block_q + 1'b1;
      end
    end
  end

  // Kept count
  assign keep_request = state_q == I_LOOKUP;
  assign keep_buffer = item_q.keep_buffer;
  assign keep_block = block_q;

  // Record reads: the first beat, then the pass entries up to the kept count
  assign record_addr = item_q.tile_base + AxiAddrW'({block_q, 9'd0});
  assign command_valid = (state_q == I_FIRST && meta_ready) || state_q == I_PASSES;
  assign command_addr = state_q == I_PASSES ? record_addr + AxiAddrW'(RecordPassOffset) : record_addr;
  assign command_beats = state_q == I_PASSES ?
      ((BeatCountW'(kept_q) - 1'b1) >> 1) + 1'b1 : BeatCountW'(1);

  // Meta entries
  assign meta_push = (state_q == I_ITEM) || (state_q == I_FIRST && command_ready);
  assign meta_valid = meta_push;

  always_comb begin
    meta                = '0;
    meta.chunk          = CHUNK_DATA;
    meta.channel        = item_q.channel;
    meta.context_id     = item_q.context_id;
    meta.tile_index     = item_q.tile_index;
    meta.status         = item_q.status;
    meta.coder_overflow = item_q.coder_overflow;
    meta.clip           = item_q.clip;
    meta.layer          = item_q.layer;
    meta.last_layer     = item_q.last_layer;
    meta.empty          = packet_empty;
    for (int b = 0; b < NumBands; b++) begin
      meta.columns[b] = 2'(b) < item_q.band_count ? item_q.bands[b].columns : '0;
      meta.rows[b]    = 2'(b) < item_q.band_count ? item_q.bands[b].rows : '0;
    end
    meta.band = band_q;
    meta.x    = x_q;
    meta.y    = y_q;
    meta.kept = kept_q;
    meta.last = block_last;
    meta.part_count = item_q.part_count;
    if (state_q == I_ITEM) begin
      case (item_q.kind)
        ITEM_FRAME_START: begin
          meta.kind  = META_CONTROL;
          meta.chunk = CHUNK_FRAME_START;
        end
        ITEM_TILE_START: begin
          meta.kind  = META_CONTROL;
          meta.chunk = CHUNK_TILE_START;
        end
        ITEM_TILE_END: begin
          meta.kind  = META_CONTROL;
          meta.chunk = CHUNK_TILE_END;
        end
        ITEM_PART_START: begin
          meta.kind  = META_CONTROL;
          meta.chunk = CHUNK_PART_START;
        end
        ITEM_FRAME_END: begin
          meta.kind  = META_CONTROL;
          meta.chunk = CHUNK_FRAME_END;
        end
        default: meta.kind = skip ? META_SKIP : META_PACKET;
      endcase
    end else begin
      meta.kind = code_q ? META_CODE : META_SCAN;
    end
  end

endmodule
