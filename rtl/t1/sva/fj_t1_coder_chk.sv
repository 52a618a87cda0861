// Handshake and job checks of one block coder
module fj_t1_coder_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       handoff_valid,
    input logic                       handoff_ready,
    input job_t                       handoff_job,
    input logic                       prepare,
    // Only the plane and size fields of the job are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                       prepare_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [    PassW-1:0] prepare_passes,
    input logic                       stat_valid,
    input logic                       stat_ready,
    input logic                       stat_last,
    input pass_stat_t                 stat,
    input logic                       job_end,
    input logic                       out_bank,
    input logic       [ NumBanks-1:0] stats_busy,
    input logic       [    PassW-1:0] stats_count,
    input logic       [    PassW-1:0] stats_count_next,
    input logic                       advance,
    input logic       [MaxPasses-1:0] lane_active,
    input logic       [MaxPasses-1:0] lane_writes,
    input logic       [MaxPasses-1:0] lane_room,
    input logic                       final_token,
    input logic       [ NumBanks-1:0] loaded,
    input logic                       fetch_start,
    input logic                       job_take,
    // Only the fields that the coder reads are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                       take_job
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [PassW-1:0] stat_beats;
  logic [PassW-1:0] jobs_scanned;
  logic [PassW-1:0] jobs_reported;

  // Statistics beats of one job, which may go out while the next job is
  // scanned, and the jobs whose statistics are owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_beats <= '0;
      jobs_scanned <= '0;
      jobs_reported <= '0;
    end else begin
      if (job_end && stats_count_next != '0) jobs_scanned <= jobs_scanned + 1'b1;
      if (stat_valid && stat_ready) begin
        stat_beats <= stat_last ? '0 : stat_beats + 1'b1;
        if (stat_last) jobs_reported <= jobs_reported + 1'b1;
      end
    end
  end

  // A job's planes lie inside the block and inside the coder's 16 plane slots. A
  // block with no magnitude plane comes as one job of no planes.
  logic job_planes_ok;
  logic job_empty;
  logic job_size_ok;

  assign job_empty = prepare_job.num_planes == '0 && prepare_job.plane_count == '0 &&
      prepare_job.top_plane == '0;
  assign job_planes_ok = prepare_job.top_plane < PlaneW'(MaxPlanes) &&
      prepare_job.top_plane < prepare_job.num_planes &&
      prepare_job.plane_count <= prepare_job.top_plane + 1'b1;
  assign job_size_ok = prepare_job.width != '0 && prepare_job.height != '0 &&
      prepare_job.width <= BlockDimW'(NumColumns) && prepare_job.height <= BlockDimW'(NumColumns);

  assert property (@(posedge clk) disable iff (!rst_n)
      prepare |-> (job_empty || job_planes_ok) && job_size_ok)
  else $error("job planes or block size outside what the coder takes");

  assert property (@(posedge clk) disable iff (!rst_n)
      prepare |-> prepare_passes <= PassW'(MaxPasses))
  else $error("job with more passes than lanes");

  // Job handoff holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff_job
  ))
  else $error("job handoff dropped or changed before it was taken");

  // Statistics hold until taken, one beat per pass, the last one marked
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid && !stat_ready |=> stat_valid && $stable(
      stat
  ) && $stable(
      stat_last
  ))
  else $error("statistics beat dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid |-> jobs_reported != jobs_scanned && stat_beats < stats_count)
  else $error("statistics beat beyond the job's passes or before the scan ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid |-> stat_last == (stat_beats == stats_count - 1'b1))
  else $error("stat_last not on the job's final pass");

  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> !stats_busy[out_bank])
  else $error("scan ended into a bank whose statistics are still going out");

  // A job is taken only into a free bank, and a job is fetched only while held
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> loaded != '1)
  else $error("job taken with both banks in use");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> loaded != '0)
  else $error("fetch started with no job held");

  // Lanes beyond the job's passes stay idle, and a lane is written only with room.
  // The final token of a job carries no decision.
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> (lane_writes & ~lane_active) == '0)
  else $error("decision written to a lane beyond the job's passes");

  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (lane_writes & ~lane_room) == '0)
  else $error("decisions written to a lane without room");

  assert property (@(posedge clk) disable iff (!rst_n) final_token |-> lane_writes == '0)
  else $error("decisions on a job's final token");

  // Known control and job fields. A field that the coder reads must be known when the
  // job is taken, because the fetch and scan decide on it cycle by cycle.
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_take, fetch_start, advance, final_token, job_end, out_bank, lane_writes, loaded}
  ))
  else $error("unknown coder control");

  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !$isunknown(
      {
        take_job.slot,
        take_job.tag,
        take_job.band,
        take_job.width,
        take_job.height,
        take_job.num_planes,
        take_job.last_job,
        take_job.top_plane,
        take_job.plane_count
      }
  ))
  else $error("job taken with an unknown field that the coder reads");

endmodule
