// Staging of finished beats and the send order of groups. A beat that does
// not end its group is written to its column's place in a single-port beat
// RAM. The beat that ends a group travels with the group into the queue.
// The drain reads the head group's staged beats, appends its last beat and
// zero padding up to nine beats, and queues the burst's address. RAM writes
// have priority over drain reads, but never overwrite a staged beat that the
// drain has not read yet.
module fj_cbuild_spill_stage
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       entry_valid,
    output logic                       entry_ready,
    input  beat_entry_t                entry,
    output logic                       burst_valid,
    input  logic                       burst_ready,
    output burst_t                     burst,
    output logic                       beat_valid,
    input  logic                       beat_ready,
    output logic        [AxiDataW-1:0] beat_data,
    output logic                       beat_staged
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = SendBeats;
  localparam int unsigned OutCountW = SendCountW;

  typedef enum logic [1:0] {
    SOURCE_RAM  = 2'd0,
    SOURCE_LAST = 2'd1,
    SOURCE_ZERO = 2'd2
  } source_e;

  // Writer
  logic                     phase_q;
  logic    [  AxiDataW-1:0] current_data;
  logic    [BeatIndexW-1:0] current_beat;
  logic                     current_end;
  logic                     current_last;
  group_t                   group_in;
  logic                     conflict;
  logic                     ram_write;
  logic                     group_push;
  logic                     group_ready;
  logic                     step;

  // Drain
  logic                     head_valid;
  group_t                   head;
  logic                     head_pop;
  logic    [BeatIndexW-1:0] drain_beat_q;
  logic                     drain_start;
  logic                     drain_staged;
  logic                     drain_issue;
  logic                     ram_read;
  logic                     source_valid_q;
  source_e                  source_q;
  logic    [  AxiDataW-1:0] source_data_q;
  logic    [  AxiDataW-1:0] ram_data;
  logic    [ OutCountW-1:0] out_count;
  logic                     out_space;

  // Current beat of the head entry
  assign current_data = phase_q ? entry.data_second : entry.data_first;
  assign current_beat = phase_q ? entry.beat_second : entry.beat_first;
  assign current_end  = phase_q || entry.end_first;
  assign current_last = phase_q || !entry.second;

  always_comb begin
    group_in = '{
        addr: phase_q ? entry.addr_second : entry.addr_first,
        slot: entry.slot,
        staged: current_beat,
        last_data: current_data,
        meta: entry.meta
    };
    if (!current_last) begin
      group_in.meta.progress = 1'b0;
      group_in.meta.tile_end = 1'b0;
    end
  end

  assign ram_write   = entry_valid && !current_end && !conflict;
  assign group_push  = entry_valid && current_end;
  assign step        = ram_write || (group_push && group_ready);
  assign entry_ready = step && current_last;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= 1'b0;
    else if (step) phase_q <= !current_last;
  end

  // Finished groups
  fj_cbuild_spill_queue #(
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(group_push),
      .push_ready(group_ready),
      .push_data (group_in),
      .head_valid(head_valid),
      .pop       (head_pop),
      .head      (head),
      .head_read (drain_beat_q),
      .probe_slot(entry.slot),
      .probe_beat(current_beat),
      .conflict  (conflict)
  );

  // Drain of the head group, one beat per cycle while the output has room
  assign out_space = OutCountW'(out_count) + OutCountW'(source_valid_q) < OutCountW'(OutDepth);
  assign drain_start = drain_beat_q == '0;
  assign drain_staged = drain_beat_q < head.staged;
  assign drain_issue = head_valid && out_space && (!drain_start || burst_ready) &&
      !(drain_staged && ram_write);
  assign ram_read = drain_issue && drain_staged;
  assign head_pop = drain_issue && drain_beat_q == BeatIndexW'(GroupBeats - 1);
  assign burst_valid = drain_issue && drain_start;
  assign burst = '{addr: head.addr, meta: head.meta};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_beat_q   <= '0;
      source_valid_q <= 1'b0;
    end else begin
      if (head_pop) drain_beat_q <= '0;
      else if (drain_issue) drain_beat_q <= drain_beat_q + 1'b1;
      source_valid_q <= drain_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      source_q      <= drain_staged ? SOURCE_RAM :
          drain_beat_q == head.staged ? SOURCE_LAST : SOURCE_ZERO;
      source_data_q <= head.last_data;
    end
  end

  // Beat RAM: one column's eight staged beats at column * 8
  fj_ram_sp #(
      .DEPTH(BeatRamDepth),
      .WIDTH(AxiDataW)
  ) u_beat_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ce(ram_write || ram_read),
      .we(ram_write),
      .addr (ram_write ? {entry.slot, current_beat[StagedBeatW-1:0]} :
          {head.slot, drain_beat_q[StagedBeatW-1:0]}),
      .wdata(current_data),
      .rdata(ram_data)
  );

  // Beats to send
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH     (AxiDataW),
      .DEPTH     (OutDepth),
      .OUTPUT_REG(1'b1)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(source_valid_q),
      .in_ready(),
      .in_data(source_q == SOURCE_RAM ? ram_data : source_q == SOURCE_LAST ? source_data_q : '0),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat_data),
      .count(out_count),
      .full(),
      .empty(),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_staged = source_valid_q;

endmodule
