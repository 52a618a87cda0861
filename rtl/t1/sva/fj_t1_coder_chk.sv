// Handshake and job checks of one block coder
module fj_t1_coder_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid,
    input logic                       job_ready,
    input logic                       handoff_valid,
    input logic                       handoff_ready,
    input job_t                       job_q,
    input logic                       stat_valid,
    input logic                       stat_ready,
    input logic                       stat_last,
    input pass_stat_t                 stat,
    input logic                       start,
    input logic                       wrap,
    input logic                       stats_busy,
    input logic       [    PassW-1:0] stats_count,
    input logic                       advance,
    input logic       [    PassW-1:0] pass_count,
    input logic       [MaxPasses-1:0] lane_active,
    input group_t     [MaxPasses-1:0] lane_group,
    input logic       [MaxPasses-1:0] lane_room,
    input logic                       scanning
);

  logic [    PassW-1:0] stat_beats;
  logic                 scan_over;
  logic [MaxPasses-1:0] lane_writes;

  // Statistics beats count from the scan end, because they may go out while
  // the next job is scanned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_beats <= '0;
      scan_over  <= 1'b0;
    end else if (wrap) begin
      stat_beats <= '0;
      scan_over  <= 1'b1;
    end else if (stat_valid && stat_ready) begin
      stat_beats <= stat_beats + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < MaxPasses; i++) lane_writes[i] = lane_group[i].count != '0;
  end

  // A job's planes lie inside the block and inside the coder's 16 plane slots. A
  // block with no magnitude plane comes as one job of no planes.
  logic job_planes_ok;
  logic job_empty;
  logic job_size_ok;

  assign job_empty = job_q.num_planes == '0 && job_q.plane_count == '0 && job_q.top_plane == '0;
  assign job_planes_ok = job_q.top_plane < PlaneW'(MaxPlanes) &&
      job_q.top_plane < job_q.num_planes && job_q.plane_count <= job_q.top_plane + 1'b1;
  assign job_size_ok = job_q.width != '0 && job_q.height != '0 &&
      job_q.width <= BlockDimW'(NumColumns) && job_q.height <= BlockDimW'(NumColumns);

  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (job_empty || job_planes_ok) && job_size_ok)
  else $error("job planes or block size outside what the coder takes");

  // Job handoff holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      job_q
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
      stat_valid |-> scan_over && stat_beats < stats_count)
  else $error("statistics beat beyond the job's passes or before the scan ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid |-> stat_last == (stat_beats == stats_count - 1'b1))
  else $error("stat_last not on the job's final pass");

  // A job is taken only between scans, and its lanes are exactly its passes
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !scanning)
  else $error("job taken during a scan");

  assert property (@(posedge clk) disable iff (!rst_n) scanning |-> $countones(
      lane_active
  ) == int'(pass_count))
  else $error("lanes of the job differ from its pass count");

  assert property (@(posedge clk) disable iff (!rst_n) wrap |-> !stats_busy)
  else $error("scan ended while the previous job's statistics were still going out");

  // Lanes beyond the job's passes stay idle, and a lane is written only with room
  assert property (@(posedge clk) disable iff (!rst_n)
      scanning && advance |-> (lane_writes & ~lane_active) == '0)
  else $error("decision written to a lane beyond the job's passes");

  assert property (@(posedge clk) disable iff (!rst_n)
      scanning && advance |-> (lane_writes & ~lane_room) == '0)
  else $error("decisions written to a lane without room");

endmodule
