// Scheduler of Firth-J2K. It starts frames round robin among the channels
// that may start one, and hands each started frame to its channel's walker,
// which checks it and offers its tiles. Admission reserves scratch space for
// each tile, dispatch keeps the block slots and feeds the coders by weighted
// fair queuing, and the frame counters here report a frame once its last
// block is coded and free its context when the output stage is done with it.
module fj_sched
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
          fj_csr_sched_if.sched                   csr,
          fj_ctx_rd_if.reader                     ctx_rd,
          fj_stream_if.src                        tile_out,
          fj_stream_if.src                        completion,
    input logic                 [NumChannels-1:0] slot_request,
          fj_stream_if.src                        slot_grant,
          fj_pulse_if.dst                         readback_done,
          fj_stream_if.dst                        block_ready,
          fj_stream_if.src                        job          [       NumCoders],
          fj_pulse_if.dst                         fetched      [       NumCoders],
          fj_alloc_if.sched                       alloc,
          fj_stream_if.src                        frame_coded,
          fj_pulse_if.dst                         tile_written,
          fj_pulse_if.dst                         frame_done,
          fj_pulse_if.dst                         poison       [NumPoisonSources]
);

  localparam int unsigned NumFrames = NumChannels * NumContexts;
  localparam int unsigned FrameW = ChannelW + ContextW;

  // The context picks, the counts of frames in flight and the start order of
  // frame reports are written for two frame contexts per channel
  if (NumContexts != 2 || ContextW != 1) begin : g_two_contexts
    $error("fj_sched expects two frame contexts per channel");
  end

  typedef enum logic [1:0] {
    START_IDLE,
    START_WAIT,
    START_GAP
  } start_state_e;

  // Frame contexts
  ctx_state_e   [       NumFrames-1:0]                   frame_state_q;
  logic         [       NumFrames-1:0][ FrameBlockW-1:0] blocks_left_q;
  logic         [       NumFrames-1:0][  TileIndexW-1:0] tile_count_q;
  logic         [       NumFrames-1:0][  TileIndexW-1:0] tiles_written_q;
  addr_t        [       NumFrames-1:0]                   coded_base_q;
  addr_t        [       NumFrames-1:0]                   coded_amount_q;
  logic         [       NumFrames-1:0]                   coded_held_q;
  logic         [       NumFrames-1:0]                   poison_q;
  logic         [     NumChannels-1:0]                   newest_q;
  logic         [     NumChannels-1:0][     SettleW-1:0] settle_q;
  logic         [     NumChannels-1:0][ QueueCountW-1:0] in_flight;
  logic         [     NumChannels-1:0]                   context_free;

  // Frame start
  start_state_e                                          start_state_q;
  logic         [     NumChannels-1:0]                   start_eligible;
  logic         [     NumChannels-1:0]                   start_request;
  logic                                                  start_pick;
  // Only the index of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     NumChannels-1:0]                   start_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_t                                              start_pick_channel;
  channel_t                                              start_channel_q;
  context_t                                              start_context_q;
  logic                                                  start_fire;

  // Walkers
  logic         [     NumChannels-1:0]                   setup_valid;
  context_t     [     NumChannels-1:0]                   setup_context;
  logic         [     NumChannels-1:0]                   setup_take;
  logic         [     NumChannels-1:0]                   read_request;
  logic         [     NumChannels-1:0]                   read_grant;
  logic         [     NumChannels-1:0]                   walker_req_valid;
  context_t     [     NumChannels-1:0]                   walker_req_context;
  logic         [     NumChannels-1:0][ContextWordW-1:0] walker_req_word;
  logic         [     NumChannels-1:0]                   fail_valid;
  context_t     [     NumChannels-1:0]                   fail_context;
  logic         [     NumChannels-1:0][            31:0] fail_tag;
  logic         [     NumChannels-1:0]                   fail_taken;
  logic         [     NumChannels-1:0]                   frame_ready;
  context_t     [     NumChannels-1:0]                   frame_context;
  logic         [     NumChannels-1:0][ FrameBlockW-1:0] frame_blocks;
  logic         [     NumChannels-1:0][  TileIndexW-1:0] frame_tiles;
  logic         [     NumChannels-1:0]                   frame_admitted;
  logic         [     NumChannels-1:0]                   offer_valid;
  tile_offer_t  [     NumChannels-1:0]                   offer;
  logic         [     NumChannels-1:0]                   offer_take;
  logic         [     NumChannels-1:0][     WeightW-1:0] weight;
  logic         [     NumChannels-1:0][        CapW-1:0] common_cap;
  logic         [     NumChannels-1:0][      RecipW-1:0] recip_q;
  logic         [      WeightSumW-1:0]                   weight_total;
  logic         [      WeightSumW-1:0]                   weight_sum_q;
  logic         [          RecipW-1:0]                   sum_recip_q;
  ring_cfg_t    [     NumChannels-1:0]                   ring;

  // Frame-context read session
  logic                                                  session_q;
  channel_t                                              session_owner_q;
  logic                                                  session_pick;
  // Only the index of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     NumChannels-1:0]                   session_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_t                                              session_channel;

  // CONFIG completions
  logic                                                  config_valid_q;
  completion_t                                           config_q;
  logic         [          FrameW-1:0]                   config_frame_q;
  logic                                                  config_pick;
  logic         [     NumChannels-1:0]                   config_onehot;
  channel_t                                              config_channel;
  logic                                                  config_fire;

  // Admission and tile table
  logic                                                  open_valid;
  channel_t                                              open_channel;
  context_t                                              open_context;
  logic         [      TileIndexW-1:0]                   open_tile;
  addr_t                                                 open_pointer;
  logic         [     BlockIndexW-1:0]                   open_blocks;
  logic                                                  reserve_valid;
  channel_t                                              reserve_channel;
  context_t                                              reserve_context;
  addr_t                                                 reserve_base;
  addr_t                                                 reserve_amount;
  logic         [     NumChannels-1:0][ TileEntries-1:0] entry_busy;
  logic                                                  release_a_valid;
  channel_t                                              release_a_channel;
  addr_t                                                 release_a_amount;
  logic                                                  release_b_valid;
  channel_t                                              release_b_channel;
  addr_t                                                 release_b_amount;
  logic                                                  release_a_valid_q;
  channel_t                                              release_a_channel_q;
  addr_t                                                 release_a_amount_q;
  logic                                                  release_b_valid_q;
  channel_t                                              release_b_channel_q;
  addr_t                                                 release_b_amount_q;
  tile_cmd_t                                             tile_data;
  // Coefficient space goes back in order, so only the channel is needed
  /* verilator lint_off UNUSEDSIGNAL */
  tile_ref_t                                             readback_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  // Dispatch
  logic         [       NumCoders-1:0]                   fetched_valid;
  job_fetched_t [       NumCoders-1:0]                   fetched_data;
  logic         [       NumCoders-1:0]                   job_valid;
  logic         [       NumCoders-1:0]                   job_ready;
  job_t         [       NumCoders-1:0]                   job_data;
  slot_grant_t                                           grant_data;
  logic                                                  close_valid;
  block_done_t                                           close_block;

  // Frame reports
  logic         [       NumFrames-1:0]                   coded_pending;
  logic                                                  coded_pick;
  // Only the index of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       NumFrames-1:0]                   coded_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          FrameW-1:0]                   coded_frame;
  logic                                                  coded_valid_q;
  frame_coded_t                                          coded_q;
  // The tile index of a written tile is not needed, only its count
  /* verilator lint_off UNUSEDSIGNAL */
  tile_ref_t                                             written_ref;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_ref_t                                            done_ref;
  logic         [          FrameW-1:0]                   written_frame;
  logic         [          FrameW-1:0]                   done_frame;
  logic         [NumPoisonSources-1:0]                   poison_valid;
  frame_ref_t   [NumPoisonSources-1:0]                   poison_ref;

  // -------------------------------------------------------------------------
  // Frame start

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel_state
    assign context_free[c] = frame_state_q[{channel_t'(c), 1'b0}] == CTX_FREE ||
        frame_state_q[{channel_t'(c), 1'b1}] == CTX_FREE;
    assign in_flight[c] = QueueCountW'(frame_state_q[{channel_t'(c), 1'b0}] != CTX_FREE) +
        QueueCountW'(frame_state_q[{channel_t'(c), 1'b1}] != CTX_FREE);
    assign start_eligible[c] = csr.enable[c] && csr.desc_count[c] != '0 && context_free[c] &&
        (QueueCountW + 1)'(csr.compl_count[c]) + (QueueCountW + 1)'(in_flight[c]) <
        (QueueCountW + 1)'(ComplDepth) && settle_q[c] == '0;
  end

  assign start_request = start_eligible & {NumChannels{start_state_q == START_IDLE}};

  fj_rr_arb #(
      .N(NumChannels)
  ) u_start_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (start_request),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(start_pick),
      .grant      (start_onehot),
      .grant_index(start_pick_channel)
  );

  assign start_fire = start_state_q == START_WAIT && csr.start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_state_q   <= START_IDLE;
      start_channel_q <= '0;
      start_context_q <= '0;
    end else begin
      case (start_state_q)
        START_IDLE: begin
          if (start_pick) begin
            start_state_q   <= START_WAIT;
            start_channel_q <= start_pick_channel;
            start_context_q <= frame_state_q[{start_pick_channel, 1'b0}] == CTX_FREE ? 1'b0 : 1'b1;
          end
        end
        // The descriptor count and the frames in flight move with the
        // handshake, so one cycle passes before the next pick
        START_WAIT: if (csr.start_ready) start_state_q <= START_GAP;
        default:    start_state_q <= START_IDLE;
      endcase
    end
  end

  assign csr.start_valid      = start_state_q == START_WAIT;
  assign csr.start_channel    = start_channel_q;
  assign csr.start_context    = start_context_q;
  assign csr.frames_in_flight = in_flight;

  // -------------------------------------------------------------------------
  // Walkers

  for (genvar c = 0; c < NumChannels; c++) begin : g_walker
    logic both_started;
    logic first_started;
    assign first_started = frame_state_q[{channel_t'(c), 1'b0}] == CTX_STARTED;
    assign both_started = first_started && frame_state_q[{channel_t'(c), 1'b1}] == CTX_STARTED;
    assign setup_valid[c] = first_started || frame_state_q[{channel_t'(c), 1'b1}] == CTX_STARTED;
    assign setup_context[c] = both_started ? !newest_q[c] : !first_started;
    assign read_grant[c] = session_q && session_owner_q == channel_t'(c);

    fj_sched_walker u_walker (
        .clk            (clk),
        .rst_n          (rst_n),
        .setup_valid    (setup_valid[c]),
        .setup_context  (setup_context[c]),
        .setup_take     (setup_take[c]),
        .read_request   (read_request[c]),
        .read_grant     (read_grant[c]),
        .ctx_req_valid  (walker_req_valid[c]),
        .ctx_req_ready  (ctx_rd.req_ready && read_grant[c]),
        .ctx_req_context(walker_req_context[c]),
        .ctx_req_word   (walker_req_word[c]),
        .ctx_rsp_valid  (ctx_rd.rsp_valid && read_grant[c]),
        .ctx_rsp_data   (ctx_rd.rsp_data),
        .fail_valid     (fail_valid[c]),
        .fail_context   (fail_context[c]),
        .fail_tag       (fail_tag[c]),
        .fail_taken     (fail_taken[c]),
        .frame_ready    (frame_ready[c]),
        .frame_context  (frame_context[c]),
        .frame_blocks   (frame_blocks[c]),
        .frame_tiles    (frame_tiles[c]),
        .frame_admitted (frame_admitted[c]),
        .offer_valid    (offer_valid[c]),
        .offer          (offer[c]),
        .offer_take     (offer_take[c]),
        .weight         (weight[c]),
        .common_cap     (common_cap[c]),
        .ring           (ring[c])
    );
  end

  // One walker at a time owns the frame-context port, from its first request
  // to its last response
  fj_rr_arb #(
      .N(NumChannels)
  ) u_session_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request & {NumChannels{!session_q}}),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(session_pick),
      .grant      (session_onehot),
      .grant_index(session_channel)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_q       <= 1'b0;
      session_owner_q <= '0;
    end else if (session_pick) begin
      session_q       <= 1'b1;
      session_owner_q <= session_channel;
    end else if (session_q && !read_request[session_owner_q]) begin
      session_q <= 1'b0;
    end
  end

  assign ctx_rd.req_valid   = session_q && walker_req_valid[session_owner_q];
  assign ctx_rd.req_channel = session_owner_q;
  assign ctx_rd.req_context = walker_req_context[session_owner_q];
  assign ctx_rd.req_word    = walker_req_word[session_owner_q];

  // -------------------------------------------------------------------------
  // CONFIG completions, at the output ring's write pointer

  fj_rr_arb #(
      .N(NumChannels)
  ) u_config_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fail_valid & {NumChannels{!config_valid_q}}),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(config_pick),
      .grant      (config_onehot),
      .grant_index(config_channel)
  );

  assign fail_taken  = config_onehot & {NumChannels{config_pick}};
  assign config_fire = config_valid_q && completion.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) config_valid_q <= 1'b0;
    else if (config_pick) config_valid_q <= 1'b1;
    else if (completion.ready) config_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (config_pick) begin
      config_q.channel        <= config_channel;
      config_q.tag            <= fail_tag[config_channel];
      config_q.offset         <= csr.write_pointer[config_channel];
      config_q.length         <= '0;
      config_q.status         <= STATUS_CONFIG;
      config_q.coder_overflow <= 1'b0;
      config_q.clip           <= 1'b0;
      config_frame_q          <= {config_channel, fail_context[config_channel]};
    end
  end

  assign completion.valid = config_valid_q && rst_n;
  assign completion.data = config_q;

  // -------------------------------------------------------------------------
  // Admission, tile table and dispatch

  assign readback_tile = tile_ref_t'(readback_done.data);

  fj_sched_admit u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .offer_valid      (offer_valid),
      .offer            (offer),
      .offer_take       (offer_take),
      .ring             (ring),
      .entry_busy       (entry_busy),
      .tile_valid       (tile_out.valid),
      .tile_ready       (tile_out.ready),
      .tile_data        (tile_data),
      .open_valid       (open_valid),
      .open_channel     (open_channel),
      .open_context     (open_context),
      .open_tile        (open_tile),
      .open_pointer     (open_pointer),
      .open_blocks      (open_blocks),
      .reserve_valid    (reserve_valid),
      .reserve_channel  (reserve_channel),
      .reserve_context  (reserve_context),
      .reserve_base     (reserve_base),
      .reserve_amount   (reserve_amount),
      .readback_valid   (readback_done.valid),
      .readback_channel (readback_tile.channel),
      .release_a_valid  (release_a_valid_q),
      .release_a_channel(release_a_channel_q),
      .release_a_amount (release_a_amount_q),
      .release_b_valid  (release_b_valid_q),
      .release_b_channel(release_b_channel_q),
      .release_b_amount (release_b_amount_q)
  );

  assign tile_out.data = tile_data;

  fj_sched_alloc u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (open_valid),
      .open_channel(open_channel),
      .open_context(open_context),
      .open_tile   (open_tile),
      .open_pointer(open_pointer),
      .open_blocks (open_blocks),
      .close_valid (close_valid),
      .close_block (close_block),
      .req_valid   (alloc.req_valid),
      .req_ready   (alloc.req_ready),
      .req_channel (alloc.req_channel),
      .req_context (alloc.req_context),
      .req_tile    (alloc.req_tile),
      .req_bytes   (alloc.req_bytes),
      .rsp_valid   (alloc.rsp_valid),
      .rsp_addr    (alloc.rsp_addr),
      .entry_busy  (entry_busy)
  );

  // Weight sum of every channel for the system virtual time of dispatch.
  // Weights change only at frame start, so two register stages are harmless.
  always_comb begin
    weight_total = '0;
    for (int c = 0; c < NumChannels; c++) weight_total = weight_total + WeightSumW'(weight[c]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_sum_q <= '0;
      sum_recip_q  <= '0;
    end else begin
      weight_sum_q <= weight_total;
      sum_recip_q  <= weight_sum_recip(weight_sum_q);
    end
  end

  // Each channel's reciprocal is registered too, which keeps the table out of
  // the charge multiply
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) recip_q[c] <= weight_recip(weight[c]);
    end
  end

  fj_sched_dispatch u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .common_cap   (common_cap),
      .recip        (recip_q),
      .sum_recip    (sum_recip_q),
      .slot_request (slot_request),
      .grant_valid  (slot_grant.valid),
      .grant_ready  (slot_grant.ready),
      .grant_data   (grant_data),
      .block_valid  (block_ready.valid),
      .block_accept (block_ready.ready),
      .block_data   (block_ready_t'(block_ready.data)),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .fetched_valid(fetched_valid),
      .fetched_data (fetched_data),
      .done_valid   (alloc.done_valid),
      .done_ready   (alloc.done_ready),
      .done_coder   (alloc.done_coder),
      .done_job     (alloc.done_job),
      .done_error   (alloc.done_error),
      .close_valid  (close_valid),
      .close_block  (close_block)
  );

  assign slot_grant.data = grant_data;

  for (genvar k = 0; k < NumCoders; k++) begin : g_job
    assign job[k].valid = job_valid[k];
    assign job[k].data = job_data[k];
    assign job_ready[k] = job[k].ready;
    assign fetched_valid[k] = fetched[k].valid;
    assign fetched_data[k] = job_fetched_t'(fetched[k].data);
  end

  for (genvar i = 0; i < NumPoisonSources; i++) begin : g_poison
    assign poison_valid[i] = poison[i].valid;
    assign poison_ref[i]   = frame_ref_t'(poison[i].data);
  end

  // -------------------------------------------------------------------------
  // Frame reports

  // A channel's frames go to rate control in the order they started, so the
  // newer context waits while the older one is still being walked or coded.
  // With two contexts per channel the older frame is the other context.
  for (genvar f = 0; f < NumFrames; f++) begin : g_coded_pending
    localparam int unsigned Channel = f / NumContexts;
    localparam int unsigned Context = f % NumContexts;
    logic older_open;
    assign older_open = newest_q[Channel] == context_t'(Context) &&
        frame_state_q[{channel_t'(Channel), !context_t'(Context)}] inside
        {CTX_STARTED, CTX_SETUP, CTX_ADMIT, CTX_CODING};
    assign coded_pending[f] = frame_state_q[f] == CTX_CODING && blocks_left_q[f] == '0 &&
        !older_open;
  end

  fj_rr_arb #(
      .N(NumFrames)
  ) u_coded_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (coded_pending & {NumFrames{!coded_valid_q}}),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(coded_pick),
      .grant      (coded_onehot),
      .grant_index(coded_frame)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) coded_valid_q <= 1'b0;
    else if (coded_pick) coded_valid_q <= 1'b1;
    else if (frame_coded.ready) coded_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (coded_pick) begin
      coded_q.channel    <= coded_frame[FrameW-1:ContextW];
      coded_q.context_id <= coded_frame[ContextW-1:0];
      coded_q.tile_count <= tile_count_q[coded_frame];
      coded_q.coded_base <= coded_base_q[coded_frame];
      coded_q.poisoned   <= poison_q[coded_frame];
    end
  end

  assign frame_coded.valid = coded_valid_q && rst_n;
  assign frame_coded.data = coded_q;

  assign written_ref = tile_ref_t'(tile_written.data);
  assign done_ref = frame_ref_t'(frame_done.data);
  assign written_frame = {written_ref.channel, written_ref.context_id};
  assign done_frame = {done_ref.channel, done_ref.context_id};

  // Coded space goes back when the frame's last tile is written, or at the
  // frame's done if that comes first
  assign release_a_valid = tile_written.valid && coded_held_q[written_frame] &&
      tiles_written_q[written_frame] + 1'b1 == tile_count_q[written_frame];
  assign release_a_channel = written_frame[FrameW-1:ContextW];
  assign release_a_amount = coded_amount_q[written_frame];
  assign release_b_valid = frame_done.valid && coded_held_q[done_frame] &&
      !(release_a_valid && written_frame == done_frame);
  assign release_b_channel = done_frame[FrameW-1:ContextW];
  assign release_b_amount = coded_amount_q[done_frame];

  // Coded space is given back a cycle after the report, which keeps the
  // report's lookups out of the ring's used-space sum. Holding space a cycle
  // longer only delays a later admission.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_a_valid_q <= 1'b0;
      release_b_valid_q <= 1'b0;
    end else begin
      release_a_valid_q <= release_a_valid;
      release_b_valid_q <= release_b_valid;
    end
  end

  always_ff @(posedge clk) begin
    release_a_channel_q <= release_a_channel;
    release_a_amount_q  <= release_a_amount;
    release_b_channel_q <= release_b_channel;
    release_b_amount_q  <= release_b_amount;
  end

  // -------------------------------------------------------------------------
  // Frame context state

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state_q   <= {NumFrames{CTX_FREE}};
      blocks_left_q   <= '0;
      tile_count_q    <= '0;
      tiles_written_q <= '0;
      coded_held_q    <= '0;
      poison_q        <= '0;
      newest_q        <= '0;
      settle_q        <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (settle_q[c] != '0) settle_q[c] <= settle_q[c] - 1'b1;
      end

      // started
      if (start_fire) begin
        frame_state_q[{start_channel_q, start_context_q}] <= CTX_STARTED;
        tiles_written_q[{start_channel_q, start_context_q}] <= '0;
        poison_q[{start_channel_q, start_context_q}] <= 1'b0;
        newest_q[start_channel_q] <= start_context_q;
      end

      // walker steps
      for (int c = 0; c < NumChannels; c++) begin
        if (setup_take[c]) frame_state_q[{channel_t'(c), setup_context[c]}] <= CTX_SETUP;
        if (fail_taken[c]) frame_state_q[{channel_t'(c), fail_context[c]}] <= CTX_FAIL;
        if (frame_ready[c]) begin
          frame_state_q[{channel_t'(c), frame_context[c]}] <= CTX_ADMIT;
          blocks_left_q[{channel_t'(c), frame_context[c]}] <= frame_blocks[c];
          tile_count_q[{channel_t'(c), frame_context[c]}]  <= frame_tiles[c];
        end
        if (frame_admitted[c]) frame_state_q[{channel_t'(c), offer[c].context_id}] <= CTX_CODING;
      end

      // rejected frame reported
      if (config_fire) begin
        frame_state_q[config_frame_q] <= CTX_FREE;
        settle_q[config_frame_q[FrameW-1:ContextW]] <= SettleW'(StartSettleCycles);
      end

      // coded space of the frame
      if (reserve_valid) coded_held_q[{reserve_channel, reserve_context}] <= 1'b1;
      if (release_a_valid) coded_held_q[written_frame] <= 1'b0;
      if (release_b_valid) coded_held_q[done_frame] <= 1'b0;
      if (tile_written.valid)
        tiles_written_q[written_frame] <= tiles_written_q[written_frame] + 1'b1;

      // blocks coded
      if (close_valid) begin
        blocks_left_q[{
          close_block.channel, close_block.context_id
        }] <= blocks_left_q[{close_block.channel, close_block.context_id}] - 1'b1;
        if (close_block.error) poison_q[{close_block.channel, close_block.context_id}] <= 1'b1;
      end
      for (int i = 0; i < NumPoisonSources; i++) begin
        if (poison_valid[i]) poison_q[{poison_ref[i].channel, poison_ref[i].context_id}] <= 1'b1;
      end

      // frame reported to rate control, and done at the output
      if (coded_pick) frame_state_q[coded_frame] <= CTX_CODED;
      if (frame_done.valid) begin
        frame_state_q[done_frame] <= CTX_FREE;
        settle_q[done_frame[FrameW-1:ContextW]] <= SettleW'(StartSettleCycles);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve_valid) begin
      coded_base_q[{reserve_channel, reserve_context}]   <= reserve_base;
      coded_amount_q[{reserve_channel, reserve_context}] <= reserve_amount;
    end
  end

endmodule
