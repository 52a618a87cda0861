// Checker of one MQ coder: the block coder handshakes and job completion
module fj_mq_coder_chk
  import fj_pkg::*;
  import fj_mq_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid,
    input logic                       job_ready,
    input job_t                       job,
    input logic       [MaxPasses-1:0] sym_valid,
    input logic                       stat_valid,
    input logic                       stat_ready,
    input pass_stat_t                 stat,
    input logic                       stat_last,
    input logic       [    PassW-1:0] first_pass_q,
    input logic       [    PassW-1:0] pass_count_q,
    input logic       [    PassW-1:0] stat_count_q,
    input logic       [          1:0] state_q,
    input logic       [          1:0] track_valid_q,
    input logic       [JobBurstW-1:0] track_issued_q  [2],
    input logic       [JobBurstW-1:0] track_returned_q[2],
    input logic                       resp_valid,
    input logic                       done_valid,
    input logic                       done_ready,
    input job_t                       done_job
);

  localparam logic [1:0] StateIdle = 2'd0;

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("%m: job offer changed before it was taken");

  a_record_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready |-> job.record_addr[3:0] == '0)
  else $error("%m: block record not 16-byte aligned");

  a_stat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid && !stat_ready |=> stat_valid && $stable(
      {stat, stat_last}
  ))
  else $error("%m: statistics beat changed before it was taken");

  // Statistics come in lane order, one per pass
  a_stat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid && stat_ready |-> stat.pass_index == first_pass_q + stat_count_q &&
      stat_count_q < pass_count_q && stat_last == (stat_count_q == pass_count_q - PassW'(1)))
  else $error("%m: statistics beat out of order");

  // Lanes beyond the job stay idle
  for (genvar lane = 0; lane < MaxPasses; lane++) begin : g_lane
    a_lane_in_job :
    assert property (@(posedge clk) disable iff (!rst_n || state_q == StateIdle)
        sym_valid[lane] |-> PassW'(lane) < pass_count_q)
    else $error("%m: symbol on lane %0d outside the job", lane);
  end

  // Responses never outrun the bursts issued
  for (genvar entry = 0; entry < 2; entry++) begin : g_track
    a_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_valid_q[entry] |-> track_returned_q[entry] <= track_issued_q[entry])
    else $error("%m: more write responses than bursts");
  end

  a_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> track_valid_q != '0)
  else $error("%m: write response without a job");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_job
  ))
  else $error("%m: completion changed before it was taken");

endmodule
