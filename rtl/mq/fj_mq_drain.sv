// Drain of one coder. Words read back from the coder buffer are packed into
// 16-byte beats and queued, and a burst of up to 16 beats is requested once
// all its beats are queued, so a granted burst never stalls the write
// channel. After the data, the record fields this job owns are written with
// strobes from the pass state. The request leaves from registers, and each
// record beat is formed a cycle ahead, for the beat index it will then have.
module fj_mq_drain
  import fj_pkg::*;
  import fj_mq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the record fields of the job are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                         job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      PassW-1:0] first_pass,
    input  logic       [      PassW-1:0] pass_count,
    input  logic       [  MaxPasses-1:0] pass_kept,
    input  logic       [PassLengthW-1:0] pass_length [MaxPasses],
    input  pass_stat_t                   pass_stat   [MaxPasses],
    input  logic                         overflow,
    input  addr_t                        coded_addr,
    input  logic       [  JobBytesW-1:0] kept_bytes,
    input  logic                         data_start,
    input  logic                         record_start,
    output logic                         data_done,
    output logic                         record_done,
    input  logic                         read_valid,
    input  logic       [      WordW-1:0] read_word,
    input  logic       [            2:0] read_bytes,
    input  logic                         read_last,
    output logic                         drain_credit,
    output logic                         req_valid,
    input  logic                         req_ready,
    output addr_t                        req_addr,
    output logic       [    MemLenW-1:0] req_len,
    output logic                         beat_valid,
    input  logic                         beat_ready,
    output beat_t                        beat
);

  localparam int unsigned BeatCountW = JobBytesW - 4;
  localparam int unsigned QueueIndexW = $clog2(BeatQueueDepth);
  localparam int unsigned PackW = AxiDataW + WordW;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_DATA,
    PHASE_RECORD
  } phase_e;

  function automatic logic [AxiStrbW-1:0] low_strobes(input logic [4:0] count);
    logic [AxiStrbW-1:0] strobes;
    for (int lane = 0; lane < AxiStrbW; lane++) strobes[lane] = 5'(lane) < count;
    return strobes;
  endfunction

  phase_e phase_q;

  // Packer
  logic [AxiDataW-1:0] pack_q;
  logic [3:0] fill_q;
  logic tail_q;
  logic [WordW-1:0] word_masked;
  logic [PackW-1:0] pack_merged;
  logic [4:0] pack_total;
  logic pack_push;
  beat_t pack_beat;

  always_comb begin
    for (int lane = 0; lane < WordBytes; lane++) begin
      word_masked[lane*ByteW+:ByteW] = (3'(lane) < read_bytes) ? read_word[lane*ByteW+:ByteW] : '0;
    end
  end

  assign pack_merged = {{WordW{1'b0}}, pack_q} | ({{AxiDataW{1'b0}}, word_masked} << (ByteW * fill_q));
  assign pack_total = 5'(fill_q) + 5'(read_bytes);

  always_comb begin
    pack_push = 1'b0;
    pack_beat.data = pack_merged[AxiDataW-1:0];
    pack_beat.strb = '1;
    if (tail_q) begin
      pack_push = 1'b1;
      pack_beat.data = pack_q;
      pack_beat.strb = low_strobes({1'b0, fill_q});
    end else if (read_valid) begin
      if (pack_total >= 5'd16) begin
        pack_push = 1'b1;
      end else if (read_last) begin
        pack_push = 1'b1;
        pack_beat.strb = low_strobes(pack_total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_q <= '0;
      fill_q <= '0;
      tail_q <= 1'b0;
    end else if (tail_q) begin
      pack_q <= '0;
      fill_q <= '0;
      tail_q <= 1'b0;
    end else if (read_valid) begin
      if (pack_total >= 5'd16) begin
        pack_q <= {{(AxiDataW - WordW) {1'b0}}, pack_merged[PackW-1:AxiDataW]};
        fill_q <= 4'(pack_total - 5'd16);
        tail_q <= read_last && pack_total != 5'd16;
      end else if (read_last) begin
        pack_q <= '0;
        fill_q <= '0;
      end else begin
        pack_q <= pack_merged[AxiDataW-1:0];
        fill_q <= 4'(pack_total);
      end
    end
  end

  // Beat queue
  beat_t queue_q[BeatQueueDepth];
  logic [QueueIndexW-1:0] queue_read_q;
  logic [QueueIndexW-1:0] queue_write_q;
  logic [BeatQueueW-1:0] queue_count_q;
  logic queue_pop;

  function automatic logic [QueueIndexW-1:0] queue_next(input logic [QueueIndexW-1:0] index);
    return (index == QueueIndexW'(BeatQueueDepth - 1)) ? '0 : index + QueueIndexW'(1);
  endfunction

  // Two words in flight and a tail beat may still arrive after the credit
  assign drain_credit = queue_count_q < BeatQueueW'(BeatQueueDepth - 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (pack_push) queue_write_q <= queue_next(queue_write_q);
      if (queue_pop) queue_read_q <= queue_next(queue_read_q);
      queue_count_q <= queue_count_q + BeatQueueW'(pack_push) - BeatQueueW'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pack_push) queue_q[queue_write_q] <= pack_beat;
  end

  // Read view padded to the queue index range
  beat_t queue_view[1 << QueueIndexW];

  for (genvar entry = 0; entry < (1 << QueueIndexW); entry++) begin : g_queue_view
    if (entry < BeatQueueDepth) begin : g_entry
      assign queue_view[entry] = queue_q[entry];
    end else begin : g_pad
      assign queue_view[entry] = '0;
    end
  end

  // Burst sequencing
  logic burst_active_q;
  logic [BurstW-1:0] burst_left_q;
  logic [BeatCountW-1:0] data_beats;
  logic [BeatCountW-1:0] data_sent_q;
  logic [BeatCountW-1:0] data_remaining;
  logic [BurstW-1:0] data_burst;

  assign data_beats = BeatCountW'((kept_bytes + JobBytesW'(BeatBytes - 1)) >> 4);
  assign data_remaining = data_beats - data_sent_q;
  assign data_burst = (data_remaining >= BeatCountW'(AxiMaxBeats)) ? BurstW'(AxiMaxBeats) :
      BurstW'(data_remaining);

  // Record segments: header and job address, then the job's pass entries
  logic [RecordBeatW-1:0] job_beat;
  logic [RecordBeatW-1:0] header_first;
  logic [PassW:0] pass_total;
  logic [PassW:0] pass_end;
  logic [RecordBeatW-1:0] pass_first_beat;
  logic [RecordBeatW-1:0] pass_last_beat;
  logic [RecordBeatW-1:0] record_beat_q;
  logic record_second_q;
  logic record_finished_q;
  logic [RecordBeatW-1:0] segment_last;
  logic [RecordBeatW:0] record_span;
  logic [BurstW-1:0] record_burst;
  logic [RecordBeatW-1:0] pull_beat_q;
  logic [RecordBeatW-1:0] pull_next;

  assign job_beat = RecordBeatW'(RecordJobBeat) + RecordBeatW'(job.job_index[JobW-1:2]);
  assign header_first = job.last_job ? '0 : job_beat;
  // The last job's passes end the block's coded passes
  assign pass_total = {1'b0, first_pass} + {1'b0, pass_count};
  assign pass_end = pass_total - (PassW + 1)'(1);
  assign pass_first_beat = RecordBeatW'(RecordPassBeat) + RecordBeatW'(first_pass[PassW-1:1]);
  assign pass_last_beat = RecordBeatW'(RecordPassBeat) + RecordBeatW'(pass_end >> 1);
  assign segment_last = record_second_q ? pass_last_beat : job_beat;
  assign record_span = {1'b0, segment_last} - {1'b0, record_beat_q} + (RecordBeatW + 1)'(1);
  assign record_burst = (record_span >= (RecordBeatW + 1)'(AxiMaxBeats)) ? BurstW'(AxiMaxBeats) :
      BurstW'(record_span);

  // Burst request. The state behind a request changes only when it is granted,
  // so the registered copy stays valid until then and drops right after. It is
  // formed from the state of the next cycle (the record start, the last beat of
  // a burst and the beat queue's next count), so that it is presented in the
  // same cycle as a request formed from the state itself.
  logic burst_ending;
  logic [BeatQueueW-1:0] queue_count_next;
  logic [RecordBeatW:0] start_span;
  logic [BurstW-1:0] start_burst;
  logic request;
  logic [MemLenW-1:0] request_len;
  addr_t request_addr;
  logic req_valid_q;
  logic [MemLenW-1:0] req_len_q;
  addr_t req_addr_q;
  logic granted;

  assign burst_ending = beat_valid && beat_ready && burst_left_q == BurstW'(1);
  assign queue_count_next = queue_count_q + BeatQueueW'(pack_push) - BeatQueueW'(queue_pop);
  assign start_span = {1'b0, job_beat} - {1'b0, header_first} + (RecordBeatW + 1)'(1);
  assign start_burst = (start_span >= (RecordBeatW + 1)'(AxiMaxBeats)) ? BurstW'(AxiMaxBeats) :
      BurstW'(start_span);

  always_comb begin
    request = 1'b0;
    request_addr = coded_addr + {data_sent_q, 4'd0};
    request_len = MemLenW'(data_burst - BurstW'(1));
    if (record_start) begin
      request = 1'b1;
      request_addr = job.record_addr + AxiAddrW'({header_first, 4'd0});
      request_len = MemLenW'(start_burst - BurstW'(1));
    end else if (phase_q == PHASE_DATA) begin
      request = data_remaining != '0 && (!burst_active_q || burst_ending) &&
          queue_count_next >= BeatQueueW'(data_burst);
    end else if (phase_q == PHASE_RECORD) begin
      request = (!burst_active_q || burst_ending) && !record_finished_q;
      request_addr = job.record_addr + AxiAddrW'({record_beat_q, 4'd0});
      request_len = MemLenW'(record_burst - BurstW'(1));
    end
  end

  assign granted = req_valid_q && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) req_valid_q <= 1'b0;
    else req_valid_q <= request && !granted;
  end

  always_ff @(posedge clk) begin
    req_addr_q <= request_addr;
    req_len_q  <= request_len;
  end

  assign req_valid = req_valid_q;
  assign req_addr  = req_addr_q;
  assign req_len   = req_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      burst_active_q <= 1'b0;
      burst_left_q <= '0;
      data_sent_q <= '0;
      record_beat_q <= '0;
      record_second_q <= 1'b0;
      record_finished_q <= 1'b0;
      pull_beat_q <= '0;
    end else begin
      if (data_start) begin
        phase_q <= PHASE_DATA;
        data_sent_q <= '0;
      end else if (record_start) begin
        phase_q <= PHASE_RECORD;
        record_beat_q <= header_first;
        record_second_q <= 1'b0;
        record_finished_q <= 1'b0;
      end else if (record_done) begin
        phase_q <= PHASE_IDLE;
      end
      pull_beat_q <= pull_next;

      if (granted) begin
        burst_active_q <= 1'b1;
        if (phase_q == PHASE_DATA) begin
          burst_left_q <= data_burst;
          data_sent_q  <= data_sent_q + BeatCountW'(data_burst);
        end else begin
          burst_left_q <= record_burst;
          if (record_span > (RecordBeatW + 1)'(AxiMaxBeats)) begin
            record_beat_q <= record_beat_q + RecordBeatW'(AxiMaxBeats);
          end else if (!record_second_q && pass_count != '0) begin
            record_second_q <= 1'b1;
            record_beat_q   <= pass_first_beat;
          end else begin
            record_finished_q <= 1'b1;
          end
        end
      end else if (beat_valid && beat_ready) begin
        burst_left_q <= burst_left_q - BurstW'(1);
        if (burst_left_q == BurstW'(1)) burst_active_q <= 1'b0;
      end
    end
  end

  assign data_done   = phase_q == PHASE_DATA && data_remaining == '0 && !burst_active_q;
  assign record_done = phase_q == PHASE_RECORD && record_finished_q && !burst_active_q;

  // Record beat contents, for the beat index of the next cycle
  record_header_t header;
  beat_t record_beat;
  beat_t record_data_q;

  always_comb begin
    pull_next = pull_beat_q;
    if (granted && phase_q != PHASE_DATA) pull_next = record_beat_q;
    else if (beat_valid && beat_ready) pull_next = pull_beat_q + RecordBeatW'(1);
  end

  pass_entry_t pass_entry[2];
  logic [1:0] pass_owned;

  // Read views of the pass state, padded to the pass index range
  localparam int unsigned PassSlots = 1 << PassW;

  logic       [  PassSlots-1:0] kept_view;
  logic       [PassLengthW-1:0] length_view[PassSlots];
  pass_stat_t                   stat_view  [PassSlots];

  assign kept_view = PassSlots'(pass_kept);

  for (genvar pass = 0; pass < PassSlots; pass++) begin : g_pass_view
    if (pass < MaxPasses) begin : g_pass
      assign length_view[pass] = pass_length[pass];
      assign stat_view[pass]   = pass_stat[pass];
    end else begin : g_pad
      assign length_view[pass] = '0;
      assign stat_view[pass]   = '0;
    end
  end

  // Two pass entries to a beat
  for (genvar half = 0; half < 2; half++) begin : g_entry
    logic [  PassW:0] block_pass;
    logic [  PassW:0] local_pass;
    logic [PassW-1:0] index;

    assign block_pass = (PassW + 1)'({pull_next - RecordBeatW'(RecordPassBeat), 1'(half)});
    assign local_pass = block_pass - {1'b0, first_pass};
    assign index = (local_pass < (PassW + 1)'(MaxPasses)) ? local_pass[PassW-1:0] : '0;
    assign pass_owned[half] = block_pass >= {1'b0, first_pass} && local_pass < {1'b0, pass_count};

    always_comb begin
      pass_entry[half] = '0;
      pass_entry[half].distortion = {
        {8{stat_view[index].distortion[DistW-1]}}, stat_view[index].distortion
      };
      pass_entry[half].pass_type = stat_view[index].pass_type;
      pass_entry[half].plane = stat_view[index].plane;
      pass_entry[half].kept = kept_view[index];
      pass_entry[half].length = kept_view[index] ? length_view[index] : '0;
      pass_entry[half].reserved = {4'd0, job.job_index[3:0]};
    end
  end

  always_comb begin
    header = '0;
    header.coded = 1'b1;
    header.overflow = overflow;
    header.job_count = job.job_index + JobW'(1);
    header.zero_planes = job.zero_planes;
    header.num_planes = job.num_planes;
    header.pass_count = pass_total[PassW-1:0];
  end

  always_comb begin
    record_beat.data = '0;
    record_beat.strb = '0;
    if (pull_next == '0) begin
      record_beat.data[31:0] = header;
      for (int layer = 0; layer < MaxLayers; layer++) begin
        record_beat.data[32+8*layer+:PassW] = job.layer_passes[layer];
      end
      record_beat.data[64+:BlockIndexW] = job.block_index;
      record_beat.data[80+:TileIndexW] = job.tile_index;
      // The jobs of a block can drain on several coders in any order, so only
      // the last job writes the header with the block's totals
      record_beat.strb = job.last_job ? '1 : '0;
    end else if (pull_next < RecordBeatW'(RecordPassBeat)) begin
      for (int lane = 0; lane < 4; lane++) begin
        record_beat.data[32*lane+:32] = coded_addr;
        if ({pull_next[1:0] - 2'd1, 2'(lane)} == job.job_index[3:0]) begin
          record_beat.strb[4*lane+:4] = '1;
        end
      end
    end else begin
      for (int half = 0; half < 2; half++) begin
        record_beat.data[64*half+:64] = pass_entry[half];
        if (pass_owned[half]) record_beat.strb[8*half+:8] = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    record_data_q <= record_beat;
  end

  // Beat source
  assign beat_valid = burst_active_q && (phase_q == PHASE_RECORD || queue_count_q != '0);
  assign beat = (phase_q == PHASE_RECORD) ? record_data_q : queue_view[queue_read_q];
  assign queue_pop = phase_q == PHASE_DATA && beat_valid && beat_ready;

endmodule
