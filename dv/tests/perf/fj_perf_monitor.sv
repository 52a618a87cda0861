// Activity monitor of the top level, bound into fj_top for the throughput and fairness runs
//
// Every unit's cycles are counted as busy, starved (waiting on its input) or blocked (waiting
// on its output) from the handshakes between the units. Counting starts at the first frame
// start, and the counts are copied at every frame done, so the table printed at the end covers
// exactly the first start to the last done.
module fj_perf_monitor
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission
    input logic                                        start_valid,
    input logic                                        start_ready,
    input channel_t                                    start_channel,
    input logic     [NumChannels-1:0][QueueCountW-1:0] frames_in_flight,
    input logic                                        admitted_valid,
    input logic                                        admitted_ready,

    // front end
    input logic sample_valid,
    input logic sample_ready,
    input logic sample_second,
    input logic fetched_valid,
    input logic fetched_ready,
    input logic coef_valid,
    input logic coef_ready,
    input logic coef_tile_last,

    // slots and pass decision
    input logic [NumChannels-1:0] slot_request,
    input logic                   slot_grant_valid,
    input logic                   slot_grant_ready,
    input logic [            1:0] fill_valid,
    input logic                   block_ready_valid,
    input logic                   block_ready_ready,

    // coders
    input logic     [NumCoders-1:0]                job_valid,
    input logic     [NumCoders-1:0]                job_ready,
    input channel_t [NumCoders-1:0]                job_channel,
    input logic     [NumCoders-1:0]                job_last,
    input logic     [NumCoders-1:0][    WorkW-1:0] job_work,
    input logic     [NumCoders-1:0]                handoff_valid,
    input logic     [NumCoders-1:0]                handoff_ready,
    input logic     [NumCoders-1:0][MaxPasses-1:0] sym_valid,
    input logic     [NumCoders-1:0][MaxPasses-1:0] sym_ready,
    input logic                                    alloc_req_valid,
    input logic                                    alloc_req_ready,
    input logic     [   CoderW-1:0]                alloc_req_coder,
    input logic                                    alloc_done_valid,
    input logic                                    alloc_done_ready,
    input logic     [   CoderW-1:0]                alloc_done_coder,
    input channel_t                                alloc_done_channel,

    // back end
    input logic        coded_valid,
    input logic        coded_ready,
    input channel_t    coded_channel,
    input logic        decided_valid,
    input logic        decided_ready,
    input channel_t    decided_channel,
    input logic        keep_valid,
    input logic        keep_ready,
    input logic        chunk_valid,
    input logic        chunk_ready,
    input chunk_kind_e chunk_kind,
    input logic        frame_done_valid,
    input channel_t    frame_done_channel,

    // clients of the DRAM port
    input logic [ NumReadClients-1:0] rd_ar_valid,
    input logic [ NumReadClients-1:0] rd_ar_ready,
    input logic [ NumReadClients-1:0] rd_r_valid,
    input logic [ NumReadClients-1:0] rd_r_ready,
    input logic [ NumReadClients-1:0] rd_r_last,
    input logic [NumWriteClients-1:0] wr_aw_valid,
    input logic [NumWriteClients-1:0] wr_aw_ready,
    input logic [NumWriteClients-1:0] wr_w_valid,
    input logic [NumWriteClients-1:0] wr_w_ready,
    input logic [NumWriteClients-1:0] wr_b_valid,
    input logic [NumWriteClients-1:0] wr_b_ready,

    // DRAM master
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  // counter indices
  typedef enum int {
    Window,
    Samples,
    IngestBusy,
    IngestStarved,
    IngestBlocked,
    DwtBusy,
    DwtStarved,
    DwtBlocked,
    SpillBusy,
    SpillStarved,
    SpillBlocked,
    SpillRefused,
    ReadbackBusy,
    ReadbackStarved,
    ReadbackSlotsFull,
    RdestBusy,
    RdestBlocked,
    CoderBusy,
    CoderStarved = CoderBusy + NumCoders,
    CoderBlocked = CoderStarved + NumCoders,
    CoderSymbols = CoderBlocked + NumCoders,
    CodersAllIdle = CoderSymbols + NumCoders,
    CodersAllBusy,
    AllocWait,
    CoderWriteBlocked,
    RateBusy,
    RateStarved,
    RateBlocked,
    RateReadWait,
    T2Busy,
    T2Starved,
    T2Blocked,
    T2ReadWait,
    T2Headers,
    OutBusy,
    OutStarved,
    OutBlocked,
    DramReadBeat,
    DramWriteBeat,
    DramReadsOutstanding,
    DramWritesOutstanding,
    DramReadsAtLimit,
    DramWritesAtLimit,
    DramArWait,
    DramAwWait,
    DramWWait,
    DramRHeld,
    ClientReadBeat,
    ClientWriteBeat = ClientReadBeat + NumReadClients,
    FrameStarts = ClientWriteBeat + NumWriteClients,
    StartWait,
    TilesAdmitted,
    TileWait,
    Dispatches,
    DispatchWait,
    DispatchStarved,
    SlotGrants,
    Phase,
    ChannelsBusy = Phase + 8,
    ChannelBusy = ChannelsBusy + NumChannels + 1,
    StartSum = ChannelBusy + NumChannels,
    CodedSum = StartSum + NumChannels,
    DecidedSum = CodedSum + NumChannels,
    DoneSum = DecidedSum + NumChannels,
    FrameCount = DoneSum + NumChannels,
    ChannelJobs = FrameCount + NumChannels,
    ChannelBlocks = ChannelJobs + NumChannels,
    ChannelWork = ChannelBlocks + NumChannels,
    ChannelCoderCycles = ChannelWork + NumChannels,
    ChannelEngineCycles = ChannelCoderCycles + NumChannels,
    ChannelSymbols = ChannelEngineCycles + NumChannels,
    SharedEngineCycles = ChannelSymbols + NumChannels,
    UnownedSymbolCycles,
    DoneMismatches,
    NumCounters
  } counter_e;

  // Every finished job goes to the testbench, which takes shares of coder work over windows
  import "DPI-C" function void fj_perf_job(
    input int coder,
    input int channel,
    input int last_job,
    input int work,
    input longint issue_cycle,
    input longint handoff_cycle,
    input longint seal_cycle,
    input longint done_cycle,
    input longint engine_cycles,
    input longint symbols,
    input longint shared_cycles,
    input int mismatch
  );

  localparam int OutstandingW = 8;
  localparam int MaxAxiReads = 32;
  localparam int MaxAxiWrites = 16;

  typedef logic [OutstandingW-1:0] outstanding_t;

  // A coder holds two jobs; the spare entries let a miscount show as a mismatch
  localparam int JobsHeld = 4;

  longint unsigned add[NumCounters];
  longint unsigned count_q[NumCounters];
  longint unsigned snapshot_q[NumCounters];
  logic counting_q;
  longint unsigned cycle_q;
  longint unsigned now_q;

  // jobs held by each coder, by issue order
  int unsigned job_channel_q[NumCoders][JobsHeld];
  logic job_last_q[NumCoders][JobsHeld];
  int unsigned job_work_q[NumCoders][JobsHeld];
  longint unsigned job_issue_q[NumCoders][JobsHeld];
  longint unsigned job_handoff_q[NumCoders][JobsHeld];
  longint unsigned job_seal_q[NumCoders][JobsHeld];
  longint unsigned job_engine_q[NumCoders][JobsHeld];
  longint unsigned job_symbols_q[NumCoders][JobsHeld];
  longint unsigned job_shared_q[NumCoders][JobsHeld];
  int unsigned issued_q[NumCoders];
  int unsigned handed_q[NumCoders];
  int unsigned sealed_q[NumCoders];
  int unsigned finished_q[NumCoders];

  // work held by each stage
  outstanding_t front_tiles_q;
  outstanding_t dwt_tiles_q;
  outstanding_t coder_jobs_q[NumCoders];
  outstanding_t rate_frames_q;
  outstanding_t t2_frames_q;
  outstanding_t back_frames_q;
  outstanding_t client_reads_q[NumReadClients];
  outstanding_t client_writes_q[NumWriteClients];
  outstanding_t axi_reads_q;
  outstanding_t axi_writes_q;

  // handshakes
  logic admitted_fire;
  logic sample_fire;
  logic fetched_fire;
  logic coef_fire;
  logic done_fire;
  logic coded_fire;
  logic decided_fire;
  logic chunk_fire;
  logic frame_end_fire;

  assign admitted_fire = admitted_valid && admitted_ready;
  assign sample_fire = sample_valid && sample_ready;
  assign fetched_fire = fetched_valid && fetched_ready;
  assign coef_fire = coef_valid && coef_ready;
  assign done_fire = alloc_done_valid && alloc_done_ready;
  assign coded_fire = coded_valid && coded_ready;
  assign decided_fire = decided_valid && decided_ready;
  assign chunk_fire = chunk_valid && chunk_ready;
  assign frame_end_fire = chunk_fire && chunk_kind == CHUNK_FRAME_END;

  function automatic outstanding_t step(outstanding_t value, logic up, logic down);
    return value + outstanding_t'(up) - outstanding_t'(down && value != 0);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_tiles_q <= '0;
      dwt_tiles_q   <= '0;
      rate_frames_q <= '0;
      t2_frames_q   <= '0;
      back_frames_q <= '0;
      axi_reads_q   <= '0;
      axi_writes_q  <= '0;
      for (int i = 0; i < NumCoders; i++) coder_jobs_q[i] <= '0;
      for (int i = 0; i < NumReadClients; i++) client_reads_q[i] <= '0;
      for (int i = 0; i < NumWriteClients; i++) client_writes_q[i] <= '0;
    end else begin
      front_tiles_q <= step(front_tiles_q, admitted_fire, coef_fire && coef_tile_last);
      dwt_tiles_q <= step(dwt_tiles_q, fetched_fire, coef_fire && coef_tile_last);
      rate_frames_q <= step(rate_frames_q, coded_fire, decided_fire);
      t2_frames_q <= step(t2_frames_q, decided_fire, frame_end_fire);
      back_frames_q <= step(back_frames_q, coded_fire, frame_done_valid);
      axi_reads_q <= step(
          axi_reads_q, m_axi_arvalid && m_axi_arready, m_axi_rvalid && m_axi_rready && m_axi_rlast
      );
      axi_writes_q <= step(
          axi_writes_q, m_axi_awvalid && m_axi_awready, m_axi_bvalid && m_axi_bready
      );
      for (int i = 0; i < NumCoders; i++)
      coder_jobs_q[i] <= step(
          coder_jobs_q[i], job_valid[i] && job_ready[i], done_fire && alloc_done_coder == CoderW'(i)
      );
      for (int i = 0; i < NumReadClients; i++)
      client_reads_q[i] <= step(
          client_reads_q[i],
          rd_ar_valid[i] && rd_ar_ready[i],
          rd_r_valid[i] && rd_r_ready[i] && rd_r_last[i]
      );
      for (int i = 0; i < NumWriteClients; i++)
      client_writes_q[i] <= step(
          client_writes_q[i], wr_aw_valid[i] && wr_aw_ready[i], wr_b_valid[i] && wr_b_ready[i]
      );
    end
  end

  // Coder work per job. A job is issued at the job port, handed to the MQ engines, sealed when it
  // asks for coded space and finished at its done report. Symbols taken by the engines count for
  // the oldest job handed over and not yet sealed; cycles with two such jobs are counted as shared.
  logic [NumCoders-1:0] symbol_moved;
  logic [NumCoders-1:0] coder_sealing;
  logic [NumCoders-1:0] coder_finishing;

  always_comb begin
    for (int i = 0; i < NumCoders; i++) begin
      symbol_moved[i] = |(sym_valid[i] & sym_ready[i]);
      coder_sealing[i] = alloc_req_valid && alloc_req_ready && alloc_req_coder == CoderW'(i);
      coder_finishing[i] = done_fire && alloc_done_coder == CoderW'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) now_q <= 0;
    else now_q <= now_q + 1;
  end

  for (genvar i = 0; i < NumCoders; i++) begin : g_coder_jobs
    int unsigned handed;
    int unsigned sealed;
    int unsigned engine;
    int unsigned oldest;
    int unsigned slot;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        issued_q[i]   <= 0;
        handed_q[i]   <= 0;
        sealed_q[i]   <= 0;
        finished_q[i] <= 0;
      end else begin
        // issue
        if (job_valid[i] && job_ready[i]) begin
          slot = issued_q[i] % JobsHeld;
          job_channel_q[i][slot] <= int'(job_channel[i]);
          job_last_q[i][slot] <= job_last[i];
          job_work_q[i][slot] <= int'(job_work[i]);
          job_issue_q[i][slot] <= now_q;
          job_handoff_q[i][slot] <= 0;
          job_seal_q[i][slot] <= 0;
          job_engine_q[i][slot] <= 0;
          job_symbols_q[i][slot] <= 0;
          job_shared_q[i][slot] <= 0;
          issued_q[i] <= issued_q[i] + 1;
        end

        // handoff to the engines; a symbol in the same cycle is already the new job's
        handed = handed_q[i];
        if (handoff_valid[i] && handoff_ready[i]) begin
          job_handoff_q[i][handed%JobsHeld] <= now_q;
          handed = handed + 1;
        end
        handed_q[i] <= handed;

        // engine cycles
        sealed = sealed_q[i];
        if (symbol_moved[i] && handed != sealed) begin
          engine = sealed % JobsHeld;
          job_engine_q[i][engine] <= job_engine_q[i][engine] + 1;
          job_symbols_q[i][engine] <= job_symbols_q[i][engine] + longint'($countones(
              sym_valid[i] & sym_ready[i]
          ));
          if (handed - sealed > 1) job_shared_q[i][engine] <= job_shared_q[i][engine] + 1;
        end

        // seal, or at the done report of a job that never asked for space
        if (coder_sealing[i] && sealed != handed) begin
          job_seal_q[i][sealed%JobsHeld] <= now_q;
          sealed = sealed + 1;
        end
        if (coder_finishing[i] && sealed == finished_q[i]) sealed = sealed + 1;
        sealed_q[i] <= sealed;

        // done report
        if (coder_finishing[i]) begin
          oldest = finished_q[i] % JobsHeld;
          fj_perf_job(i, int'(job_channel_q[i][oldest]), int'(job_last_q[i][oldest]),
                      int'(job_work_q[i][oldest]), longint'(job_issue_q[i][oldest]),
                      longint'(job_handoff_q[i][oldest]), longint'(job_seal_q[i][oldest]),
                      longint'(now_q), longint'(job_engine_q[i][oldest]),
                      longint'(job_symbols_q[i][oldest]), longint'(job_shared_q[i][oldest]),
                      int'(finished_q[i] == issued_q[i] ||
                           job_channel_q[i][oldest] != int'(alloc_done_channel)));
          finished_q[i] <= finished_q[i] + 1;
        end
      end
    end
  end

  logic [NumWriteClients-1:0] write_held;

  assign write_held = (wr_aw_valid & ~wr_aw_ready) | (wr_w_valid & ~wr_w_ready);

  // per-cycle increments
  always_comb begin
    logic ingest_open;
    logic dwt_open;
    logic spill_waits;
    logic readback_fill;
    logic any_coder;
    logic all_coders;
    logic t2_open;
    int   channels;

    for (int k = 0; k < NumCounters; k++) add[k] = 0;

    add[Window] = 1;
    add[Samples] = sample_fire ? (sample_second ? 2 : 1) : 0;

    // ingest: starved while its own reads are outstanding and no beat is ready
    ingest_open = front_tiles_q != 0;
    add[IngestBusy] = longint'(sample_fire);
    add[IngestStarved] = longint'(!sample_valid && ingest_open);
    add[IngestBlocked] = longint'(sample_valid && !sample_ready);

    // dwt
    dwt_open = dwt_tiles_q != 0;
    add[DwtBusy] = longint'(coef_fire);
    add[DwtStarved] = longint'(dwt_open && !coef_valid && !sample_valid);
    add[DwtBlocked] = longint'(coef_valid && !coef_ready);

    // spill
    spill_waits = write_held[WriteClientSpill];
    add[SpillBusy] = longint'(wr_w_valid[WriteClientSpill] && wr_w_ready[WriteClientSpill]);
    add[SpillStarved] = longint'(dwt_open && !coef_valid && !spill_waits);
    add[SpillBlocked] = longint'(spill_waits);
    add[SpillRefused] = longint'(coef_valid && !coef_ready);

    // read-back: slots full while a block is asked for and none is granted
    readback_fill = |fill_valid;
    add[ReadbackBusy] = longint'(readback_fill);
    add[ReadbackStarved] = longint'(!readback_fill && client_reads_q[ReadClientReadback] != 0);
    add[ReadbackSlotsFull] = longint'(|slot_request && !slot_grant_valid);

    // rdest
    add[RdestBusy] = longint'(readback_fill);
    add[RdestBlocked] = longint'(block_ready_valid && !block_ready_ready);

    // coders: blocked while symbols wait on the MQ engines and none moves
    any_coder = 1'b0;
    all_coders = 1'b1;
    for (int i = 0; i < NumCoders; i++) begin
      add[CoderBusy+i] = longint'(coder_jobs_q[i] != 0);
      add[CoderStarved+i] = longint'(coder_jobs_q[i] == 0);
      add[CoderBlocked+i] = longint'(|(sym_valid[i] & ~sym_ready[i]) &&
                                     !(|(sym_valid[i] & sym_ready[i])));
      add[CoderSymbols+i] = longint'($countones(sym_valid[i] & sym_ready[i]));
      any_coder = any_coder || coder_jobs_q[i] != 0;
      all_coders = all_coders && coder_jobs_q[i] != 0;
    end
    add[CodersAllIdle] = longint'(!any_coder);
    add[CodersAllBusy] = longint'(all_coders);
    add[AllocWait] = longint'(alloc_req_valid && !alloc_req_ready);
    add[CoderWriteBlocked] = longint'(write_held[WriteClientCoder]);

    // rate
    add[RateBusy] = longint'(rate_frames_q != 0 && !(decided_valid && !decided_ready) &&
                             !(keep_valid && !keep_ready));
    add[RateStarved] = longint'(rate_frames_q == 0 && !keep_valid && back_frames_q != 0);
    add[RateBlocked] = longint'((decided_valid && !decided_ready) || (keep_valid && !keep_ready));
    add[RateReadWait] = longint'(client_reads_q[ReadClientRate] != 0);

    // t2: a frame open with no chunk and no read outstanding is header work
    t2_open = t2_frames_q != 0;
    add[T2Busy] = longint'(chunk_fire);
    add[T2Starved] = longint'(t2_open && !chunk_valid && keep_ready && !keep_valid);
    add[T2Blocked] = longint'(chunk_valid && !chunk_ready);
    add[T2ReadWait] = longint'(t2_open && !chunk_valid && client_reads_q[ReadClientT2] != 0);
    add[T2Headers] = longint'(t2_open && !chunk_valid && client_reads_q[ReadClientT2] == 0 &&
                              !(keep_ready && !keep_valid));

    // out
    add[OutBusy] = longint'(wr_w_valid[WriteClientOut] && wr_w_ready[WriteClientOut]);
    add[OutStarved] = longint'(t2_open && chunk_ready && !chunk_valid);
    add[OutBlocked] = longint'(write_held[WriteClientOut]);

    // DRAM port
    add[DramReadBeat] = longint'(m_axi_rvalid && m_axi_rready);
    add[DramWriteBeat] = longint'(m_axi_wvalid && m_axi_wready);
    add[DramReadsOutstanding] = longint'(axi_reads_q);
    add[DramWritesOutstanding] = longint'(axi_writes_q);
    add[DramReadsAtLimit] = longint'(axi_reads_q >= outstanding_t'(MaxAxiReads));
    add[DramWritesAtLimit] = longint'(axi_writes_q >= outstanding_t'(MaxAxiWrites));
    add[DramArWait] = longint'(m_axi_arvalid && !m_axi_arready);
    add[DramAwWait] = longint'(m_axi_awvalid && !m_axi_awready);
    add[DramWWait] = longint'(m_axi_wvalid && !m_axi_wready);
    add[DramRHeld] = longint'(m_axi_rvalid && !m_axi_rready);
    for (int i = 0; i < NumReadClients; i++)
    add[ClientReadBeat+i] = longint'(rd_r_valid[i] && rd_r_ready[i]);
    for (int i = 0; i < NumWriteClients; i++)
    add[ClientWriteBeat+i] = longint'(wr_w_valid[i] && wr_w_ready[i]);

    // scheduler
    add[FrameStarts] = longint'(start_valid && start_ready);
    add[StartWait] = longint'(start_valid && !start_ready);
    add[TilesAdmitted] = longint'(admitted_fire);
    add[TileWait] = longint'(admitted_valid && !admitted_ready);
    add[Dispatches] = longint'($countones(job_valid & job_ready));
    add[DispatchWait] = longint'(|(job_valid & ~job_ready));
    add[DispatchStarved] = longint'(!all_coders && !(|job_valid));
    add[SlotGrants] = longint'(slot_grant_valid && slot_grant_ready);

    // which of front end, coders and back end hold work
    add[Phase+int'({ingest_open||dwt_open, any_coder, back_frames_q!=0})] = 1;

    // coder work per channel, counted when the job is done
    for (int i = 0; i < NumCoders; i++) begin
      int unsigned oldest;
      int unsigned channel;
      oldest  = finished_q[i] % JobsHeld;
      channel = job_channel_q[i][oldest] % NumChannels;
      if (coder_finishing[i]) begin
        add[ChannelJobs+channel] = 1;
        add[ChannelBlocks+channel] = longint'(job_last_q[i][oldest]);
        add[ChannelWork+channel] = longint'(job_work_q[i][oldest]);
        add[ChannelCoderCycles+channel] = now_q - job_issue_q[i][oldest];
        add[ChannelEngineCycles+channel] = job_engine_q[i][oldest];
        add[ChannelSymbols+channel] = job_symbols_q[i][oldest];
        add[SharedEngineCycles] += job_shared_q[i][oldest];
        add[DoneMismatches] += longint'(finished_q[i] == issued_q[i] ||
                                        job_channel_q[i][oldest] != int'(alloc_done_channel));
      end
      add[UnownedSymbolCycles] += longint'(symbol_moved[i] && handed_q[i] == sealed_q[i] &&
                                           !(handoff_valid[i] && handoff_ready[i]));
    end

    // channels with a frame in flight
    channels = 0;
    for (int c = 0; c < NumChannels; c++) begin
      add[ChannelBusy+c] = longint'(frames_in_flight[c] != 0);
      channels += int'(frames_in_flight[c] != 0);
    end
    add[ChannelsBusy+channels] = 1;

    // frame milestones as sums of cycles, so a mean latency is a difference of sums
    if (start_valid && start_ready) add[StartSum+int'(start_channel)] = cycle_q;
    if (coded_fire) add[CodedSum+int'(coded_channel)] = cycle_q;
    if (decided_fire) add[DecidedSum+int'(decided_channel)] = cycle_q;
    if (frame_done_valid) begin
      add[DoneSum+int'(frame_done_channel)] = cycle_q;
      add[FrameCount+int'(frame_done_channel)] = 1;
    end
  end

  // counts from the first frame start, copied at every frame done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
      cycle_q <= 0;
      for (int k = 0; k < NumCounters; k++) begin
        count_q[k] <= 0;
        snapshot_q[k] <= 0;
      end
    end else begin
      if (start_valid && start_ready) counting_q <= 1'b1;
      if (counting_q || (start_valid && start_ready)) begin
        cycle_q <= cycle_q + 1;
        for (int k = 0; k < NumCounters; k++) count_q[k] <= count_q[k] + add[k];
        if (frame_done_valid)
          for (int k = 0; k < NumCounters; k++) snapshot_q[k] <= count_q[k] + add[k];
      end
    end
  end

  // table
  function automatic real share(longint unsigned value);
    return snapshot_q[Window] == 0 ? 0.0 : 100.0 * real'(value) / real'(snapshot_q[Window]);
  endfunction

  function automatic real percent(longint unsigned value, longint unsigned total);
    return total == 0 ? 0.0 : 100.0 * real'(value) / real'(total);
  endfunction

  function automatic real mean(longint unsigned value, longint unsigned frames);
    return frames == 0 ? 0.0 : real'(value) / real'(frames);
  endfunction

  function automatic void row(string unit, longint unsigned busy, longint unsigned starved,
                              longint unsigned blocked, string note);
    $display("perf %-16s %6.1f %8.1f %8.1f   %s", unit, share(busy), share(starved), share(blocked
             ), note);
  endfunction

  function automatic string coder_note(int coder);
    real symbols = mean(snapshot_q[CoderSymbols+coder], snapshot_q[CoderBusy+coder]);
    return $sformatf(
        "job held / no job / symbols held by MQ, %.2f symbols per busy cycle", symbols
    );
  endfunction

  final begin
    longint unsigned frames;
    longint unsigned to_coded;
    longint unsigned to_decided;
    longint unsigned to_done;
    longint unsigned work_total;
    longint unsigned coder_total;
    longint unsigned engine_total;
    longint unsigned symbol_total;
    string note;

    $display("perf window %0d cycles, %0d input samples, %.3f samples per cycle",
             snapshot_q[Window], snapshot_q[Samples], mean(snapshot_q[Samples], snapshot_q[Window]
             ));
    $display("perf %-16s %6s %8s %8s   %s", "unit", "busy%", "starved%", "blocked%",
             "busy / starved / blocked");
    row("ingest", snapshot_q[IngestBusy], snapshot_q[IngestStarved], snapshot_q[IngestBlocked],
        "sample beat / tile open, no beat / beat held by dwt");
    row("dwt", snapshot_q[DwtBusy], snapshot_q[DwtStarved], snapshot_q[DwtBlocked],
        "coefficient beat / tile open, no input / beat held by cbuild");
    row("cbuild spill", snapshot_q[SpillBusy], snapshot_q[SpillStarved], snapshot_q[SpillBlocked],
        "write beat / tile open, no coefficient / write held by DRAM port");
    row("cbuild readback", snapshot_q[ReadbackBusy], snapshot_q[ReadbackStarved],
        snapshot_q[ReadbackSlotsFull], "fill beat / reads outstanding, no fill / slots full");
    row("rdest", snapshot_q[RdestBusy], 0, snapshot_q[RdestBlocked],
        "fill beat / - / block held by sched");
    for (int i = 0; i < NumCoders; i++)
    row($sformatf("coder %0d", i), snapshot_q[CoderBusy+i], snapshot_q[CoderStarved+i],
        snapshot_q[CoderBlocked+i], coder_note(i));
    note = $sformatf(
        "frame held / back end holds frames, none in rate / held by t2, reads %.1f%%",
        share(
            snapshot_q[RateReadWait]
        )
    );
    row("rate", snapshot_q[RateBusy], snapshot_q[RateStarved], snapshot_q[RateBlocked], note);
    note = $sformatf(
        "chunk beat / no keep / held by out, DRAM reads %.1f%%, headers %.1f%%",
        share(
            snapshot_q[T2ReadWait]
        ),
        share(
            snapshot_q[T2Headers]
        )
    );
    row("t2", snapshot_q[T2Busy], snapshot_q[T2Starved], snapshot_q[T2Blocked], note);
    row("out", snapshot_q[OutBusy], snapshot_q[OutStarved], snapshot_q[OutBlocked],
        "write beat / t2 frame open, no chunk / write held by DRAM port");
    note = $sformatf(
        "beat / held by the design / AR held, %.1f bursts outstanding, at 32 %.1f%%",
        mean(
            snapshot_q[DramReadsOutstanding], snapshot_q[Window]
        ),
        share(
            snapshot_q[DramReadsAtLimit]
        )
    );
    row("dram read", snapshot_q[DramReadBeat], snapshot_q[DramRHeld], snapshot_q[DramArWait], note);
    note = $sformatf(
        "beat / AW held / W held, %.1f bursts outstanding, at 16 %.1f%%",
        mean(
            snapshot_q[DramWritesOutstanding], snapshot_q[Window]
        ),
        share(
            snapshot_q[DramWritesAtLimit]
        )
    );
    row("dram write", snapshot_q[DramWriteBeat], snapshot_q[DramAwWait], snapshot_q[DramWWait],
        note);
    note = $sformatf(
        "start held / - / tile held by ingest, %0d frame starts, %0d tiles",
        snapshot_q[FrameStarts],
        snapshot_q[TilesAdmitted]
    );
    row("sched admit", snapshot_q[StartWait], 0, snapshot_q[TileWait], note);
    note = $sformatf(
        "- / a coder free, no job / job held by a coder, %0d jobs, %0d slot grants",
        snapshot_q[Dispatches],
        snapshot_q[SlotGrants]
    );
    row("sched dispatch", 0, snapshot_q[DispatchStarved], snapshot_q[DispatchWait], note);

    $display("perf coders all idle %.1f%%, all six busy %.1f%%", share(snapshot_q[CodersAllIdle]),
             share(snapshot_q[CodersAllBusy]));
    $display("perf alloc held %.1f%%, coded writes held %.1f%%", share(snapshot_q[AllocWait]),
             share(snapshot_q[CoderWriteBlocked]));
    $display("perf read beats ingest %0d readback %0d rate %0d t2 %0d",
             snapshot_q[ClientReadBeat+ReadClientIngest],
             snapshot_q[ClientReadBeat+ReadClientReadback],
             snapshot_q[ClientReadBeat+ReadClientRate], snapshot_q[ClientReadBeat+ReadClientT2]);
    $display("perf write beats spill %0d coded %0d out %0d",
             snapshot_q[ClientWriteBeat+WriteClientSpill],
             snapshot_q[ClientWriteBeat+WriteClientCoder],
             snapshot_q[ClientWriteBeat+WriteClientOut]);

    // share of the window by which of front end, coders and back end hold work
    for (int p = 0; p < 8; p++)
    $display(
        "perf phase %s %s %s %6.1f",
        p[2] ? "front" : "-----",
        p[1] ? "coders" : "------",
        p[0] ? "back" : "----",
        share(
            snapshot_q[Phase+p]
        )
    );

    for (int n = 0; n <= NumChannels; n++)
    if (snapshot_q[ChannelsBusy+n] != 0)
      $display(
          "perf channels with a frame in flight %0d: %6.1f%%", n, share(snapshot_q[ChannelsBusy+n])
      );

    // mean cycles from frame start to coded, coded to decided, and decided to done
    for (int c = 0; c < NumChannels; c++) begin
      frames = snapshot_q[FrameCount+c];
      to_coded = snapshot_q[CodedSum+c] - snapshot_q[StartSum+c];
      to_decided = snapshot_q[DecidedSum+c] - snapshot_q[CodedSum+c];
      to_done = snapshot_q[DoneSum+c] - snapshot_q[DecidedSum+c];
      if (frames != 0)
        $display(
            "perf channel %0d: %0d frames, in flight %.1f%%, cycles %.0f %.0f %.0f",
            c,
            frames,
            share(
                snapshot_q[ChannelBusy+c]
            ),
            mean(
                to_coded, frames
            ),
            mean(
                to_decided, frames
            ),
            mean(
                to_done, frames
            )
        );
    end

    // coder work per channel: estimated work, cycles from issue to done, engine cycles, symbols
    work_total   = 0;
    coder_total  = 0;
    engine_total = 0;
    symbol_total = 0;
    for (int c = 0; c < NumChannels; c++) begin
      work_total += snapshot_q[ChannelWork+c];
      coder_total += snapshot_q[ChannelCoderCycles+c];
      engine_total += snapshot_q[ChannelEngineCycles+c];
      symbol_total += snapshot_q[ChannelSymbols+c];
    end
    $display("perf coder work %-9s %6s %6s %7s %8s %8s %8s", "channel", "jobs", "blocks", "work%",
             "issue%", "engine%", "symbol%");
    for (int c = 0; c < NumChannels; c++)
    if (snapshot_q[ChannelJobs+c] != 0)
      $display(
          "perf coder work %-9d %6d %6d %7.2f %8.2f %8.2f %8.2f",
          c,
          snapshot_q[ChannelJobs+c],
          snapshot_q[ChannelBlocks+c],
          percent(
              snapshot_q[ChannelWork+c], work_total
          ),
          percent(
              snapshot_q[ChannelCoderCycles+c], coder_total
          ),
          percent(
              snapshot_q[ChannelEngineCycles+c], engine_total
          ),
          percent(
              snapshot_q[ChannelSymbols+c], symbol_total
          )
      );
    $display(
        "perf coder work: %0d engine cycles shared by two jobs, %0d with no job, %0d done reports mismatched",
        snapshot_q[SharedEngineCycles], snapshot_q[UnownedSymbolCycles],
        snapshot_q[DoneMismatches]);

    if (front_tiles_q != 0 || dwt_tiles_q != 0 || rate_frames_q != 0 || t2_frames_q != 0 ||
        back_frames_q != 0)
      $display(
          "perf note: work still held at the end (tiles %0d %0d, frames %0d %0d %0d)",
          front_tiles_q,
          dwt_tiles_q,
          rate_frames_q,
          t2_frames_q,
          back_frames_q
      );
  end

endmodule
