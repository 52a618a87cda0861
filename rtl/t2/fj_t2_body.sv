// Body-path records. For each packet we look up every block's kept count and
// read the records of blocks with kept passes: the first beat, the job
// addresses and the pass entries. The passes this layer adds are turned into
// runs of coded bytes, one per job they fall in, because a job's passes lie
// back to back from its coded-area address. Each packet ends with a marker.
module fj_t2_body
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // body items
    input  logic                      item_valid,
    output logic                      item_ready,
    input  item_t                     item,
    input  logic                      skip,
    output logic                      tile_done,
    output logic                      tile_done_buffer,
    // kept counts
    output logic                      keep_request,
    output logic                      keep_buffer,
    output block_t                    keep_block,
    input  logic                      keep_grant,
    input  logic     [     PassW-1:0] keep_kept,
    // record reads
    output logic                      command_valid,
    input  logic                      command_ready,
    output addr_t                     command_addr,
    output logic     [BeatCountW-1:0] command_beats,
    input  logic                      beat_valid,
    output logic                      beat_ready,
    input  logic     [  AxiDataW-1:0] beat_data,
    // byte runs
    output logic                      segment_valid,
    input  logic                      segment_ready,
    output segment_t                  segment
);

  localparam int unsigned MetaDepth = 32;
  localparam int unsigned JobBeats = 4;

  typedef enum logic [2:0] {
    I_IDLE   = 3'd0,
    I_COUNT  = 3'd1,
    I_LOOKUP = 3'd2,
    I_KEPT   = 3'd3,
    I_SEND   = 3'd4,
    I_END    = 3'd5
  } issue_state_e;

  typedef enum logic [2:0] {
    R_IDLE  = 3'd0,
    R_FIRST = 3'd1,
    R_JOBS  = 3'd2,
    R_PASS  = 3'd3,
    R_CLOSE = 3'd4,
    R_END   = 3'd5
  } record_state_e;

  // Issue
  issue_state_e                issue_q;
  // The body path takes the layer, tile base and block grids of an item
  // verilator lint_off UNUSEDSIGNAL
  item_t                       item_q;
  // verilator lint_on UNUSEDSIGNAL
  block_t                      block_q;
  logic         [TileBlockW:0] left_q;
  logic         [   PassW-1:0] kept_q;
  logic                        meta_in_valid;
  logic                        meta_in_ready;
  body_meta_t                  meta_in;
  logic         [TileBlockW:0] band_blocks     [NumBands];
  logic         [         1:0] band_q;
  logic         [         1:0] first_band;
  logic         [         1:0] next_band;
  logic                        next_band_found;
  logic                        packet_empty;

  // Bands in order, skipping empty ones
  always_comb begin
    for (int b = 0; b < NumBands; b++) begin
      band_blocks[b] = 2'(b) < item_q.band_count ?
          (TileBlockW + 1)'(item_q.bands[b].columns * item_q.bands[b].rows) : '0;
    end
    first_band = '0;
    packet_empty = 1'b1;
    next_band = '0;
    next_band_found = 1'b0;
    for (int b = NumBands - 1; b >= 0; b--) begin
      if (band_blocks[b] != '0) begin
        first_band   = 2'(b);
        packet_empty = 1'b0;
        if (2'(b) > band_q) begin
          next_band       = 2'(b);
          next_band_found = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= I_IDLE;
    end else begin
      case (issue_q)
        I_IDLE: begin
          if (item_valid) begin
            issue_q <= (item.kind == ITEM_PACKET) ? I_COUNT : I_IDLE;
          end
        end
        I_COUNT: issue_q <= (skip || packet_empty) ? I_END : I_LOOKUP;
        I_LOOKUP: if (keep_grant) issue_q <= I_KEPT;
        I_KEPT: issue_q <= I_SEND;
        I_SEND: begin
          if (kept_q == '0 || (command_ready && meta_in_ready)) begin
            issue_q <= (left_q == (TileBlockW + 1)'(1) && !next_band_found) ? I_END : I_LOOKUP;
          end
        end
        I_END: if (meta_in_ready) issue_q <= I_IDLE;
        default: issue_q <= I_IDLE;
      endcase
    end
  end

  assign item_ready = rst_n && issue_q == I_IDLE;
  assign tile_done = item_valid && item_ready && item.kind == ITEM_TILE_END;
  assign tile_done_buffer = item.keep_buffer;

  always_ff @(posedge clk) begin
    if (item_valid && item_ready) item_q <= item;
    if (issue_q == I_COUNT) begin
      band_q  <= first_band;
      block_q <= item_q.bands[band_index(first_band)].first;
      left_q  <= band_blocks[band_index(first_band)];
    end else if (issue_q == I_SEND && (kept_q == '0 || (command_ready && meta_in_ready))) begin
      if (left_q == (TileBlockW + 1)'(1)) begin
        band_q  <= next_band;
        block_q <= item_q.bands[band_index(next_band)].first;
        left_q  <= band_blocks[band_index(next_band)];
      end else begin
        block_q <= block_q + 1'b1;
        left_q  <= left_q - 1'b1;
      end
    end
    if (issue_q == I_KEPT) kept_q <= keep_kept;
  end

  assign keep_request = issue_q == I_LOOKUP;
  assign keep_buffer = item_q.keep_buffer;
  assign keep_block = block_q;

  assign command_valid = issue_q == I_SEND && kept_q != '0 && meta_in_ready;
  assign command_addr = item_q.tile_base + AxiAddrW'({block_q, 9'd0});
  assign command_beats = BeatCountW'(RecordPassBeat) + ((BeatCountW'(kept_q) - 1'b1) >> 1) + 1'b1;

  assign meta_in_valid = (issue_q == I_SEND && kept_q != '0 && command_ready) || issue_q == I_END;
  assign meta_in.packet_end = issue_q == I_END;
  assign meta_in.layer = item_q.layer;
  assign meta_in.last_layer = item_q.last_layer;
  assign meta_in.kept = kept_q;

  // Records in request order
  logic                                 meta_valid;
  logic                                 meta_ready;
  body_meta_t                           meta;
  // Only the handshakes of the queue are used
  // verilator lint_off UNUSEDSIGNAL
  logic       [$clog2(MetaDepth+1)-1:0] meta_count;
  logic                                 meta_full;
  logic                                 meta_empty;
  logic                                 meta_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  fj_fifo #(
      .WIDTH($bits(body_meta_t)),
      .DEPTH(MetaDepth)
  ) u_meta (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (meta_in_valid),
      .in_ready   (meta_in_ready),
      .in_data    (meta_in),
      .out_valid  (meta_valid),
      .out_ready  (meta_ready),
      .out_data   (meta),
      .count      (meta_count),
      .full       (meta_full),
      .empty      (meta_empty),
      .almost_full(meta_almost_full)
  );

  record_state_e                              record_q;
  // verilator lint_off UNUSEDSIGNAL
  body_meta_t                                 meta_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          [ MaxJobs-1:0][AxiAddrW-1:0] job_addr_q;
  logic          [         2:0]               job_beat_q;
  logic          [   PassW-1:0]               before_q;
  logic          [   PassW-1:0]               now_q;
  logic          [   PassW-1:0]               pass_q;
  logic          [   PassW-1:0]               pass_beats_q;
  logic                                       half_q;
  logic          [PassJobW-1:0]               job_q;
  addr_t                                      offset_q;
  logic                                       open_q;
  addr_t                                      run_addr_q;
  addr_t                                      run_length_q;
  // Only the length of a pass entry is needed here
  // verilator lint_off UNUSEDSIGNAL
  pass_entry_t                                entry;
  // verilator lint_on UNUSEDSIGNAL
  logic          [PassJobW-1:0]               entry_job;
  logic          [        31:0]               layer_word;
  logic                                       new_job;
  logic                                       close_run;
  logic                                       pass_step;
  logic                                       last_half;

  assign layer_word = beat_data[63:32];
  assign entry = pass_entry_t'(half_q ? beat_data[127:64] : beat_data[63:0]);
  assign entry_job = half_q ? beat_data[64+PassJobLsb+:PassJobW] : beat_data[PassJobLsb+:PassJobW];
  assign new_job = pass_q == '0 || entry_job != job_q;
  // A run ends where the job changes
  assign close_run = pass_q < now_q && open_q && new_job;
  assign pass_step = record_q == R_PASS && beat_valid && (!close_run || segment_ready);
  assign last_half = half_q || pass_q + 1'b1 == meta_q.kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_q <= R_IDLE;
    end else begin
      case (record_q)
        R_IDLE: begin
          if (meta_valid) record_q <= meta.packet_end ? R_END : R_FIRST;
        end
        R_FIRST: if (beat_valid) record_q <= R_JOBS;
        R_JOBS:  if (beat_valid && job_beat_q == 3'(JobBeats - 1)) record_q <= R_PASS;
        R_PASS: begin
          if (pass_step && last_half && pass_beats_q == PassW'(1)) record_q <= R_CLOSE;
        end
        R_CLOSE: if (!open_q || segment_ready) record_q <= R_IDLE;
        R_END:   if (segment_ready) record_q <= R_IDLE;
        default: record_q <= R_IDLE;
      endcase
    end
  end

  assign meta_ready = rst_n && record_q == R_IDLE;
  assign beat_ready = rst_n && (record_q == R_FIRST || record_q == R_JOBS ||
                                (pass_step && last_half));

  always_ff @(posedge clk) begin
    if (meta_valid && meta_ready) meta_q <= meta;
    if (record_q == R_FIRST && beat_valid) begin
      now_q <= layer_cumulative(layer_word, meta_q.layer, meta_q.last_layer, meta_q.kept);
      before_q <= meta_q.layer == '0 ? '0 : layer_cumulative(
          layer_word, meta_q.layer - 1'b1, meta_q.last_layer, meta_q.kept
      );
      job_beat_q <= '0;
      pass_q <= '0;
      half_q <= 1'b0;
      pass_beats_q <= ((meta_q.kept - 1'b1) >> 1) + 1'b1;
      open_q <= 1'b0;
    end
    if (record_q == R_JOBS && beat_valid) begin
      job_beat_q <= job_beat_q + 1'b1;
      for (int lane = 0; lane < 4; lane++) begin
        job_addr_q[{job_beat_q[1:0], 2'(lane)}] <= beat_data[32*lane+:32];
      end
    end
    if (pass_step) begin
      pass_q <= pass_q + 1'b1;
      half_q <= !last_half;
      if (last_half) pass_beats_q <= pass_beats_q - 1'b1;
      if (pass_q < now_q) begin
        if (new_job) begin
          job_q <= entry_job;
          offset_q <= AxiAddrW'(entry.length);
        end else begin
          offset_q <= offset_q + AxiAddrW'(entry.length);
        end
        if (pass_q >= before_q) begin
          if (new_job || !open_q) begin
            open_q <= 1'b1;
            run_addr_q <= job_addr_q[entry_job] + (new_job ? '0 : offset_q);
            run_length_q <= AxiAddrW'(entry.length);
          end else begin
            run_length_q <= run_length_q + AxiAddrW'(entry.length);
          end
        end else if (new_job) begin
          open_q <= 1'b0;
        end
      end
    end
    if (record_q == R_CLOSE && segment_ready) open_q <= 1'b0;
  end

  assign segment_valid = (record_q == R_PASS && beat_valid && close_run) ||
      (record_q == R_CLOSE && open_q) || record_q == R_END;
  assign segment.address = run_addr_q;
  assign segment.length = run_length_q;
  assign segment.packet_end = record_q == R_END;

endmodule
