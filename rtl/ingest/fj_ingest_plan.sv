// Tile setup and line sequencing of the fetch. A new tile gets its
// tile-component widths and the DRAM address of its first line in each plane,
// where the row offset times the stride comes from a shift-add loop of one
// add per cycle. The tile then goes to the emitter as a descriptor, and every
// line of every component becomes one job for the request side and one entry
// in its component's line queue.
module fj_ingest_plan
  import fj_pkg::*;
  import fj_ingest_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            tile_in_valid,
    output logic                            tile_in_ready,
    input  tile_cmd_t                       tile_in_data,
    output logic                            tile_start,
    output logic        [     TileSeqW-1:0] tile_start_seq,
    input  logic                            tile_done,
    output logic                            desc_valid,
    input  logic                            desc_ready,
    output tile_desc_t                      desc_data,
    output logic                            job_valid,
    input  logic                            job_ready,
    output line_job_t                       job_data,
    output logic        [NumComponents-1:0] line_valid,
    input  logic        [NumComponents-1:0] line_ready,
    output line_entry_t                     line_data
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_GEOMETRY,
    STATE_ORIGIN,
    STATE_MULTIPLY,
    STATE_DESCRIBE,
    STATE_LINES
  } state_e;

  state_e                                        state_q;
  tile_cmd_t                                     cmd_q;
  logic      [NumComponents-1:0][TileWidthW-1:0] width_q;
  logic      [NumComponents-1:0][    CoordW-1:0] column_q;
  logic      [       CoordW-1:0]                 row_q;
  logic      [  TileHeightW-1:0]                 height_q;
  logic      [   ComponentW-1:0]                 last_component_q;
  logic                                          rct_q;
  logic                                          ict_q;
  logic      [NumComponents-1:0][  AxiAddrW-1:0] line_addr_q;
  logic      [NumComponents-1:0][  AxiAddrW-1:0] stride_shifted_q;
  logic      [NumComponents-1:0][  AxiAddrW-1:0] line_stride;
  logic      [     TileSeqW-1:0]                 seq_q;
  logic      [   TileCountW-1:0]                 in_flight_q;
  logic      [   ComponentW-1:0]                 component_q;
  logic      [  TileHeightW-1:0]                 line_q;
  logic                                          tile_start_q;

  logic                                          accept;
  logic                                          emit_line;
  logic                                          last_line;
  logic                                          last_of_line;
  // Bit 0 of a sample address is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     AxiAddrW-1:0]                 current_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      OffsetW-1:0]                 current_offset;
  logic      [   TileWidthW-1:0]                 current_width;
  logic      [   TileWidthW-1:0]                 span_end;

  // Admission
  assign tile_in_ready = rst_n && state_q == STATE_IDLE &&
      in_flight_q < TileCountW'(MaxTilesInFlight);
  assign accept = tile_in_valid && tile_in_ready;

  always_ff @(posedge clk) begin
    if (accept) cmd_q <= tile_in_data;
  end

  // Tile-component geometry
  function automatic logic [CoordW-1:0] component_coord(input logic [CoordW-1:0] coord,
                                                        input logic half);
    return half ? CoordW'(({1'b0, coord} + 1'b1) >> 1) : coord;
  endfunction

  always_ff @(posedge clk) begin
    if (state_q == STATE_GEOMETRY) begin
      for (int c = 0; c < NumComponents; c++) begin
        logic              half;
        logic [CoordW-1:0] first;
        logic [CoordW-1:0] limit;
        half  = cmd_q.cfg.format == FORMAT_YUV422 && c != 0;
        first = component_coord(cmd_q.x0, half);
        limit = component_coord(cmd_q.x1, half);
        width_q[c]  <= TileWidthW'(limit - first);
        column_q[c] <= first - component_coord(cmd_q.image_x0, half);
      end
      height_q <= TileHeightW'(cmd_q.y1 - cmd_q.y0);
      rct_q <= cmd_q.cfg.format == FORMAT_YUV444 && cmd_q.cfg.mct == MCT_RCT;
      ict_q <= cmd_q.cfg.format == FORMAT_YUV444 && cmd_q.cfg.mct == MCT_ICT;
    end
  end

  // Chroma of a 4:2:2 tile one luma column wide at an odd x0 has no samples
  always_ff @(posedge clk) begin
    if (state_q == STATE_ORIGIN) begin
      last_component_q <= (cmd_q.cfg.format == FORMAT_MONO || width_q[1] == '0) ?
          ComponentW'(0) : ComponentW'(NumComponents - 1);
    end
  end

  // Bit 0 of a stride is ignored. It is cleared ahead of the adds, where a
  // carry out of it would shift every later line.
  for (genvar c = 0; c < NumComponents; c++) begin : g_line_stride
    assign line_stride[c] = AxiAddrW'({cmd_q.plane_stride[c][StrideW-1:1], 1'b0});
  end

  // First line address, then one stride per line
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumComponents; c++) begin
      if (state_q == STATE_ORIGIN) begin
        line_addr_q[c] <= cmd_q.plane_addr[c] + AxiAddrW'({column_q[c], 1'b0});
        stride_shifted_q[c] <= line_stride[c];
      end else if (state_q == STATE_MULTIPLY) begin
        if (row_q[0]) line_addr_q[c] <= line_addr_q[c] + stride_shifted_q[c];
        stride_shifted_q[c] <= stride_shifted_q[c] << 1;
      end else if (emit_line && component_q == ComponentW'(c)) begin
        line_addr_q[c] <= line_addr_q[c] + line_stride[c];
      end
    end
    if (state_q == STATE_GEOMETRY) row_q <= cmd_q.y0 - cmd_q.image_y0;
    else if (state_q == STATE_MULTIPLY) row_q <= row_q >> 1;
  end

  // Line jobs
  assign current_addr = line_addr_q[component_slot(component_q)];
  assign current_offset = current_addr[BeatShift-1:1];
  assign current_width = width_q[component_slot(component_q)];
  assign span_end = TileWidthW'(current_offset) + current_width - 1'b1;
  assign last_of_line = component_q == last_component_q;
  assign last_line = line_q == height_q - 1'b1;

  assign job_valid = state_q == STATE_LINES && line_ready[component_slot(component_q)];
  assign job_data = '{
          component: component_q,
          beat_addr: current_addr[AxiAddrW-1:BeatShift],
          words: LineWordsW'(span_end >> OffsetW) + 1'b1,
          frame: '{channel: cmd_q.channel, context_id: cmd_q.context_id},
          seq: seq_q
      };

  for (genvar c = 0; c < NumComponents; c++) begin : g_line_valid
    assign line_valid[c] = state_q == STATE_LINES && job_ready && component_q == ComponentW'(c);
  end
  assign line_data = '{offset: current_offset, words: job_data.words, shared: rct_q || ict_q};

  assign emit_line = job_valid && job_ready;

  // Descriptor
  assign desc_valid = state_q == STATE_DESCRIBE;
  assign desc_data = '{
          cmd: cmd_q,
          width: width_q,
          height: height_q,
          last_component: last_component_q,
          rct: rct_q,
          ict: ict_q
      };

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= STATE_IDLE;
      seq_q        <= '0;
      component_q  <= '0;
      line_q       <= '0;
      tile_start_q <= 1'b0;
    end else begin
      tile_start_q <= accept;
      case (state_q)
        STATE_IDLE:     if (accept) state_q <= STATE_GEOMETRY;
        STATE_GEOMETRY: state_q <= STATE_ORIGIN;
        STATE_ORIGIN:   state_q <= STATE_MULTIPLY;
        STATE_MULTIPLY: if (row_q == '0) state_q <= STATE_DESCRIBE;
        STATE_DESCRIBE: begin
          if (desc_ready) begin
            state_q     <= STATE_LINES;
            component_q <= '0;
            line_q      <= '0;
          end
        end
        STATE_LINES: begin
          if (emit_line) begin
            if (last_of_line) begin
              component_q <= '0;
              line_q      <= line_q + 1'b1;
              if (last_line) begin
                state_q <= STATE_IDLE;
                seq_q   <= seq_q + 1'b1;
              end
            end else begin
              component_q <= component_q + 1'b1;
            end
          end
        end
        default:        state_q <= STATE_IDLE;
      endcase
    end
  end

  // Tiles between admission and the end of their emission
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight_q <= '0;
    else if (accept && !tile_done) in_flight_q <= in_flight_q + 1'b1;
    else if (tile_done && !accept) in_flight_q <= in_flight_q - 1'b1;
  end

  assign tile_start     = tile_start_q;
  assign tile_start_seq = seq_q;

endmodule
