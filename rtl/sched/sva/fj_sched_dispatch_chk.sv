// Slot ownership, block tags, job issue and lag-bound checker of the dispatch
// stage
module fj_sched_dispatch_chk
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input slot_state_e  [    NumSlots-1:0]                   state_q,
    input channel_t     [    NumSlots-1:0]                   owner_q,
    input logic         [    NumSlots-1:0][   BlockTagW-1:0] slot_tag_q,
    input logic         [ NumChannels-1:0][CommonCountW-1:0] common_count_q,
    input logic         [ NumChannels-1:0][        CapW-1:0] common_cap,
    input logic                                              grant_pick,
    input channel_t                                          grant_channel,
    input logic         [       SlotW-1:0]                   grant_slot,
    input logic                                              grant_valid,
    input logic                                              grant_ready,
    input logic                                              intake_finish,
    input block_ready_t                                      intake_data_q,
    input logic                                              block_valid,
    input logic                                              block_accept,
    input logic                                              intake_q,
    input logic                                              tag_free,
    input block_ready_t                                      block_data,
    input logic         [NumBlockTags-1:0]                   tag_valid_q,
    input logic         [NumBlockTags-1:0][        JobW-1:0] tag_left_q,
    input logic         [   BlockTagW-1:0]                   tag_next_q,
    input logic                                              issue_q,
    input channel_t                                          issue_channel_q,
    input logic         [       SlotW-1:0]                   issue_slot_q,
    input logic         [      CoderW-1:0]                   issue_coder_q,
    input logic         [   NumCoders-1:0][  CoderJobsW-1:0] coder_jobs_q,
    input logic         [   NumCoders-1:0]                   coder_fetched_q,
    input logic         [   NumCoders-1:0]                   fetched_valid,
    input job_fetched_t [   NumCoders-1:0]                   fetched_data,
    input logic         [   NumCoders-1:0]                   fetch_pending_q,
    input logic                                              fetch1_q,
    input logic         [      CoderW-1:0]                   fetch1_coder_q,
    input job_fetched_t                                      fetch1_report_q,
    input logic         [   NumCoders-1:0]                   job_valid,
    input logic         [   NumCoders-1:0]                   job_ready,
    input job_t         [   NumCoders-1:0]                   job_data,
    input logic                                              done_valid,
    input logic         [      CoderW-1:0]                   done_coder,
    input job_t                                              done_job,
    input logic                                              done1_q,
    input logic         [      CoderW-1:0]                   done1_coder_q,
    input logic         [   BlockTagW-1:0]                   done1_tag_q,
    input logic                                              done_closes,
    input logic                                              close_valid,
    input block_done_t                                       close_block,
    input logic         [ NumChannels-1:0]                   contender,
    input logic         [ NumChannels-1:0]                   eligible,
    input logic         [ NumChannels-1:0]                   winner,
    input logic         [ NumChannels-1:0]                   backlog_q,
    input vtime_t       [ NumChannels-1:0]                   vtime_q,
    input vtime_t       [ NumChannels-1:0]                   finish_q,
    input vtime_t                                            system_q
);

  logic [NumSlots-1:0] slot_held;
  logic [NumSlots-1:0] slot_in;
  logic [NumSlots-1:0][NumCoders*CoderJobs-1:0] slot_coders;
  // Jobs of each coder, from issue to the done report, oldest in entry 0,
  // with their slot and tag and whether their last fetch has been taken
  logic [NumCoders-1:0][CoderJobsW-1:0] coder_count_q;
  logic [NumCoders-1:0][CoderJobs-1:0][SlotW-1:0] coder_slot_q;
  logic [NumCoders-1:0][CoderJobs-1:0][BlockTagW-1:0] coder_tag_q;
  logic [NumCoders-1:0][CoderJobs-1:0] coder_done_fetch_q;
  int unsigned held_count;
  int unsigned granted_q;
  int unsigned freed_q;
  int unsigned tags_count;
  int unsigned tags_taken_q;
  int unsigned tags_released_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign slot_held[s] = state_q[s] != SLOT_FREE;
    assign slot_in[s]   = state_q[s] == SLOT_READY || state_q[s] == SLOT_CODING;
    for (genvar k = 0; k < NumCoders; k++) begin : g_coder
      for (genvar e = 0; e < CoderJobs; e++) begin : g_entry
        assign slot_coders[s][k*CoderJobs+e] = coder_count_q[k] > CoderJobsW'(e) &&
            !coder_done_fetch_q[k][e] && coder_slot_q[k][e] == SlotW'(s);
      end
    end

    // A coding slot belongs to exactly one job of one coder that has not had
    // its last fetch taken, and no other slot does
    a_coding_one_coder :
    assert property (@(posedge clk) disable iff (!rst_n) (state_q[s] == SLOT_CODING) == $onehot(
        slot_coders[s]
    ) && (state_q[s] != SLOT_CODING -> slot_coders[s] == '0))
    else $error("%m: slot %0d in state %0d held by coders %b", s, state_q[s], slot_coders[s]);

    // Reserved slots 2c and 2c + 1 belong to channel c only
    if (s < NumReservedSlots) begin : g_reserved
      a_reserved_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_held[s] |-> owner_q[s] == channel_t'(s / 2))
      else $error("%m: reserved slot %0d held by channel %0d", s, owner_q[s]);
    end

    // The block in a slot holds a live tag, and no other slot's block holds
    // the same one
    a_slot_tag_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in[s] |-> 32'(slot_tag_q[s]) < NumBlockTags && tag_valid_q[slot_tag_q[s]])
    else $error("%m: block in slot %0d holds tag %0d, which is not in use", s, slot_tag_q[s]);

    for (genvar j = s + 1; j < NumSlots; j++) begin : g_pair
      a_slot_tag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_in[s] && slot_in[j] |-> slot_tag_q[s] != slot_tag_q[j])
      else $error("%m: slots %0d and %0d both hold tag %0d", s, j, slot_tag_q[s]);
    end
  end

  // An issued job goes behind the jobs its coder holds, its last fetch is
  // taken for the oldest job not yet fetched, and a done takes the oldest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coder_count_q      <= '0;
      coder_done_fetch_q <= '0;
    end else begin
      for (int k = 0; k < NumCoders; k++) begin
        logic [CoderJobsW-1:0] count;
        logic [CoderJobs-1:0][SlotW-1:0] slots;
        logic [CoderJobs-1:0][BlockTagW-1:0] tags;
        logic [CoderJobs-1:0] fetched;
        count   = coder_count_q[k];
        slots   = coder_slot_q[k];
        tags    = coder_tag_q[k];
        fetched = coder_done_fetch_q[k];
        if (fetch1_q && fetch1_coder_q == CoderW'(k)) begin
          if (!fetched[0]) fetched[0] = 1'b1;
          else fetched[1] = 1'b1;
        end
        if (done1_q && done1_coder_q == CoderW'(k)) begin
          slots[0] = slots[1];
          tags[0] = tags[1];
          fetched = {1'b0, fetched[1]};
          count = count - 1'b1;
        end
        if (issue_q && issue_coder_q == CoderW'(k)) begin
          slots[count[0]] = issue_slot_q;
          tags[count[0]] = slot_tag_q[issue_slot_q];
          fetched[count[0]] = 1'b0;
          count = count + 1'b1;
        end
        coder_count_q[k]      <= count;
        coder_slot_q[k]       <= slots;
        coder_tag_q[k]        <= tags;
        coder_done_fetch_q[k] <= fetched;
      end
    end
  end

  // The count of each coder matches its entries, and never passes the two
  // jobs a coder can hold
  for (genvar k = 0; k < NumCoders; k++) begin : g_coder_count
    a_coder_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        coder_jobs_q[k] == coder_count_q[k] && coder_jobs_q[k] <= CoderJobsW'(CoderJobs))
    else $error("%m: coder %0d counts %0d jobs, holds %0d", k, coder_jobs_q[k], coder_count_q[k]);

    // A last fetch report names the coder's oldest job not yet fetched, and
    // the report before it has been taken
    a_fetch_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetched_valid[k] |-> !fetch_pending_q[k] && !(fetch1_q && fetch1_coder_q == CoderW'(k)) &&
        coder_count_q[k] != '0 && (coder_done_fetch_q[k][0] ?
        coder_count_q[k] == CoderJobsW'(2) && !coder_done_fetch_q[k][1] &&
        fetched_data[k].slot == coder_slot_q[k][1] && fetched_data[k].tag == coder_tag_q[k][1] :
        fetched_data[k].slot == coder_slot_q[k][0] && fetched_data[k].tag == coder_tag_q[k][0]))
    else $error("%m: last fetch report from coder %0d for slot %0d", k, fetched_data[k].slot);
  end

  // Nothing lost or duplicated: slots held match grants less frees, and a
  // slot is freed only at the last fetch of its block's last job
  always_comb begin
    held_count = 0;
    for (int s = 0; s < NumSlots; s++) held_count += int'(slot_held[s]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= 0;
      freed_q   <= 0;
    end else begin
      granted_q <= granted_q + int'(grant_pick);
      freed_q   <= freed_q + int'(fetch1_q && fetch1_report_q.last_job);
    end
  end

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == granted_q - freed_q)
  else $error("%m: %0d slots held after %0d grants and %0d frees", held_count, granted_q, freed_q);

  a_fetch_coding :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch1_q |-> state_q[fetch1_report_q.slot] == SLOT_CODING &&
      slot_tag_q[fetch1_report_q.slot] == fetch1_report_q.tag)
  else $error("%m: last fetch of slot %0d, which is not coding", fetch1_report_q.slot);

  // Nothing lost or duplicated: tags in use match tags taken less tags
  // given back, a tag is taken only while free and given back once, with the
  // done report of its block's last job
  always_comb begin
    tags_count = 0;
    for (int t = 0; t < NumBlockTags; t++) tags_count += int'(tag_valid_q[t]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_taken_q    <= 0;
      tags_released_q <= 0;
    end else begin
      tags_taken_q    <= tags_taken_q + int'(intake_finish);
      tags_released_q <= tags_released_q + int'(done_closes);
    end
  end

  a_tags_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) tags_count == tags_taken_q - tags_released_q)
  else
    $error(
        "%m: %0d tags in use after %0d taken and %0d released",
        tags_count,
        tags_taken_q,
        tags_released_q
    );

  a_tag_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_finish |-> 32'(tag_next_q) < NumBlockTags && !tag_valid_q[tag_next_q])
  else $error("%m: block takes tag %0d, which is in use", tag_next_q);

  // The registered accept is high exactly while no block is taken in and a
  // tag is free
  a_accept_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) block_accept == (!intake_q && tag_free))
  else
    $error(
        "%m: block accept %0d with intake %0d and a free tag %0d", block_accept, intake_q, tag_free
    );

  a_done_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      done1_q |-> 32'(done1_tag_q) < NumBlockTags && tag_valid_q[done1_tag_q] &&
      tag_left_q[done1_tag_q] != '0)
  else $error("%m: done report for tag %0d, which is not in use", done1_tag_q);

  // A block closes with the done report of its last job, for its own
  // channel, frame context and tile
  job_t closing_q;

  always_ff @(posedge clk) begin
    if (done_valid) closing_q <= done_job;
  end

  a_close_block :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> $past(
      done1_q
  ) && close_block.channel == $past(
      closing_q.channel
  ) && close_block.context_id == $past(
      closing_q.context_id
  ) && close_block.tile_index == $past(
      closing_q.tile_index
  ))
  else
    $error(
        "%m: block of channel %0d tile %0d closed after the done of channel %0d tile %0d",
        close_block.channel,
        close_block.tile_index,
        $past(
            closing_q.channel
        ),
        $past(
            closing_q.tile_index
        )
    );

  // Each state change starts from the one state it may follow
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_pick |-> state_q[grant_slot] == SLOT_FREE &&
      (grant_slot < SlotW'(NumReservedSlots) ? grant_slot[SlotW-1:1] == SlotW'(grant_channel) :
       common_count_q[grant_channel] < CommonCountW'(common_cap[grant_channel])))
  else $error("%m: grant of slot %0d to channel %0d", grant_slot, grant_channel);

  a_ready_from_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_finish |-> state_q[intake_data_q.slot] == SLOT_FILLING &&
      owner_q[intake_data_q.slot] == intake_data_q.channel)
  else $error("%m: block ready for slot %0d, not filling for its channel", intake_data_q.slot);

  a_block_for_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid && block_accept |-> state_q[block_data.slot] == SLOT_FILLING &&
      owner_q[block_data.slot] == block_data.channel && block_data.job_count <= JobW'(MaxJobs))
  else
    $error(
        "%m: block_ready names slot %0d, not filling for channel %0d",
        block_data.slot,
        block_data.channel
    );

  // A job is issued to a coder whose job register is empty, and which holds
  // no job or one whose last fetch has been taken
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_q |-> state_q[issue_slot_q] == SLOT_READY &&
      coder_jobs_q[issue_coder_q] < CoderJobsW'(CoderJobs) && !job_valid[issue_coder_q] &&
      (coder_jobs_q[issue_coder_q] == '0 || coder_fetched_q[issue_coder_q]))
  else
    $error(
        "%m: job of slot %0d issued from state %0d to coder %0d holding %0d jobs",
        issue_slot_q,
        state_q[issue_slot_q],
        issue_coder_q,
        coder_jobs_q[issue_coder_q]
    );

  // A done names the oldest job its coder holds, once its last fetch has
  // been taken
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> coder_count_q[done_coder] != '0 && coder_done_fetch_q[done_coder][0] &&
      done_job.tag == coder_tag_q[done_coder][0])
  else
    $error("%m: done from coder %0d for tag %0d that it does not hold", done_coder, done_job.tag);

  // A job goes to its slot's owner, and is marked last exactly when its block
  // has no job after it. Jobs left per slot are counted from the ports.
  logic [NumSlots-1:0][JobW-1:0] jobs_left_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_left_q <= '0;
    end else begin
      for (int k = 0; k < NumCoders; k++) begin
        if (job_valid[k] && job_ready[k]) begin
          jobs_left_q[job_data[k].slot] <= jobs_left_q[job_data[k].slot] - 1'b1;
        end
      end
      if (block_valid && block_accept) begin
        jobs_left_q[block_data.slot] <= block_data.job_count == '0 ? JobW'(1) : block_data.job_count;
      end
    end
  end

  for (genvar k = 0; k < NumCoders; k++) begin : g_job_owner
    a_job_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[k] |-> job_data[k].channel == owner_q[job_data[k].slot] &&
        job_data[k].last_job == (jobs_left_q[job_data[k].slot] == JobW'(1)))
    else
      $error(
          "%m: job to coder %0d for slot %0d has channel %0d last %0d, %0d jobs left",
          k,
          job_data[k].slot,
          job_data[k].channel,
          job_data[k].last_job,
          jobs_left_q[job_data[k].slot]
      );
  end

  // Common slots held by a channel match its count and its cap
  for (genvar c = 0; c < NumChannels; c++) begin : g_common
    int unsigned common_held;
    always_comb begin
      common_held = 0;
      for (int s = NumReservedSlots; s < NumSlots; s++) begin
        common_held += int'(slot_held[s] && owner_q[s] == channel_t'(c));
      end
    end

    a_common_count :
    assert property (@(posedge clk) disable iff (!rst_n) common_held == int'(common_count_q[c]))
    else
      $error(
          "%m: channel %0d holds %0d common slots, counted %0d", c, common_held, common_count_q[c]
      );
  end

  // Lag bound: every channel's virtual start stays within LagAhead past the
  // system virtual time and within LagBehind before it (proved at the small
  // size by the formal harness)
  for (genvar c = 0; c < NumChannels; c++) begin : g_lag
    a_lag_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) vtime_within(
        vtime_q[c], system_q, VtimeW'(LagAhead)
    ))
    else $error("%m: channel %0d starts at %0d, system virtual time %0d", c, vtime_q[c], system_q);

    a_lag_behind :
    assert property (@(posedge clk) disable iff (!rst_n) vtime_within(
        system_q, vtime_q[c], VtimeW'(LagBehind)
    ))
    else $error("%m: channel %0d starts at %0d, system virtual time %0d", c, vtime_q[c], system_q);
  end

  // Idle and backlogged channels. A channel with a block ready or in a coder
  // is backlogged, and an unserved backlogged channel keeps its start unless
  // it is more than KeepBehind behind the system virtual time. An idle one is
  // raised to the system virtual time. The cycle before is kept in registers
  // cleared by reset, so that no check spans a reset.
  for (genvar c = 0; c < NumChannels; c++) begin : g_backlog
    logic   holds_block;
    logic   served;
    logic   held_q;
    logic   keeps_q;
    logic   idle_q;
    vtime_t start_q;
    vtime_t system_before_q;

    always_comb begin
      holds_block = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        holds_block |= owner_q[s] == channel_t'(c) &&
            (state_q[s] == SLOT_READY || state_q[s] == SLOT_CODING);
      end
    end
    assign served = issue_q && issue_channel_q == channel_t'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q  <= 1'b0;
        keeps_q <= 1'b0;
        idle_q  <= 1'b0;
      end else begin
        held_q <= holds_block;
        keeps_q <= backlog_q[c] && !served && !vtime_before(
            vtime_q[c], system_q - VtimeW'(KeepBehind)
        );
        idle_q <= !backlog_q[c] && !served;
      end
      start_q         <= vtime_q[c];
      system_before_q <= system_q;
    end

    a_block_backlogged :
    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> backlog_q[c])
    else $error("%m: channel %0d holds a block but is not backlogged", c);

    a_backlog_keeps_start :
    assert property (@(posedge clk) disable iff (!rst_n) keeps_q |-> vtime_q[c] == start_q)
    else $error("%m: backlogged channel %0d lost its start %0d", c, start_q);

    a_idle_raised :
    assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> !vtime_before(
        vtime_q[c], system_before_q
    ))
    else $error("%m: idle channel %0d starts at %0d, behind %0d", c, vtime_q[c], system_before_q);
  end

  // WF2Q+ decision: the winner's start is not ahead of the system virtual
  // time, unless no contender starts earlier, and no eligible channel
  // finishes earlier. The order was taken from the times of the cycle before.
  for (genvar w = 0; w < NumChannels; w++) begin : g_decision
    for (genvar i = 0; i < NumChannels; i++) begin : g_other
      if (i != w) begin : g_pair
        a_eligible_start :
        assert property (@(posedge clk) disable iff (!rst_n)
            winner[w] && contender[i] && vtime_before(
            $past(system_q), $past(vtime_q[w])
        ) |-> !vtime_before(
            $past(vtime_q[i]), $past(vtime_q[w])
        ))
        else $error("%m: channel %0d served ahead of the system virtual time", w);

        a_earliest_finish :
        assert property (@(posedge clk) disable iff (!rst_n)
            winner[w] && eligible[i] |-> !vtime_before(
            $past(finish_q[i]), $past(finish_q[w])
        ))
        else $error("%m: channel %0d served ahead of channel %0d with an earlier finish", w, i);
      end
    end
  end

  // Grant and job outputs hold until taken
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=> grant_valid)
  else $error("%m: slot grant dropped");

  for (genvar k = 0; k < NumCoders; k++) begin : g_job
    a_job_held :
    assert property (@(posedge clk) disable iff (!rst_n) job_valid[k] && !job_ready[k] |=>
        job_valid[k])
    else $error("%m: job to coder %0d dropped", k);
  end

endmodule
