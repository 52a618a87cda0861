// Formal harness of the dispatch stage at the small size
//
// The inputs are free within the slot and coder contracts. A shadow of every
// slot and block tag is kept from the ports alone (grant taken, block
// accepted, job taken, last fetch reported, done), and the properties are
// single-expression assertions on it and on the unit's own state.

// An ownership property is asserted in the ownership proof. The lag proof
// takes the candidates of the unit as free inputs, so it needs only the rule
// by which a candidate stays, which is asserted there and assumed here.
`define FJ_OWN(name, expr) if (ProveOwnership) assert (expr)
`define FJ_KEEP(name, expr) if (ProveOwnership) assert (expr); else assume (expr)

module fj_sched_dispatch_formal
  import fj_pkg::*;
  import fj_sched_pkg::*;
#(
    // Ownership is proved, or left out of the lag proof
    parameter bit ProveOwnership = 1'b1,
    parameter bit ProveLag = 1'b1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic         [NumChannels-1:0][  CapW-1:0] common_cap,
    input logic         [NumChannels-1:0][RecipW-1:0] recip,
    input logic         [     RecipW-1:0]             sum_recip,
    input logic         [NumChannels-1:0][       3:0] weight,
    input logic         [NumChannels-1:0]             slot_request,
    input logic                                       grant_ready,
    input logic                                       block_valid,
    input block_ready_t                               block_data,
    input logic         [  NumCoders-1:0]             job_ready,
    input logic         [  NumCoders-1:0]             fetched_valid,
    input logic                                       done_valid,
    input logic         [     CoderW-1:0]             done_coder,
    input logic                                       done_error
);

  // The proofs are stated for this size only
  if (NumChannels != 2 || NumSlots != 6 || NumCoders != 2 || MaxJobs != 2 || NumBlockTags != 8 ||
      WorkW != (ProveLag ? 1 : 2) || RecipW != 4 || VtimeW != (ProveLag ? 6 : 8) ||
      DispatchCostShift != 0)
  begin : g_size
    $error("formal harness expects the small package");
  end

  logic grant_valid;
  slot_grant_t grant_data;
  logic block_accept;
  logic [NumCoders-1:0] job_valid;
  job_t [NumCoders-1:0] job_data;
  job_fetched_t [NumCoders-1:0] fetched_data;
  logic done_ready;
  logic close_valid;
  block_done_t close_block;

  // Shadow state from the ports alone. A coder holds up to two jobs, reports
  // their last fetches and their dones in the order it took them, oldest in
  // entry 0.
  slot_state_e [NumSlots-1:0] shadow_q;
  channel_t [NumSlots-1:0] owner_q;
  logic [NumSlots-1:0] jobs_left_q;
  logic [NumSlots-1:0] issued_q;
  logic [NumSlots-1:0][BlockTagW-1:0] slot_tag_q;
  context_t [NumSlots-1:0] slot_context_q;
  logic [NumSlots-1:0][TileIndexW-1:0] slot_tile_q;
  logic [NumCoders-1:0][CoderJobsW-1:0] holds_q;
  job_t [NumCoders-1:0][CoderJobs-1:0] held_job_q;
  logic [NumCoders-1:0][CoderJobs-1:0] held_fetched_q;
  logic [NumCoders-1:0][CoderJobs-1:0] held_taken_q;
  logic [NumBlockTags-1:0] tag_live_q;
  logic [NumBlockTags-1:0][JobW-1:0] tag_left_q;
  channel_t [NumBlockTags-1:0] tag_channel_q;
  context_t [NumBlockTags-1:0] tag_context_q;
  logic [NumBlockTags-1:0][TileIndexW-1:0] tag_tile_q;

  // The job whose last fetch a coder reports: its oldest one not reported
  logic [NumCoders-1:0] fetch_entry;

  for (genvar k = 0; k < NumCoders; k++) begin : g_fetch
    assign fetch_entry[k] = held_fetched_q[k][0];
    assign fetched_data[k].slot = held_job_q[k][fetch_entry[k]].slot;
    assign fetched_data[k].tag = held_job_q[k][fetch_entry[k]].tag;
    assign fetched_data[k].last_job = held_job_q[k][fetch_entry[k]].last_job;
  end

  fj_sched_dispatch u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .common_cap   (common_cap),
      .recip        (recip),
      .sum_recip    (sum_recip),
      .slot_request (slot_request),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant_data   (grant_data),
      .block_valid  (block_valid),
      .block_accept (block_accept),
      .block_data   (block_data),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_data     (job_data),
      .fetched_valid(fetched_valid),
      .fetched_data (fetched_data),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_coder   (done_coder),
      .done_job     (held_job_q[done_coder][0]),
      .done_error   (done_error),
      .close_valid  (close_valid),
      .close_block  (close_block)
  );

  // The proof starts in reset; this initial value exists only in the harness
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  // Environment
  always_comb begin
    if (first_q) assume (!rst_n);

    // a ready block names a slot its channel is filling, with one or two jobs
    if (block_valid && ProveOwnership) begin
      assume (block_data.slot < SlotW'(NumSlots));
      assume (shadow_q[block_data.slot] == SLOT_FILLING);
      assume (owner_q[block_data.slot] == block_data.channel);
      assume (block_data.job_count >= JobW'(1) && block_data.job_count <= JobW'(MaxJobs));
    end

    // A coder reports the last fetch of a job it holds once, and done only
    // for its oldest job after that job's report has been taken. In the
    // coders the done follows the last fetch by the scan, the drain and the
    // write responses, far more than the scheduler takes for the report.
    for (int k = 0; k < NumCoders; k++) begin
      if (fetched_valid[k] && ProveOwnership)
        assume (holds_q[k] > CoderJobsW'(fetch_entry[k]) && !held_fetched_q[k][fetch_entry[k]]);
    end
    if (done_valid && ProveOwnership)
      assume (holds_q[done_coder] != '0 && held_taken_q[done_coder][0]);

    // caps within the common pool, and a nonzero reciprocal of the weight
    for (int c = 0; c < NumChannels; c++) begin
      assume (common_cap[c] <= CapW'(NumCommonSlots));
      assume (recip[c] != '0);
    end

    // For the lag bound the reciprocals are those of the weights 1, 2, 4 or
    // 8 at this size (8 / weight), and the sum's is rounded down as the
    // weight table does
    if (ProveLag) begin
      for (int c = 0; c < NumChannels; c++) begin
        assume (weight[c] == 4'd1 || weight[c] == 4'd2 || weight[c] == 4'd4 || weight[c] == 4'd8);
        assume (recip[c] == RecipW'(4'd8 / weight[c]));
      end
      assume (sum_recip == RecipW'(5'd8 / (5'(weight[0]) + 5'(weight[1]))));
    end
  end

  // Channel settings hold between frames
  always_ff @(posedge clk) begin
    if (!first_q) begin
      assume (common_cap == $past(common_cap));
      assume (recip == $past(recip));
      assume (sum_recip == $past(sum_recip));
      assume (weight == $past(weight));
    end
  end

  // Shadow
  logic fetch_taken;
  logic [CoderW-1:0] fetch_taken_coder;

  assign fetch_taken = u_dut.fetch1_q;
  assign fetch_taken_coder = u_dut.fetch1_coder_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q       <= {NumSlots{SLOT_FREE}};
      owner_q        <= '0;
      jobs_left_q    <= '0;
      issued_q       <= '0;
      holds_q        <= '0;
      held_job_q     <= '0;
      held_fetched_q <= '0;
      held_taken_q   <= '0;
      tag_live_q     <= '0;
      tag_left_q     <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        shadow_q[grant_data.slot] <= SLOT_FILLING;
        owner_q[grant_data.slot]  <= grant_data.channel;
      end
      if (block_valid && block_accept) begin
        shadow_q[block_data.slot]       <= SLOT_READY;
        jobs_left_q[block_data.slot]    <= block_data.job_count == JobW'(2);
        issued_q[block_data.slot]       <= 1'b0;
        slot_context_q[block_data.slot] <= block_data.context_id;
        slot_tile_q[block_data.slot]    <= block_data.tile_index;
      end
      for (int k = 0; k < NumCoders; k++) begin
        logic taken;
        logic reported;
        logic finished;
        logic [CoderJobsW-1:0] count;
        job_t [CoderJobs-1:0] jobs;
        logic [CoderJobs-1:0] fetched;
        logic [CoderJobs-1:0] accepted;
        taken = job_valid[k] && job_ready[k];
        reported = fetched_valid[k];
        finished = done_valid && done_ready && done_coder == CoderW'(k);
        count = holds_q[k];
        jobs = held_job_q[k];
        fetched = held_fetched_q[k];
        accepted = held_taken_q[k];

        // last fetch: the block's next job may go out, or the slot is free
        if (reported) begin
          fetched[fetch_entry[k]] = 1'b1;
          shadow_q[jobs[fetch_entry[k]].slot] <= jobs[fetch_entry[k]].last_job ? SLOT_FREE : SLOT_READY;
          jobs_left_q[jobs[fetch_entry[k]].slot] <= 1'b0;
        end
        if (fetch_taken && fetch_taken_coder == CoderW'(k)) accepted[accepted[0]] = 1'b1;

        // done: the tag counts the job down
        if (finished) begin
          jobs     = {jobs[1], jobs[1]};
          fetched  = {1'b0, fetched[1]};
          accepted = {1'b0, accepted[1]};
          count    = count - 1'b1;
        end

        // taken: the first job of a block shows the block's tag
        if (taken) begin
          jobs[count[0]]     = job_data[k];
          fetched[count[0]]  = 1'b0;
          accepted[count[0]] = 1'b0;
          count              = count + 1'b1;
          shadow_q[job_data[k].slot] <= SLOT_CODING;
          if (!issued_q[job_data[k].slot]) begin
            issued_q[job_data[k].slot] <= 1'b1;
            slot_tag_q[job_data[k].slot] <= job_data[k].tag;
            tag_live_q[job_data[k].tag] <= 1'b1;
            tag_left_q[job_data[k].tag] <= jobs_left_q[job_data[k].slot] ? JobW'(2) : JobW'(1);
            tag_channel_q[job_data[k].tag] <= job_data[k].channel;
            tag_context_q[job_data[k].tag] <= slot_context_q[job_data[k].slot];
            tag_tile_q[job_data[k].tag] <= slot_tile_q[job_data[k].slot];
          end
        end

        holds_q[k]        <= count;
        held_job_q[k]     <= jobs;
        held_fetched_q[k] <= fetched;
        held_taken_q[k]   <= accepted;
      end
      if (done_valid && done_ready) begin
        tag_left_q[held_job_q[done_coder][0].tag] <= tag_left_q[held_job_q[done_coder][0].tag] - 1'b1;
        if (tag_left_q[held_job_q[done_coder][0].tag] == JobW'(1))
          tag_live_q[held_job_q[done_coder][0].tag] <= 1'b0;
      end
    end
  end

  // Blocks that close, two cycles after their last done is taken
  logic [1:0] close_due_q;
  block_done_t [1:0] close_expect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_due_q <= '0;
    end else begin
      close_due_q[0] <= done_valid && done_ready && tag_left_q[held_job_q[done_coder][0].tag] == JobW'(1);
      close_due_q[1] <= close_due_q[0];
    end
    close_expect_q[0].channel    <= tag_channel_q[held_job_q[done_coder][0].tag];
    close_expect_q[0].context_id <= tag_context_q[held_job_q[done_coder][0].tag];
    close_expect_q[0].tile_index <= tag_tile_q[held_job_q[done_coder][0].tag];
    close_expect_q[1]            <= close_expect_q[0];
  end

  // -------------------------------------------------------------------------
  // Ownership at the ports

  logic checking;
  assign checking = rst_n && !first_q;

  // Every job a coder is offered or holds before its last fetch, with its slot
  logic [NumCoders*(CoderJobs+1)-1:0] coder_use;
  logic [NumCoders*(CoderJobs+1)-1:0][SlotW-1:0] coder_use_slot;

  for (genvar k = 0; k < NumCoders; k++) begin : g_use
    assign coder_use[k*(CoderJobs+1)] = job_valid[k];
    assign coder_use_slot[k*(CoderJobs+1)] = job_data[k].slot;
    for (genvar e = 0; e < CoderJobs; e++) begin : g_held
      assign coder_use[k*(CoderJobs+1)+e+1] = holds_q[k] > CoderJobsW'(e) && !held_fetched_q[k][e];
      assign coder_use_slot[k*(CoderJobs+1)+e+1] = held_job_q[k][e].slot;
    end
  end

  always_comb begin
    if (checking) begin
      // a granted slot was free, a reserved slot goes to its own channel and
      // a common slot only under the channel's cap
      if (grant_valid) begin
        `FJ_OWN(grant_range, grant_data.slot < SlotW'(NumSlots));
        `FJ_OWN(grant_free, shadow_q[grant_data.slot] == SLOT_FREE);
        if (grant_data.slot < SlotW'(NumReservedSlots))
          `FJ_OWN(grant_reserved, grant_data.slot[SlotW-1:1] == SlotW'(grant_data.channel));
      end

      // a job comes from a ready slot of its owner, with the block's tag, its
      // last job when the block has no more, to a coder that holds at most
      // one other, whose last fetch has been taken
      for (int k = 0; k < NumCoders; k++) begin
        if (job_valid[k]) begin
          `FJ_OWN(job_range, job_data[k].slot < SlotW'(NumSlots));
          `FJ_OWN(job_ready, shadow_q[job_data[k].slot] == SLOT_READY);
          `FJ_OWN(job_owner, job_data[k].channel == owner_q[job_data[k].slot]);
          `FJ_OWN(job_last, job_data[k].last_job == !jobs_left_q[job_data[k].slot]);
          `FJ_OWN(job_coder_room,
                  holds_q[k] < CoderJobsW'(CoderJobs) && (holds_q[k] == '0 || held_taken_q[k][0]));
          // no tag lost or duplicated: a block's first job carries a tag no
          // other block holds, and its later jobs the same tag
          `FJ_OWN(job_tag_slot, job_data[k].tag == u_dut.slot_tag_q[job_data[k].slot]);
          if (issued_q[job_data[k].slot])
            `FJ_OWN(job_tag_same, job_data[k].tag == slot_tag_q[job_data[k].slot]);
          else
            `FJ_OWN(job_tag_new,
                    32'(job_data[k].tag) < NumBlockTags && !tag_live_q[job_data[k].tag]);
        end
        `FJ_OWN(coder_jobs, holds_q[k] <= CoderJobsW'(CoderJobs));
      end

      // no slot is offered to or fetched by two coders, or twice by one
      for (int i = 0; i < NumCoders * (CoderJobs + 1); i++) begin
        for (int j = i + 1; j < NumCoders * (CoderJobs + 1); j++) begin
          if (coder_use[i] && coder_use[j])
            `FJ_OWN(two_coders, coder_use_slot[i] != coder_use_slot[j]);
        end
      end

      // every block closes with the done of its last job, for its own
      // channel, frame context and tile
      `FJ_OWN(close_when_due, close_valid == close_due_q[1]);
      if (close_valid)
        `FJ_OWN(close_block,
                close_block.channel == close_expect_q[1].channel &&
                close_block.context_id == close_expect_q[1].context_id &&
                close_block.tile_index == close_expect_q[1].tile_index);
    end
  end

  // Common slots held by a channel stay within its cap
  for (genvar c = 0; c < NumChannels; c++) begin : g_cap
    logic [CommonCountW:0] held;
    always_comb begin
      held = '0;
      for (int s = NumReservedSlots; s < NumSlots; s++) begin
        held = held + (CommonCountW + 1)'(shadow_q[s] != SLOT_FREE && owner_q[s] == channel_t'(c));
      end
    end
    always_ff @(posedge clk) begin
      if (checking && $past(rst_n)) `FJ_OWN(cap, held <= (CommonCountW + 1)'(common_cap[c]));
    end
  end

  // -------------------------------------------------------------------------
  // Nothing lost or duplicated: the unit's slot states follow the shadow. A
  // slot differs only while a change is on its way through the pipeline: a
  // grant not yet taken, a block whose jobs are being written, a job issued
  // but not taken, a last fetch reported but not yet applied.

  logic grant_pending;
  logic [SlotW-1:0] grant_pending_slot;

  assign grant_pending      = u_dut.u_grant.valid_q;
  assign grant_pending_slot = u_dut.u_grant.grant_q.slot;

  // A report waits in the coder's register, or is being applied
  logic [NumCoders-1:0][CoderJobs-1:0] report_waits;

  for (genvar k = 0; k < NumCoders; k++) begin : g_report
    for (genvar e = 0; e < CoderJobs; e++) begin : g_entry
      assign report_waits[k][e] = holds_q[k] > CoderJobsW'(e) && held_fetched_q[k][e] &&
          !held_taken_q[k][e];
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic granting;
    logic filling_in;
    logic presented;
    logic reporting;
    slot_state_e unit_state;

    assign unit_state = slot_state_e'(u_dut.state_q[s]);
    assign granting   = grant_pending && grant_pending_slot == SlotW'(s);
    assign filling_in = u_dut.intake_q && u_dut.intake_data_q.slot == SlotW'(s);
    always_comb begin
      presented = 1'b0;
      reporting = 1'b0;
      for (int k = 0; k < NumCoders; k++) begin
        presented |= job_valid[k] && job_data[k].slot == SlotW'(s);
        for (int e = 0; e < CoderJobs; e++)
        reporting |= report_waits[k][e] && held_job_q[k][e].slot == SlotW'(s);
      end
    end

    always_comb begin
      if (checking) begin
        case (shadow_q[s])
          SLOT_FREE:
          `FJ_OWN(state_free,
                  unit_state == (granting ? SLOT_FILLING : reporting ? SLOT_CODING : SLOT_FREE));
          SLOT_FILLING:
          `FJ_OWN(state_filling, unit_state == SLOT_FILLING && !granting && !reporting);
          SLOT_READY:
          `FJ_OWN(state_ready,
                  unit_state == (filling_in ? SLOT_FILLING :
                                 (presented || reporting) ? SLOT_CODING : SLOT_READY));
          default: `FJ_OWN(state_coding, unit_state == SLOT_CODING && !reporting);
        endcase
        // the unit's owner is the one the ports saw
        if (shadow_q[s] != SLOT_FREE) `FJ_OWN(owner, u_dut.owner_q[s] == owner_q[s]);
      end
    end
  end

  // A coder counts a job from its issue to its done being applied, and
  // never more than the two it can hold. The sum is one bit wider than the
  // count, so that it cannot wrap.
  always_comb begin
    if (checking) begin
      for (int k = 0; k < NumCoders; k++) begin
        `FJ_OWN(coder_count,
                (CoderJobsW + 1)'(u_dut.coder_jobs_q[k]) == (CoderJobsW + 1)'(holds_q[k]) +
                (CoderJobsW + 1)'(job_valid[k]) +
                (CoderJobsW + 1)'(u_dut.done1_q && u_dut.done1_coder_q == CoderW'(k)) &&
                u_dut.coder_jobs_q[k] <= CoderJobsW'(CoderJobs));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Nothing lost or duplicated: the unit's tags follow the shadow. A tag is
  // in use from the block's intake; the shadow learns it from the block's
  // first job, and counts a done a cycle before the unit does.

  // Blocks in, as the unit sees them, whose first job is not taken
  logic [NumSlots-1:0] unit_in;
  logic [NumSlots-1:0] waiting_first;

  for (genvar s = 0; s < NumSlots; s++) begin : g_unit_in
    assign unit_in[s] = (u_dut.state_q[s] == SLOT_READY || u_dut.state_q[s] == SLOT_CODING) &&
        !(u_dut.intake_q && u_dut.intake_data_q.slot == SlotW'(s));
    assign waiting_first[s] = unit_in[s] && !issued_q[s] &&
        (shadow_q[s] == SLOT_READY || shadow_q[s] == SLOT_CODING);
  end

  for (genvar t = 0; t < NumBlockTags; t++) begin : g_tag
    logic counting;
    logic first_waits;
    assign counting = u_dut.done1_q && u_dut.done1_tag_q == BlockTagW'(t);
    always_comb begin
      first_waits = 1'b0;
      for (int s = 0; s < NumSlots; s++)
      first_waits |= waiting_first[s] && u_dut.slot_tag_q[s] == BlockTagW'(t);
    end

    always_comb begin
      if (checking) begin
        `FJ_OWN(tag_in_use,
                u_dut.u_tags.valid_q[t] == (tag_live_q[t] || first_waits ||
                                         (counting && u_dut.u_tags.left_q[t] == JobW'(1))));
        `FJ_OWN(tag_not_both, !(tag_live_q[t] && first_waits));
        if (tag_live_q[t]) begin
          `FJ_OWN(tag_left,
                  u_dut.u_tags.left_q[t] == tag_left_q[t] + JobW'(counting) && tag_left_q[t] != '0);
          `FJ_OWN(tag_block,
                  u_dut.u_tags.channel_q[t] == tag_channel_q[t] &&
                  u_dut.u_tags.context_q[t] == tag_context_q[t] && u_dut.u_tags.tile_q[t] == tag_tile_q[t]);
        end
        if (counting)
          `FJ_OWN(tag_counting, u_dut.u_tags.valid_q[t] && u_dut.u_tags.left_q[t] != '0);
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_tag
    always_comb begin
      if (checking) begin
        // a block waiting for its first job holds its own tag, with all its
        // jobs left and its channel, frame context and tile
        if (waiting_first[s]) begin
          `FJ_OWN(first_tag,
                  32'(u_dut.slot_tag_q[s]) < NumBlockTags &&
                  u_dut.u_tags.left_q[u_dut.slot_tag_q[s]] == (jobs_left_q[s] ? JobW'(2) : JobW'(1)) &&
                  u_dut.u_tags.channel_q[u_dut.slot_tag_q[s]] == owner_q[s] &&
                  u_dut.u_tags.context_q[u_dut.slot_tag_q[s]] == slot_context_q[s] &&
                  u_dut.u_tags.tile_q[u_dut.slot_tag_q[s]] == slot_tile_q[s] &&
                  !(u_dut.done1_q && u_dut.done1_tag_q == u_dut.slot_tag_q[s]));
          for (int j = 0; j < NumSlots; j++) begin
            if (j != s && unit_in[j])
              `FJ_OWN(first_tag_unique, u_dut.slot_tag_q[j] != u_dut.slot_tag_q[s]);
          end
        end
        // a block whose first job went out keeps that tag
        if (unit_in[s] && issued_q[s] && shadow_q[s] != SLOT_FREE && shadow_q[s] != SLOT_FILLING)
          `FJ_OWN(issued_tag, u_dut.slot_tag_q[s] == slot_tag_q[s] && tag_live_q[slot_tag_q[s]]);
      end
    end
  end

  // The tag the next block will take is free
  always_comb begin
    if (checking && u_dut.u_tags.free_q) begin
      `FJ_OWN(
          next_tag_free,
          32'(u_dut.u_tags.next_q) < NumBlockTags && !u_dut.u_tags.valid_q[u_dut.u_tags.next_q]);
    end
  end

  // Blocks whose first job went out, with their slot and tag
  logic [NumSlots-1:0] issued_in;
  for (genvar s = 0; s < NumSlots; s++) begin : g_issued_in
    assign issued_in[s] = issued_q[s] && (shadow_q[s] == SLOT_READY || shadow_q[s] == SLOT_CODING);
  end

  // A live tag counts the jobs a coder holds and the jobs its block has yet
  // to send, and no other tag counts them
  for (genvar t = 0; t < NumBlockTags; t++) begin : g_tag_jobs
    logic [JobW:0] jobs_out;
    always_comb begin
      jobs_out = '0;
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          jobs_out = jobs_out + (JobW + 1)'(holds_q[k] > CoderJobsW'(e) &&
                                            held_job_q[k][e].tag == BlockTagW'(t));
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (issued_in[s] && slot_tag_q[s] == BlockTagW'(t))
          jobs_out = jobs_out + (JobW + 1)'(shadow_q[s] == SLOT_READY || jobs_left_q[s]);
      end
      if (checking) begin
        `FJ_OWN(tag_jobs, jobs_out == (JobW + 1)'(tag_live_q[t] ? tag_left_q[t] : '0));
      end
    end
  end

  // A coding slot is fetched by exactly one job a coder holds
  for (genvar s = 0; s < NumSlots; s++) begin : g_fetching
    logic [2:0] fetching;
    always_comb begin
      fetching = '0;
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          fetching = fetching + 3'(holds_q[k] > CoderJobsW'(e) && !held_fetched_q[k][e] &&
                                   held_job_q[k][e].slot == SlotW'(s));
        end
      end
      if (checking) `FJ_OWN(coding_fetched, fetching == 3'(shadow_q[s] == SLOT_CODING));
    end
  end

  // Held jobs carry a live tag of their own block
  always_comb begin
    if (checking) begin
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          if (holds_q[k] > CoderJobsW'(e)) begin
            `FJ_OWN(held_tag,
                    32'(held_job_q[k][e].tag) < NumBlockTags && tag_live_q[held_job_q[k][e].tag] &&
                    held_job_q[k][e].channel == tag_channel_q[held_job_q[k][e].tag]);
            // once a block's last job has fetched, no slot holds the block
            for (int s = 0; s < NumSlots; s++) begin
              if (issued_in[s] && slot_tag_q[s] == held_job_q[k][e].tag)
                `FJ_OWN(held_block,
                        held_job_q[k][e].slot == SlotW'(s) &&
                        !(held_fetched_q[k][e] && held_job_q[k][e].last_job));
            end
          end
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (issued_in[s])
          `FJ_OWN(issued_block,
                  tag_channel_q[slot_tag_q[s]] == owner_q[s] &&
                  tag_context_q[slot_tag_q[s]] == slot_context_q[s] &&
                  tag_tile_q[slot_tag_q[s]] == slot_tile_q[s]);
        for (int j = s + 1; j < NumSlots; j++) begin
          if (issued_in[s] && issued_in[j]) `FJ_OWN(issued_unique, slot_tag_q[s] != slot_tag_q[j]);
        end
      end
    end
  end

  // Supporting invariants of the unit's own book-keeping, which make the
  // properties above inductive
  // Slots whose block is in, as the unit sees them
  logic [NumSlots-1:0] unit_ready;
  for (genvar s = 0; s < NumSlots; s++) begin : g_unit_ready
    assign unit_ready[s] = u_dut.state_q[s] == SLOT_READY || u_dut.state_q[s] == SLOT_CODING;
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_support
    logic pending_next;
    always_comb begin
      pending_next = u_dut.next2_q && u_dut.next2_slot_q == SlotW'(s);
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          pending_next |= report_waits[k][e] && held_job_q[k][e].slot == SlotW'(s) &&
              !held_job_q[k][e].last_job;
        end
      end
    end

    always_comb begin
      if (checking) begin
        // no slot is older than itself, and two ready slots of one channel
        // are ordered one way only
        `FJ_OWN(age_self, !u_dut.older_q[s][s]);
        for (int j = 0; j < NumSlots; j++) begin
          if (j != s && unit_ready[s] && unit_ready[j] && owner_q[s] == owner_q[j]) begin
            `FJ_OWN(age_order, u_dut.older_q[s][j] != u_dut.older_q[j][s]);
            for (int i = 0; i < NumSlots; i++) begin
              if (i != s && i != j && unit_ready[i] && owner_q[i] == owner_q[s] &&
                  u_dut.older_q[i][s] && u_dut.older_q[s][j]) begin
                `FJ_OWN(age_chain, u_dut.older_q[i][j]);
              end
            end
          end
        end
        // the current job of a block: index within the block, last exactly
        // when no job is left, except while the next job is being fetched
        if (unit_ready[s] && !(u_dut.intake_q && u_dut.intake_data_q.slot == SlotW'(s))) begin
          `FJ_OWN(job_count,
                  u_dut.job_last_q[s] <= JobW'(MaxJobs - 1) &&
                  u_dut.job_index_q[s] <= u_dut.job_last_q[s]);
          // the first job is current until it has been taken, and the second
          // once the first's last fetch has been applied
          if (!issued_q[s]) `FJ_OWN(job_first, u_dut.job_index_q[s] == '0);
          if (issued_q[s] && shadow_q[s] == SLOT_READY && !pending_next)
            `FJ_OWN(job_second, u_dut.job_index_q[s] == JobW'(1));
          if (!pending_next) begin
            `FJ_OWN(job_left, (u_dut.job_index_q[s] != u_dut.job_last_q[s]) == jobs_left_q[s]);
          end else begin
            `FJ_OWN(
                job_next,
                u_dut.job_index_q[s] == '0 && u_dut.job_last_q[s] == JobW'(1) && !jobs_left_q[s]);
          end
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      // a block being taken in is for a ready slot of its channel
      if (u_dut.intake_q) begin
        `FJ_OWN(intake_slot,
                u_dut.intake_data_q.slot < SlotW'(NumSlots) &&
                shadow_q[u_dut.intake_data_q.slot] == SLOT_READY &&
                !issued_q[u_dut.intake_data_q.slot] &&
                owner_q[u_dut.intake_data_q.slot] == u_dut.intake_data_q.channel &&
                slot_context_q[u_dut.intake_data_q.slot] == u_dut.intake_data_q.context_id &&
                slot_tile_q[u_dut.intake_data_q.slot] == u_dut.intake_data_q.tile_index &&
                u_dut.intake_data_q.job_count >= JobW'(1) &&
                u_dut.intake_data_q.job_count <= JobW'(MaxJobs) &&
                u_dut.intake_index_q >= JobW'(1) &&
                u_dut.intake_index_q <= u_dut.intake_data_q.job_count &&
                jobs_left_q[u_dut.intake_data_q.slot] ==
                (u_dut.intake_data_q.job_count == JobW'(2)) && u_dut.u_tags.free_q);
      end
      // a grant waiting is for a slot of its channel
      if (grant_pending) begin
        `FJ_OWN(grant_owner,
                grant_pending_slot < SlotW'(NumSlots) &&
                u_dut.owner_q[grant_pending_slot] == u_dut.u_grant.grant_q.channel);
      end
      // a coder's job before its last fetch is a coding slot of its owner;
      // its report waits in the coder's register or is being applied
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          if (holds_q[k] > CoderJobsW'(e) && !held_fetched_q[k][e]) begin
            `FJ_OWN(held_slot,
                    held_job_q[k][e].slot < SlotW'(NumSlots) &&
                    shadow_q[held_job_q[k][e].slot] == SLOT_CODING &&
                    held_job_q[k][e].channel == owner_q[held_job_q[k][e].slot] &&
                    held_job_q[k][e].tag == slot_tag_q[held_job_q[k][e].slot] &&
                    issued_q[held_job_q[k][e].slot] &&
                    held_job_q[k][e].last_job == !jobs_left_q[held_job_q[k][e].slot]);
          end
          // no job of a slot is offered while the slot's last report waits
          for (int j = 0; j < NumCoders; j++) begin
            if (report_waits[k][e] && job_valid[j])
              `FJ_OWN(report_not_offered, job_data[j].slot != held_job_q[k][e].slot);
          end
          if (report_waits[k][e]) begin
            `FJ_OWN(report_slot,
                    held_job_q[k][e].slot < SlotW'(NumSlots) &&
                    u_dut.state_q[held_job_q[k][e].slot] == SLOT_CODING &&
                    u_dut.owner_q[held_job_q[k][e].slot] == held_job_q[k][e].channel &&
                    u_dut.slot_tag_q[held_job_q[k][e].slot] == held_job_q[k][e].tag &&
                    (held_job_q[k][e].last_job ?
                     shadow_q[held_job_q[k][e].slot] == SLOT_FREE :
                     shadow_q[held_job_q[k][e].slot] == SLOT_READY &&
                     jobs_left_q[held_job_q[k][e].slot] == 1'b0));
          end
          // fetches are reported in order and taken in order, one at a time
          if (e > 0 && holds_q[k] > CoderJobsW'(e)) begin
            `FJ_OWN(report_order,
                    (!held_fetched_q[k][e] || held_fetched_q[k][e-1]) &&
                    (!held_taken_q[k][e] || held_taken_q[k][e-1]) &&
                    held_taken_q[k][e-1]);
          end
          if (holds_q[k] > CoderJobsW'(e))
            `FJ_OWN(taken_fetched, !held_taken_q[k][e] || held_fetched_q[k][e]);
          if (holds_q[k] <= CoderJobsW'(e))
            `FJ_OWN(entry_empty, !held_fetched_q[k][e] && !held_taken_q[k][e]);
        end
        // the register and the apply stage hold the coder's one waiting
        // report
        `FJ_OWN(report_one,
                2'(u_dut.fetch_pending_q[k]) + 2'(u_dut.fetch1_q && u_dut.fetch1_coder_q == CoderW'(k)) ==
                2'(report_waits[k][0]) + 2'(report_waits[k][1]) &&
                !(report_waits[k][0] && report_waits[k][1]));
        if (u_dut.fetch_pending_q[k]) begin
          `FJ_OWN(report_held,
                  u_dut.fetch_report_q[k].slot == held_job_q[k][held_taken_q[k][0]].slot &&
                  u_dut.fetch_report_q[k].last_job == held_job_q[k][held_taken_q[k][0]].last_job);
        end
        if (u_dut.fetch1_q && u_dut.fetch1_coder_q == CoderW'(k)) begin
          `FJ_OWN(report_applied,
                  u_dut.fetch1_report_q.slot == held_job_q[k][held_taken_q[k][0]].slot &&
                  u_dut.fetch1_report_q.last_job == held_job_q[k][held_taken_q[k][0]].last_job);
        end
        // the coder's fetched mark stands for its newest job's report
        if (!job_valid[k] && !(u_dut.issue_q && u_dut.issue_coder_q == CoderW'(k)) &&
            holds_q[k] != '0) begin
          `FJ_OWN(coder_mark, u_dut.coder_fetched_q[k] == held_taken_q[k][holds_q[k]-1'b1]);
        end
        if (job_valid[k]) `FJ_OWN(coder_mark_clear, !u_dut.coder_fetched_q[k]);
      end
      if (u_dut.done1_q) begin
        `FJ_OWN(done_pending, 32'(u_dut.done1_coder_q) < NumCoders);
      end
      if (u_dut.issue_q) begin
        `FJ_OWN(issue_slot,
                u_dut.issue_slot_q < SlotW'(NumSlots) &&
                u_dut.state_q[u_dut.issue_slot_q] == SLOT_READY &&
                u_dut.owner_q[u_dut.issue_slot_q] == u_dut.issue_channel_q &&
                u_dut.coder_jobs_q[u_dut.issue_coder_q] < CoderJobsW'(CoderJobs) &&
                !job_valid[u_dut.issue_coder_q]);
      end
    end
  end

  // A candidate in the dispatch pipeline names a ready slot of its channel
  // with its current job, or the channel has just won and sits out until the
  // candidate has left the pipeline
  function automatic logic ready_current(input logic [SlotW-1:0] slot, input channel_t channel);
    ready_current = 32'(slot) < NumSlots && u_dut.state_q[slot] == SLOT_READY &&
        u_dut.owner_q[slot] == channel && !(u_dut.next2_q && u_dut.next2_slot_q == slot);
  endfunction

  always_comb begin
    if (checking) begin
      for (int c = 0; c < NumChannels; c++) begin
        `FJ_OWN(mask_range, u_dut.mask_q[c] <= 3'(DispatchHold));
        if (u_dut.cand_valid_q[c])
          `FJ_OWN(stage_candidate, ready_current(
                  u_dut.cand_slot_q[c], channel_t'(c)) || u_dut.mask_q[c] >= 3'd4);
        if (u_dut.charge_valid_q[c])
          `FJ_OWN(stage_charge, ready_current(
                  u_dut.charge_slot_q[c], channel_t'(c)) || u_dut.mask_q[c] >= 3'd3);
        if (u_dut.finish_valid_q[c])
          `FJ_OWN(stage_finish, ready_current(
                  u_dut.finish_slot_q[c], channel_t'(c)) || u_dut.mask_q[c] >= 3'd2);
        if (u_dut.started_q[c])
          `FJ_OWN(stage_order, ready_current(
                  u_dut.order_slot_q[c], channel_t'(c)) || u_dut.mask_q[c] >= 3'd1);
      end
      if (u_dut.issue_q) begin
        `FJ_OWN(issue_current, ready_current(u_dut.issue_slot_q, u_dut.issue_channel_q
                ) && u_dut.mask_q[u_dut.issue_channel_q] == 3'(DispatchHold));
      end
    end
  end

  // The unit's count of common slots matches the common slots it holds
  for (genvar c = 0; c < NumChannels; c++) begin : g_count
    logic [CommonCountW-1:0] unit_held;
    always_comb begin
      unit_held = '0;
      for (int s = NumReservedSlots; s < NumSlots; s++) begin
        unit_held = unit_held + CommonCountW'(u_dut.state_q[s] != SLOT_FREE &&
                                              u_dut.owner_q[s] == channel_t'(c));
      end
      if (checking) begin
        `FJ_OWN(common_count, u_dut.common_count_q[c] == unit_held);
        `FJ_OWN(common_cap, u_dut.common_count_q[c] <= CommonCountW'(common_cap[c]));
      end
    end
  end

  // Every slot is freed exactly once per block: grants taken less last
  // fetches of a block's last job equal the slots not free
  logic [3:0] granted_q;
  logic [3:0] freed_q;
  logic [3:0] held_count;

  always_comb begin
    held_count = '0;
    for (int s = 0; s < NumSlots; s++) held_count = held_count + 4'(shadow_q[s] != SLOT_FREE);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
      freed_q   <= '0;
    end else begin
      granted_q <= granted_q + 4'(grant_valid && grant_ready);
      freed_q <= freed_q + 4'(fetched_valid[0] && held_job_q[0][fetch_entry[0]].last_job) +
          4'(fetched_valid[1] && held_job_q[1][fetch_entry[1]].last_job);
    end
  end

  always_comb begin
    if (checking) `FJ_OWN(conserved, held_count == granted_q - freed_q);
  end

  // A channel with a ready job keeps it until the channel is served: its
  // candidate can go away only in the second cycle after one of its jobs
  // issued. The lag proof takes the candidates as free inputs under this rule.
  logic [NumChannels-1:0] cand_prev_q;
  logic [NumChannels-1:0] issued1_q;
  logic [NumChannels-1:0] issued2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_prev_q <= '0;
      issued1_q   <= '0;
      issued2_q   <= '0;
    end else begin
      cand_prev_q <= u_dut.cand_valid_q;
      issued1_q   <= u_dut.issue_q ? NumChannels'(1) << u_dut.issue_channel_q : '0;
      issued2_q   <= issued1_q;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_backlog
    always_comb begin
      if (checking && cand_prev_q[c] && !issued2_q[c])
        `FJ_KEEP(backlog_holds, u_dut.cand_valid_q[c]);
    end
  end

  // -------------------------------------------------------------------------
  // Lag: every channel's virtual start stays within LagAhead past the system
  // virtual time and within LagBehind before it, modulo the counter width.
  // The lag proof runs with one-unit jobs, so a charge is the reciprocal of
  // the weight and an advance that of the weight sum. The lemmas below follow
  // a served job through issue, advance and catch-up, and make the bound
  // inductive.

  channel_t advance_channel_q;
  channel_t catch_channel_q;

  always_ff @(posedge clk) begin
    advance_channel_q <= u_dut.issue_channel_q;
    catch_channel_q   <= advance_channel_q;
  end

  logic [NumChannels-1:0] pending;
  vtime_t floor_gap;
  assign floor_gap = VtimeW'(KeepBehind + MaxCharge);

  for (genvar c = 0; c < NumChannels; c++) begin : g_pending
    assign pending[c] = (u_dut.issue_q && u_dut.issue_channel_q == channel_t'(c)) ||
        (u_dut.advance_q && advance_channel_q == channel_t'(c)) ||
        (u_dut.catch_q && catch_channel_q == channel_t'(c));
  end

  // Start of a served job, and the start of its channel after it
  function automatic logic served_start(input vtime_t start, input vtime_t system,
                                        input vtime_t channel_start, input vtime_t charge,
                                        input vtime_t amount, input vtime_t behind);
    served_start = vtime_within(start, system, charge - amount) &&
        vtime_within(system, start, behind) &&
        (channel_start == start + charge || !vtime_before(system, channel_start));
  endfunction

  always_comb begin
    if (checking && ProveLag) begin
      assert (u_dut.keep_floor_q == u_dut.system_q - VtimeW'(KeepBehind));

      for (int c = 0; c < NumChannels; c++) begin
        assert (vtime_within(u_dut.vtime_q[c], u_dut.system_q, VtimeW'(LagAhead)));
        assert (vtime_within(u_dut.system_q, u_dut.vtime_q[c], VtimeW'(LagBehind)));

        // a channel with no job in flight is at most one charge less one
        // advance ahead
        if (!pending[c])
          assert (vtime_within(u_dut.vtime_q[c], u_dut.system_q, VtimeW'(recip[c] - sum_recip)));

        // the pipeline carries charges of one unit of work
        if (u_dut.charge_valid_q[c]) assert (u_dut.charge_q[c] == VtimeW'(recip[c]));
        if (u_dut.finish_valid_q[c]) assert (u_dut.finish_charge_q[c] == VtimeW'(recip[c]));
        if (u_dut.started_q[c])
          assert (u_dut.order_charge_q[c] == VtimeW'(recip[c]) && u_dut.order_work_q[c] == 1'b1);
      end

      // issue: the channel still holds the start that was served, and a
      // catch-up in this cycle is the only one since the decision
      if (u_dut.issue_q) begin
        assert (u_dut.issue_charge_q == VtimeW'(recip[u_dut.issue_channel_q]) &&
                u_dut.issue_work_q == 1'b1 &&
                u_dut.mask_q[u_dut.issue_channel_q] == 3'(DispatchHold) &&
                u_dut.vtime_q[u_dut.issue_channel_q] == u_dut.issue_vtime_q &&
                vtime_within(
            u_dut.issue_vtime_q, u_dut.system_q, VtimeW'(recip[u_dut.issue_channel_q] - sum_recip)
        ));
        if (u_dut.catch_q)
          assert (vtime_within(u_dut.system_q, u_dut.issue_vtime_q, VtimeW'(KeepBehind)));
          else assert (vtime_within(u_dut.system_q, u_dut.issue_vtime_q, floor_gap));
      end

      if (u_dut.advance_q) begin
        assert (u_dut.mask_q[advance_channel_q] == 3'(DispatchHold - 1) &&
                u_dut.advance_amount_q == VtimeW'(sum_recip) &&
                u_dut.advance_floor_q == u_dut.advance_start_q - VtimeW'(KeepBehind) &&
                served_start(
            u_dut.advance_start_q,
            u_dut.system_q,
            u_dut.vtime_q[advance_channel_q],
            VtimeW'(recip[advance_channel_q]),
            VtimeW'(sum_recip),
            u_dut.catch_q ? VtimeW'(KeepBehind) : floor_gap
        ));
      end

      if (u_dut.catch_q) begin
        assert (u_dut.mask_q[catch_channel_q] == 3'(DispatchHold - 2) &&
                u_dut.catch_amount_q == VtimeW'(sum_recip) &&
                u_dut.catch_sum_q == u_dut.catch_start_q + VtimeW'(sum_recip) &&
                u_dut.catch_floor_q == u_dut.catch_sum_q - VtimeW'(KeepBehind) &&
                served_start(
            u_dut.catch_start_q,
            u_dut.system_q,
            u_dut.vtime_q[catch_channel_q],
            VtimeW'(recip[catch_channel_q]),
            VtimeW'(sum_recip),
            floor_gap
        ));
      end
    end
  end

endmodule
