// One folded MQ engine. It keeps the coding state of every pass assigned to
// it in flops and issues one decision or flush per cycle from any lane with a
// symbol. A pass issues at most every other cycle, so the interval loop
// (stages 0 and 1) and the code register loop (stages 2 and 3) each get two
// cycles, and any two lanes with symbols keep the engine busy every cycle.
// Stage 4 packs the bytes of each pass into 32-bit words and queues them for
// the coder buffer. The symbols of a dropped pass are taken and discarded
// without issuing.
module fj_mq_engine
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned LANES = EngineSlots
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      job_start,
    input  logic                      lanes_open_next,
    input  logic          [LANES-1:0] lane_valid,
    output logic          [LANES-1:0] lane_ready,
    input  symbol_t       [LANES-1:0] lane_sym,
    input  logic          [LANES-1:0] lane_last,
    input  logic          [LANES-1:0] lane_none,
    input  logic          [LANES-1:0] lane_drop,
    output logic          [LANES-1:0] lane_finished,
    output logic                      idle,
    output logic                      out_valid,
    input  logic                      out_ready,
    output engine_entry_t             out_entry
);

  localparam int unsigned LaneW = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned LaneSlots = 1 << LaneW;
  localparam int unsigned ContextSlots = 1 << CxW;
  localparam int unsigned InflightW = 3;
  localparam logic [IntervalW-1:0] InitialInterval = 16'h8000;
  localparam logic [CountW-1:0] InitialCount = 4'd12;
  localparam logic [ByteW-1:0] StuffedByte = 8'hFF;

  typedef struct packed {
    logic [ByteW-1:0]  emit;
    logic [ByteW-1:0]  next_byte;
    logic [CodeW-1:0]  code;
    logic [CountW-1:0] count;
  } byte_out_t;

  // BYTEOUT: the pending byte leaves, with a carry or a stuffed bit
  function automatic byte_out_t byte_out(input logic [ByteW-1:0] last_byte,
                                         input logic [CodeW-1:0] code);
    byte_out_t             result;
    logic      [ByteW-1:0] incremented;
    incremented = last_byte + ByteW'(1);
    if (last_byte == StuffedByte) begin
      result.emit = last_byte;
      result.next_byte = code[27:20];
      result.code = {8'd0, code[19:0]};
      result.count = 4'd7;
    end else if (code[27] && incremented == StuffedByte) begin
      result.emit = incremented;
      result.next_byte = {1'b0, code[26:20]};
      result.code = {8'd0, code[19:0]};
      result.count = 4'd7;
    end else begin
      result.emit = code[27] ? incremented : last_byte;
      result.next_byte = code[26:19];
      result.code = {9'd0, code[18:0]};
      result.count = 4'd8;
    end
    return result;
  endfunction

  // Held lane beats, and a spare beat behind each
  logic    [       LANES-1:0] held_valid_q;
  logic    [       LANES-1:0] held_last_q;
  logic    [       LANES-1:0] held_none_q;
  symbol_t [       LANES-1:0] held_sym_q;
  logic    [       LANES-1:0] spare_valid_q;
  logic    [       LANES-1:0] spare_last_q;
  logic    [       LANES-1:0] spare_none_q;
  symbol_t [       LANES-1:0] spare_sym_q;
  logic    [       LANES-1:0] lane_ready_q;
  logic    [       LANES-1:0] lane_take;
  logic    [       LANES-1:0] held_leave;
  logic    [       LANES-1:0] spare_valid_next;

  // Pass state
  logic    [   IntervalW-1:0] interval_q        [    LANES];
  logic    [       CodeW-1:0] code_q            [    LANES];
  logic    [      CountW-1:0] count_q           [    LANES];
  logic    [       ByteW-1:0] byte_q            [    LANES];
  logic    [       LANES-1:0] byte_valid_q;
  logic    [     3*ByteW-1:0] part_q            [    LANES];
  logic    [             1:0] part_count_q      [    LANES];
  logic    [ PassLengthW-1:0] length_q          [    LANES];
  logic    [    MqStateW-1:0] context_state_q   [    LANES] [       NumCx];
  logic    [       NumCx-1:0] context_mps_q     [    LANES];

  // Read views of the lane state, padded to the slot index range
  symbol_t [   LaneSlots-1:0] held_sym_view;
  logic    [   LaneSlots-1:0] held_none_view;
  logic    [   LaneSlots-1:0] byte_valid_view;
  logic    [   IntervalW-1:0] interval_view     [LaneSlots];
  logic    [       CodeW-1:0] code_view         [LaneSlots];
  logic    [      CountW-1:0] count_view        [LaneSlots];
  logic    [       ByteW-1:0] byte_view         [LaneSlots];
  logic    [     3*ByteW-1:0] part_view         [LaneSlots];
  logic    [             1:0] part_count_view   [LaneSlots];
  logic    [ PassLengthW-1:0] length_view       [LaneSlots];
  logic    [    MqStateW-1:0] context_state_view[LaneSlots] [ContextSlots];
  logic    [ContextSlots-1:0] context_mps_view  [LaneSlots];

  assign held_none_view  = LaneSlots'(held_none_q);
  assign byte_valid_view = LaneSlots'(byte_valid_q);

  for (genvar lane = 0; lane < LaneSlots; lane++) begin : g_view
    if (lane < LANES) begin : g_lane
      assign held_sym_view[lane]   = held_sym_q[lane];
      assign interval_view[lane]   = interval_q[lane];
      assign code_view[lane]       = code_q[lane];
      assign count_view[lane]      = count_q[lane];
      assign byte_view[lane]       = byte_q[lane];
      assign part_view[lane]       = part_q[lane];
      assign part_count_view[lane] = part_count_q[lane];
      assign length_view[lane]     = length_q[lane];
      for (genvar cx = 0; cx < ContextSlots; cx++) begin : g_context
        if (cx < NumCx) begin : g_used
          assign context_state_view[lane][cx] = context_state_q[lane][cx];
        end else begin : g_pad
          assign context_state_view[lane][cx] = '0;
        end
      end
      assign context_mps_view[lane] = ContextSlots'(context_mps_q[lane]);
    end else begin : g_pad
      assign held_sym_view[lane]      = '0;
      assign interval_view[lane]      = '0;
      assign code_view[lane]          = '0;
      assign count_view[lane]         = '0;
      assign byte_view[lane]          = '0;
      assign part_view[lane]          = '0;
      assign part_count_view[lane]    = '0;
      assign length_view[lane]        = '0;
      assign context_state_view[lane] = '{default: '0};
      assign context_mps_view[lane]   = '0;
    end
  end

  // Stage registers
  logic                                         s1_valid_q;
  logic          [                   LaneW-1:0] s1_slot_q;
  logic                                         s1_flush_q;
  logic          [                     CxW-1:0] s1_cx_q;
  logic                                         s1_is_mps_q;
  logic                                         s1_mps_q;
  logic          [                     QeW-1:0] s1_qe_q;
  logic          [                MqStateW-1:0] s1_next_mps_q;
  logic          [                MqStateW-1:0] s1_next_lps_q;
  logic                                         s1_switch_q;

  logic                                         s2_valid_q;
  logic          [                   LaneW-1:0] s2_slot_q;
  logic                                         s2_flush_q;
  logic                                         s2_add_q;
  logic          [                     QeW-1:0] s2_qe_q;
  logic          [                  ShiftW-1:0] s2_shift_q;
  logic          [               IntervalW-1:0] s2_interval_q;

  logic                                         s3_valid_q;
  logic          [                   LaneW-1:0] s3_slot_q;
  logic                                         s3_flush_q;
  logic          [                   CodeW-1:0] s3_code_q;
  logic                                         s3_first_out_q;
  logic          [                  ShiftW-1:0] s3_rest_q;
  logic          [                  CountW-1:0] s3_count_q;

  logic                                         s4_valid_q;
  logic          [                   LaneW-1:0] s4_slot_q;
  logic                                         s4_flush_q;
  logic          [                 3*ByteW-1:0] s4_bytes_q;
  logic          [                         1:0] s4_byte_count_q;

  // Output queue
  engine_entry_t                                queue_q         [EngineQueueDepth];
  logic          [$clog2(EngineQueueDepth)-1:0] queue_read_q;
  logic          [$clog2(EngineQueueDepth)-1:0] queue_write_q;
  logic          [            EngineQueueW-1:0] queue_count_q;
  logic                                         queue_push;
  logic                                         queue_pop;
  engine_entry_t                                queue_in;

  // Issue
  logic          [                   LaneW-1:0] round_robin_q;
  logic          [                   LANES-1:0] eligible;
  logic                                         credit_ok;
  logic          [               InflightW-1:0] inflight;
  logic                                         issue;
  logic          [                   LaneW-1:0] issue_slot;
  logic          [                   LANES-1:0] held_pop;
  symbol_t                                      issue_sym;
  logic          [                     CxW-1:0] issue_cx;
  logic                                         issue_flush;
  logic          [                MqStateW-1:0] issue_state;
  logic                                         issue_mps;
  logic          [                     QeW-1:0] table_qe;
  logic          [                MqStateW-1:0] table_next_mps;
  logic          [                MqStateW-1:0] table_next_lps;
  logic                                         table_switch;

  // Output queue credit, registered off the issue path. It counts the
  // decisions that will be in stages 1 to 4 next cycle, each of which can
  // push one entry.
  logic                                         credit_q;

  assign inflight = InflightW'(issue) + InflightW'(s1_valid_q) + InflightW'(s2_valid_q) +
      InflightW'(s3_valid_q);
  assign credit_ok = credit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= (EngineQueueW + 1)'(queue_count_q) + (EngineQueueW + 1)'(queue_push) -
          (EngineQueueW + 1)'(queue_pop) + (EngineQueueW + 1)'(inflight) <
          (EngineQueueW + 1)'(EngineQueueDepth);
    end
  end

  // A pass that issued last cycle waits one cycle, and a dropped pass never issues
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      eligible[lane] = held_valid_q[lane] && !lane_drop[lane] && credit_ok &&
          !(s1_valid_q && s1_slot_q == LaneW'(lane));
    end
  end

  // Pick: the pass that issued two cycles ago goes again when it can, so that
  // a dense pass keeps every other cycle, and otherwise round robin. A plain
  // round robin gives a dense pass only a third of the cycles beside two others.
  logic [LaneSlots-1:0] eligible_view;

  assign eligible_view = LaneSlots'(eligible);

  always_comb begin
    logic             found_upper;
    logic [LaneW-1:0] pick_upper;
    logic [LaneW-1:0] pick_any;
    found_upper = 1'b0;
    pick_upper  = '0;
    pick_any    = '0;
    issue       = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (eligible[lane]) begin
        issue    = 1'b1;
        pick_any = LaneW'(lane);
        if (LaneW'(lane) >= round_robin_q) begin
          found_upper = 1'b1;
          pick_upper  = LaneW'(lane);
        end
      end
    end
    issue_slot = found_upper ? pick_upper : pick_any;
    if (s2_valid_q && eligible_view[s2_slot_q]) issue_slot = s2_slot_q;
  end

  // A held beat leaves when it issues, except a last decision, which stays
  // as the pass flush. A dropped pass's beats leave one per cycle unissued.
  logic [LANES-1:0] held_discard;
  logic [LANES-1:0] held_final;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      held_pop[lane] = issue && issue_slot == LaneW'(lane) &&
          (held_none_q[lane] || !held_last_q[lane]);
    end
  end

  assign held_discard = held_valid_q & lane_drop;
  assign held_leave = held_pop | held_discard;
  assign held_final = held_leave & held_last_q;

  // The lane ready is a register, so a lane takes a beat only while its spare
  // is empty, and the spare covers the cycle in which the held beat leaves
  assign lane_ready = lane_ready_q;
  assign lane_take = lane_valid & lane_ready_q;
  assign spare_valid_next = (spare_valid_q & ~held_leave) | (lane_take & held_valid_q & ~held_leave);

  // Lanes whose last beat has left in this job
  logic [LANES-1:0] finished_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      finished_q <= '0;
    end else begin
      finished_q <= finished_q | held_final;
    end
  end

  assign lane_finished = finished_q;
  assign idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && queue_count_q == '0;

  // Stage 0: context read and table
  assign issue_sym = held_sym_view[issue_slot];
  assign issue_cx = (issue_sym.cx < CxW'(NumCx)) ? issue_sym.cx : '0;
  assign issue_flush = held_none_view[issue_slot];
  assign issue_state = context_state_view[issue_slot][issue_cx];
  assign issue_mps = context_mps_view[issue_slot][issue_cx];

  fj_mq_table u_table (
      .state     (issue_state),
      .qe        (table_qe),
      .next_mps  (table_next_mps),
      .next_lps  (table_next_lps),
      .switch_mps(table_switch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q  <= '0;
      held_last_q   <= '0;
      held_none_q   <= '0;
      held_sym_q    <= '0;
      spare_valid_q <= '0;
      spare_last_q  <= '0;
      spare_none_q  <= '0;
      lane_ready_q  <= '0;
      round_robin_q <= '0;
      s1_valid_q    <= 1'b0;
      s1_slot_q     <= '0;
      s1_flush_q    <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (held_leave[lane] && spare_valid_q[lane]) begin
          held_last_q[lane] <= spare_last_q[lane];
          held_none_q[lane] <= spare_none_q[lane];
          held_sym_q[lane]  <= spare_sym_q[lane];
        end else if (lane_take[lane] && (held_leave[lane] || !held_valid_q[lane])) begin
          held_valid_q[lane] <= 1'b1;
          held_last_q[lane]  <= lane_last[lane] || lane_none[lane];
          held_none_q[lane]  <= lane_none[lane];
          held_sym_q[lane]   <= lane_sym[lane];
        end else if (held_leave[lane]) begin
          held_valid_q[lane] <= 1'b0;
        end else if (issue && issue_slot == LaneW'(lane)) begin
          // Last decision issued: the beat stays as the pass flush
          held_none_q[lane] <= 1'b1;
        end

        if (lane_take[lane] && held_valid_q[lane] && !held_leave[lane]) begin
          spare_last_q[lane] <= lane_last[lane] || lane_none[lane];
          spare_none_q[lane] <= lane_none[lane];
          spare_sym_q[lane]  <= lane_sym[lane];
        end
      end
      spare_valid_q <= spare_valid_next;
      lane_ready_q  <= {LANES{lanes_open_next}} & ~spare_valid_next;
      if (issue) begin
        round_robin_q <= (issue_slot == LaneW'(LANES - 1)) ? '0 : issue_slot + LaneW'(1);
      end
      s1_valid_q <= issue;
      if (issue) begin
        s1_slot_q  <= issue_slot;
        s1_flush_q <= issue_flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_cx_q       <= issue_cx;
      s1_is_mps_q   <= issue_sym.d == issue_mps;
      s1_mps_q      <= issue_mps;
      s1_qe_q       <= table_qe;
      s1_next_mps_q <= table_next_mps;
      s1_next_lps_q <= table_next_lps;
      s1_switch_q   <= table_switch;
    end
  end

  // Stage 1: interval, conditional exchange and renormalization
  logic [IntervalW-1:0] s1_interval;
  logic [IntervalW-1:0] s1_difference;
  logic                 s1_exchange;
  logic [IntervalW-1:0] s1_new_interval;
  logic                 s1_add;
  logic                 s1_renormalize;
  logic [   ShiftW-1:0] s1_shift;

  assign s1_interval   = interval_view[s1_slot_q];
  assign s1_difference = s1_interval - s1_qe_q;
  assign s1_exchange   = s1_difference < s1_qe_q;

  always_comb begin
    if (s1_is_mps_q) begin
      s1_renormalize  = !s1_difference[IntervalW-1];
      s1_new_interval = (s1_renormalize && s1_exchange) ? s1_qe_q : s1_difference;
      s1_add          = !s1_exchange;
    end else begin
      s1_renormalize  = 1'b1;
      s1_new_interval = s1_exchange ? s1_difference : s1_qe_q;
      s1_add          = s1_exchange;
    end
  end

  assign s1_shift = leading_zeros(s1_new_interval);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_slot_q  <= '0;
      s2_flush_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_slot_q  <= s1_slot_q;
        s2_flush_q <= s1_flush_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_add_q      <= s1_add;
      s2_qe_q       <= s1_qe_q;
      s2_shift_q    <= s1_shift;
      s2_interval_q <= s1_interval;
    end
  end

  // Stage 2: code register add, or SETBITS for a flush, and the first shift
  logic [  CodeW-1:0] s2_code;
  logic [ CountW-1:0] s2_count;
  logic [IntervalW:0] s2_low_sum;
  logic [  CodeW-1:0] s2_code_set;
  logic               s2_first_out;
  logic [ ShiftW-1:0] s2_first_shift;

  assign s2_code = code_view[s2_slot_q];
  assign s2_count = count_view[s2_slot_q];
  assign s2_low_sum = {1'b0, s2_code[IntervalW-1:0]} + {1'b0, s2_interval_q};

  always_comb begin
    if (s2_flush_q) begin
      s2_code_set    = {s2_code[CodeW-1:IntervalW], s2_low_sum[IntervalW] ? 16'hFFFF : 16'h7FFF};
      s2_first_out   = 1'b1;
      s2_first_shift = s2_count;
    end else begin
      s2_code_set    = s2_code + (s2_add_q ? CodeW'(s2_qe_q) : '0);
      s2_first_out   = s2_shift_q >= s2_count;
      s2_first_shift = s2_first_out ? s2_count : s2_shift_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_slot_q  <= '0;
      s3_flush_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_slot_q  <= s2_slot_q;
        s3_flush_q <= s2_flush_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_code_q      <= s2_code_set << s2_first_shift;
      s3_first_out_q <= s2_first_out;
      s3_rest_q      <= s2_flush_q ? '0 : s2_shift_q - s2_count;
      s3_count_q     <= s2_count - s2_shift_q;
    end
  end

  // Stage 3: up to two byte-outs and the final byte of a flush
  logic      [  ByteW-1:0] s3_byte;
  byte_out_t               s3_first;
  byte_out_t               s3_second;
  logic                    s3_second_out;
  logic      [ ShiftW-1:0] s3_second_shift;
  logic      [  CodeW-1:0] s3_code_second;
  logic      [ ShiftW-1:0] s3_third_shift;
  logic      [  CodeW-1:0] s3_new_code;
  logic      [ CountW-1:0] s3_new_count;
  logic      [  ByteW-1:0] s3_new_byte;
  logic      [        2:0] s3_emit_valid;
  logic      [3*ByteW-1:0] s3_emit_bytes;
  logic      [        1:0] s3_emit_count;

  assign s3_byte  = byte_view[s3_slot_q];
  assign s3_first = byte_out(s3_byte, s3_code_q);

  always_comb begin
    s3_second_out = s3_flush_q || (s3_rest_q >= s3_first.count);
    s3_second_shift = s3_second_out ? s3_first.count : s3_rest_q;
    s3_code_second = s3_first.code << s3_second_shift;
    s3_second = byte_out(s3_first.next_byte, s3_code_second);
    s3_third_shift = s3_flush_q ? '0 : s3_rest_q - s3_first.count;

    if (!s3_first_out_q) begin
      s3_new_code  = s3_code_q;
      s3_new_count = s3_count_q;
      s3_new_byte  = s3_byte;
    end else if (!s3_second_out) begin
      s3_new_code  = s3_code_second;
      s3_new_count = s3_first.count - s3_rest_q;
      s3_new_byte  = s3_first.next_byte;
    end else begin
      s3_new_code  = s3_second.code << s3_third_shift;
      s3_new_count = s3_second.count - s3_third_shift;
      s3_new_byte  = s3_second.next_byte;
    end

    // The byte before the codeword start is never emitted, nor a final 0xFF
    s3_emit_valid[0] = s3_first_out_q && byte_valid_view[s3_slot_q];
    s3_emit_valid[1] = s3_first_out_q && s3_second_out;
    s3_emit_valid[2] = s3_flush_q && s3_new_byte != StuffedByte;

    s3_emit_bytes = '0;
    s3_emit_count = '0;
    if (s3_emit_valid[0]) begin
      s3_emit_bytes[ByteW*s3_emit_count+:ByteW] = s3_first.emit;
      s3_emit_count = s3_emit_count + 2'd1;
    end
    if (s3_emit_valid[1]) begin
      s3_emit_bytes[ByteW*s3_emit_count+:ByteW] = s3_second.emit;
      s3_emit_count = s3_emit_count + 2'd1;
    end
    if (s3_emit_valid[2]) begin
      s3_emit_bytes[ByteW*s3_emit_count+:ByteW] = s3_new_byte;
      s3_emit_count = s3_emit_count + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_slot_q  <= '0;
      s4_flush_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_slot_q  <= s3_slot_q;
        s4_flush_q <= s3_flush_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_bytes_q      <= s3_emit_bytes;
      s4_byte_count_q <= s3_emit_count;
    end
  end

  // Stage 4: word packing per pass
  logic [    6*ByteW-1:0] s4_merged;
  logic [            2:0] s4_total;
  logic                   s4_full;
  logic [            2:0] s4_rest;
  logic [PassLengthW-1:0] s4_length;

  assign s4_merged = {24'd0, part_view[s4_slot_q]} |
      ({24'd0, s4_bytes_q} << (ByteW * part_count_view[s4_slot_q]));
  assign s4_total = 3'(part_count_view[s4_slot_q]) + 3'(s4_byte_count_q);
  assign s4_full = s4_total >= 3'd4;
  assign s4_rest = s4_total - 3'd4;
  assign s4_length = length_view[s4_slot_q] + PassLengthW'(s4_byte_count_q);

  always_comb begin
    queue_push = s4_valid_q && (s4_full || s4_flush_q);
    queue_in.slot = EngineSlotW'(s4_slot_q);
    queue_in.word0 = s4_merged[WordW-1:0];
    queue_in.word1 = {16'd0, s4_merged[6*ByteW-1:WordW]};
    queue_in.last = s4_flush_q;
    queue_in.length = s4_length;
    queue_in.two_words = s4_flush_q && s4_full && s4_rest != '0;
  end

  // Pass state writes
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        interval_q[lane]    <= InitialInterval;
        code_q[lane]        <= '0;
        count_q[lane]       <= InitialCount;
        byte_q[lane]        <= '0;
        part_q[lane]        <= '0;
        part_count_q[lane]  <= '0;
        length_q[lane]      <= '0;
        context_mps_q[lane] <= '0;
        for (int cx = 0; cx < NumCx; cx++) begin
          context_state_q[lane][cx] <= initial_state(cx);
        end
      end
      byte_valid_q <= '0;
    end else begin
      if (s1_valid_q && !s1_flush_q) begin
        interval_q[s1_slot_q] <= s1_new_interval << s1_shift;
        if (s1_is_mps_q) begin
          if (s1_renormalize) context_state_q[s1_slot_q][s1_cx_q] <= s1_next_mps_q;
        end else begin
          context_state_q[s1_slot_q][s1_cx_q] <= s1_next_lps_q;
          context_mps_q[s1_slot_q][s1_cx_q]   <= s1_mps_q ^ s1_switch_q;
        end
      end
      if (s3_valid_q) begin
        code_q[s3_slot_q]  <= s3_new_code;
        count_q[s3_slot_q] <= s3_new_count;
        byte_q[s3_slot_q]  <= s3_new_byte;
        if (s3_first_out_q) byte_valid_q[s3_slot_q] <= 1'b1;
      end
      if (s4_valid_q) begin
        length_q[s4_slot_q] <= s4_length;
        if (s4_flush_q) begin
          part_q[s4_slot_q]       <= '0;
          part_count_q[s4_slot_q] <= '0;
        end else if (s4_full) begin
          part_q[s4_slot_q]       <= {8'd0, s4_merged[6*ByteW-1:WordW]};
          part_count_q[s4_slot_q] <= 2'(s4_rest);
        end else begin
          part_q[s4_slot_q]       <= s4_merged[3*ByteW-1:0];
          part_count_q[s4_slot_q] <= 2'(s4_total);
        end
      end
    end
  end

  // Output queue
  assign queue_pop = out_valid && out_ready;
  assign out_valid = queue_count_q != '0;
  assign out_entry = queue_q[queue_read_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + 1'b1;
      if (queue_pop) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + EngineQueueW'(queue_push) - EngineQueueW'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) queue_q[queue_write_q] <= queue_in;
  end

endmodule
