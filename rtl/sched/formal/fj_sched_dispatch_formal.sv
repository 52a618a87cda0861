// Formal harness of the dispatch stage at the small size
//
// The inputs are free within the slot and coder contracts. A shadow of every
// slot is kept from the ports alone (grant taken, block accepted, job taken,
// done), and the properties are single-expression assertions on it and on the
// unit's own slot state.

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
    input logic                                       drain_valid,
    input logic         [     CoderW-1:0]             drain_coder,
    input logic                                       done_valid,
    input logic         [     CoderW-1:0]             done_coder,
    input logic                                       done_error
);

  // The proofs are stated for this size only
  if (NumChannels != 2 || NumSlots != 6 || NumCoders != 2 || MaxJobs != 2 ||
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
  logic done_ready;
  logic close_valid;
  block_done_t close_block;

  // Shadow state from the ports alone. A coder holds up to two jobs and
  // reports them done in the order it took them, oldest in entry 0.
  slot_state_e [NumSlots-1:0] shadow_q;
  channel_t [NumSlots-1:0] owner_q;
  logic [NumCoders-1:0][CoderJobsW-1:0] holds_q;
  job_t [NumCoders-1:0][CoderJobs-1:0] held_job_q;
  logic [NumSlots-1:0] jobs_left_q;

  fj_sched_dispatch u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .common_cap  (common_cap),
      .recip       (recip),
      .sum_recip   (sum_recip),
      .slot_request(slot_request),
      .grant_valid (grant_valid),
      .grant_ready (grant_ready),
      .grant_data  (grant_data),
      .block_valid (block_valid),
      .block_accept(block_accept),
      .block_data  (block_data),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_data    (job_data),
      .drain_valid (drain_valid),
      .drain_coder (drain_coder),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done_coder  (done_coder),
      .done_job    (held_job_q[done_coder][0]),
      .done_error  (done_error),
      .close_valid (close_valid),
      .close_block (close_block)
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

    // a coder reports done only for the oldest job it holds, and asks for
    // coded space only while it holds a job
    if (done_valid && ProveOwnership) assume (holds_q[done_coder] != '0);
    if (drain_valid && ProveOwnership) assume (holds_q[drain_coder] != '0);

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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q    <= {NumSlots{SLOT_FREE}};
      owner_q     <= '0;
      holds_q     <= '0;
      held_job_q  <= '0;
      jobs_left_q <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        shadow_q[grant_data.slot] <= SLOT_FILLING;
        owner_q[grant_data.slot]  <= grant_data.channel;
      end
      if (block_valid && block_accept) begin
        shadow_q[block_data.slot]    <= SLOT_READY;
        jobs_left_q[block_data.slot] <= block_data.job_count == JobW'(2);
      end
      for (int k = 0; k < NumCoders; k++) begin
        logic taken;
        logic finished;
        taken = job_valid[k] && job_ready[k];
        finished = done_valid && done_ready && done_coder == CoderW'(k);
        if (finished) held_job_q[k][0] <= held_job_q[k][1];
        if (taken) begin
          held_job_q[k][CoderJobsW'(holds_q[k]-CoderJobsW'(finished))] <= job_data[k];
          shadow_q[job_data[k].slot] <= SLOT_CODING;
        end
        holds_q[k] <= holds_q[k] + CoderJobsW'(taken) - CoderJobsW'(finished);
      end
      if (done_valid && done_ready) begin
        shadow_q[held_job_q[done_coder][0].slot] <=
            held_job_q[done_coder][0].last_job ? SLOT_FREE : SLOT_READY;
        jobs_left_q[held_job_q[done_coder][0].slot] <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Ownership at the ports

  logic checking;
  assign checking = rst_n && !first_q;

  // Every job a coder is offered or holds, with its slot
  logic [NumCoders*(CoderJobs+1)-1:0] coder_use;
  logic [NumCoders*(CoderJobs+1)-1:0][SlotW-1:0] coder_use_slot;

  for (genvar k = 0; k < NumCoders; k++) begin : g_use
    assign coder_use[k*(CoderJobs+1)] = job_valid[k];
    assign coder_use_slot[k*(CoderJobs+1)] = job_data[k].slot;
    for (genvar e = 0; e < CoderJobs; e++) begin : g_held
      assign coder_use[k*(CoderJobs+1)+e+1] = holds_q[k] > CoderJobsW'(e);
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

      // a job comes from a ready slot of its owner, its last job when the
      // block has no more, to a coder that holds at most one other
      for (int k = 0; k < NumCoders; k++) begin
        if (job_valid[k]) begin
          `FJ_OWN(job_range, job_data[k].slot < SlotW'(NumSlots));
          `FJ_OWN(job_ready, shadow_q[job_data[k].slot] == SLOT_READY);
          `FJ_OWN(job_owner, job_data[k].channel == owner_q[job_data[k].slot]);
          `FJ_OWN(job_last, job_data[k].last_job == !jobs_left_q[job_data[k].slot]);
          `FJ_OWN(job_coder_room, holds_q[k] < CoderJobsW'(CoderJobs));
        end
        `FJ_OWN(coder_jobs, holds_q[k] <= CoderJobsW'(CoderJobs));
      end

      // no slot is offered to or held by two coders, or twice by one
      for (int i = 0; i < NumCoders * (CoderJobs + 1); i++) begin
        for (int j = i + 1; j < NumCoders * (CoderJobs + 1); j++) begin
          if (coder_use[i] && coder_use[j])
            `FJ_OWN(two_coders, coder_use_slot[i] != coder_use_slot[j]);
        end
      end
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
  // but not taken, a done not yet applied.

  logic grant_pending;
  logic [SlotW-1:0] grant_pending_slot;
  logic done_pending;
  job_t done_pending_job;

  assign grant_pending      = u_dut.grant_valid_q;
  assign grant_pending_slot = u_dut.grant_q.slot;
  assign done_pending       = u_dut.done1_q;
  assign done_pending_job   = u_dut.done1_job_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic granting;
    logic filling_in;
    logic presented;
    logic finishing;
    slot_state_e unit_state;

    assign unit_state = slot_state_e'(u_dut.state_q[s]);
    assign granting   = grant_pending && grant_pending_slot == SlotW'(s);
    assign filling_in = u_dut.intake_q && u_dut.intake_data_q.slot == SlotW'(s);
    assign finishing  = done_pending && done_pending_job.slot == SlotW'(s);
    always_comb begin
      presented = 1'b0;
      for (int k = 0; k < NumCoders; k++)
      presented |= job_valid[k] && job_data[k].slot == SlotW'(s);
    end

    always_comb begin
      if (checking) begin
        case (shadow_q[s])
          SLOT_FREE:
          `FJ_OWN(state_free,
                  unit_state == (granting ? SLOT_FILLING : finishing ? SLOT_CODING : SLOT_FREE));
          SLOT_FILLING:
          `FJ_OWN(state_filling, unit_state == SLOT_FILLING && !granting && !finishing);
          SLOT_READY:
          `FJ_OWN(state_ready,
                  unit_state == (filling_in ? SLOT_FILLING :
                                 (presented || finishing) ? SLOT_CODING : SLOT_READY));
          default: `FJ_OWN(state_coding, unit_state == SLOT_CODING && !finishing);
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
                (CoderJobsW + 1)'(done_pending && u_dut.done1_coder_q == CoderW'(k)) &&
                u_dut.coder_jobs_q[k] <= CoderJobsW'(CoderJobs));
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
    assign pending_next = (done_pending && done_pending_job.slot == SlotW'(s) &&
                           !done_pending_job.last_job) ||
        (u_dut.next2_q && u_dut.next2_slot_q == SlotW'(s));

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
        if ((shadow_q[s] == SLOT_READY || shadow_q[s] == SLOT_CODING) && !u_dut.intake_q ||
            (shadow_q[s] != SLOT_FREE && u_dut.intake_data_q.slot != SlotW'(s))) begin
          if (shadow_q[s] == SLOT_READY || shadow_q[s] == SLOT_CODING) begin
            `FJ_OWN(job_count,
                    u_dut.job_last_q[s] <= JobW'(MaxJobs - 1) &&
                    u_dut.job_index_q[s] <= u_dut.job_last_q[s]);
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
  end

  always_comb begin
    if (checking) begin
      // a block being taken in is for a ready slot of its channel
      if (u_dut.intake_q) begin
        `FJ_OWN(intake_slot,
                u_dut.intake_data_q.slot < SlotW'(NumSlots) &&
                shadow_q[u_dut.intake_data_q.slot] == SLOT_READY &&
                owner_q[u_dut.intake_data_q.slot] == u_dut.intake_data_q.channel &&
                u_dut.intake_data_q.job_count >= JobW'(1) &&
                u_dut.intake_data_q.job_count <= JobW'(MaxJobs) &&
                u_dut.intake_index_q >= JobW'(1) &&
                u_dut.intake_index_q <= u_dut.intake_data_q.job_count &&
                jobs_left_q[u_dut.intake_data_q.slot] ==
                (u_dut.intake_data_q.job_count == JobW'(2)));
      end
      // a grant waiting is for a slot of its channel
      if (grant_pending) begin
        `FJ_OWN(grant_owner,
                grant_pending_slot < SlotW'(NumSlots) &&
                u_dut.owner_q[grant_pending_slot] == u_dut.grant_q.channel);
      end
      // a coder's job is a coding slot of its owner
      for (int k = 0; k < NumCoders; k++) begin
        for (int e = 0; e < CoderJobs; e++) begin
          if (holds_q[k] > CoderJobsW'(e)) begin
            `FJ_OWN(held_slot,
                    held_job_q[k][e].slot < SlotW'(NumSlots) &&
                    shadow_q[held_job_q[k][e].slot] == SLOT_CODING &&
                    held_job_q[k][e].channel == owner_q[held_job_q[k][e].slot] &&
                    held_job_q[k][e].last_job == !jobs_left_q[held_job_q[k][e].slot]);
          end
        end
      end
      if (done_pending) begin
        `FJ_OWN(done_slot,
                done_pending_job.slot < SlotW'(NumSlots) &&
                done_pending_job.channel == u_dut.owner_q[done_pending_job.slot] &&
                u_dut.done1_job_q.slot == done_pending_job.slot);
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

  // Held count: grants taken less slots freed equals the slots not free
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
      freed_q   <= freed_q + 4'(done_valid && done_ready && held_job_q[done_coder][0].last_job);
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
