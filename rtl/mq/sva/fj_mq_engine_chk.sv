// Checker of one MQ engine: byte stuffing, pass spacing and the output queue
module fj_mq_engine_chk
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned LANES = EngineSlots,
    parameter int unsigned LaneW = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_start,
    input logic    [       LANES-1:0] lane_valid,
    input logic    [       LANES-1:0] lane_ready,
    input symbol_t [       LANES-1:0] lane_sym,
    input logic    [       LANES-1:0] lane_last,
    input logic    [       LANES-1:0] lane_none,
    input logic    [       LANES-1:0] lane_drop,
    input logic    [       LANES-1:0] held_valid_q,
    input logic    [       LANES-1:0] spare_valid_q,
    input logic                       credit_ok,
    input logic                       issue,
    input logic    [       LaneW-1:0] issue_slot,
    input logic                       s1_valid_q,
    input logic    [       LaneW-1:0] s1_slot_q,
    input logic                       s3_valid_q,
    input logic    [       LaneW-1:0] s3_slot_q,
    input logic                       s3_first_out_q,
    input logic                       s3_second_out,
    input logic    [      ShiftW-1:0] s3_third_shift,
    input logic    [      CountW-1:0] s3_second_count,
    input logic    [     3*ByteW-1:0] s3_emit_bytes,
    input logic    [             1:0] s3_emit_count,
    input logic                       queue_push,
    input logic                       queue_pop,
    input logic    [EngineQueueW-1:0] queue_count_q
);

  // Lane handshakes from the block coder
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane])
    else $error("%m: lane %0d valid dropped before ready", lane);

    a_lane_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] && !lane_ready[lane] |=>
        $stable(
        {lane_sym[lane], lane_last[lane], lane_none[lane]}
    ))
    else $error("%m: lane %0d beat changed while waiting", lane);

    a_lane_context :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] && !lane_none[lane] |-> lane_sym[lane].cx < CxW'(NumCx))
    else $error("%m: lane %0d context label out of range", lane);
  end

  // Spare beats
  for (genvar lane = 0; lane < LANES; lane++) begin : g_spare
    a_spare_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[lane] && lane_ready[lane] |-> !spare_valid_q[lane])
    else $error("%m: lane %0d took a beat with its spare full", lane);

    a_spare_behind :
    assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q[lane] |-> held_valid_q[lane])
    else $error("%m: lane %0d has a spare beat and no held beat", lane);
  end

  // Two lanes holding symbols keep the engine issuing every cycle
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      held_valid_q & ~lane_drop
  ) >= 2 && credit_ok |-> issue)
  else $error("%m: no decision although two lanes hold symbols");

  // A dropped pass takes no engine cycle
  a_drop_silent :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !lane_drop[issue_slot])
  else $error("%m: decision issued for a dropped pass");

  // A pass never issues in two consecutive cycles
  a_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && s1_valid_q |-> issue_slot != s1_slot_q)
  else $error("%m: pass issued on consecutive cycles");

  // At most two byte-outs per decision: the last shift never reaches zero count
  a_third_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid_q && s3_first_out_q && s3_second_out |-> s3_third_shift < s3_second_count)
  else $error("%m: renormalization needs a third byte-out");

  // Output queue
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> queue_count_q < EngineQueueW'(EngineQueueDepth))
  else $error("%m: output queue overflow");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_q != '0)
  else $error("%m: output queue underflow");

  // No 0xFF inside a pass is followed by a byte above 0x8F
  logic [ByteW-1:0] last_byte_q[LANES];
  logic [LANES-1:0] last_valid_q;
  logic stuffing_error;

  always_comb begin
    logic [ByteW-1:0] previous;
    logic             previous_valid;
    previous = last_byte_q[s3_slot_q];
    previous_valid = last_valid_q[s3_slot_q];
    stuffing_error = 1'b0;
    for (int index = 0; index < 3; index++) begin
      if (2'(index) < s3_emit_count) begin
        if (previous_valid && previous == 8'hFF && s3_emit_bytes[ByteW*index+:ByteW] > 8'h8F) begin
          stuffing_error = 1'b1;
        end
        previous = s3_emit_bytes[ByteW*index+:ByteW];
        previous_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      last_valid_q <= '0;
    end else if (s3_valid_q && s3_emit_count != '0) begin
      last_valid_q[s3_slot_q] <= 1'b1;
      last_byte_q[s3_slot_q]  <= s3_emit_bytes[ByteW*(32'(s3_emit_count)-1)+:ByteW];
    end
  end

  a_byte_stuffing :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> !stuffing_error)
  else $error("%m: 0xFF followed by a byte above 0x8F");

endmodule
