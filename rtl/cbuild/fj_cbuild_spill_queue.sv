// Queue of finished groups in send order. Every entry is visible, so a
// staged beat that is about to be overwritten can be found: a write of beat
// j of a column conflicts with a queued group of the same column that still
// has j staged and not yet read.
module fj_cbuild_spill_queue
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          push_valid,
    output logic                          push_ready,
    input  group_t                        push_data,
    output logic                          head_valid,
    input  logic                          pop,
    output group_t                        head,
    input  logic         [BeatIndexW-1:0] head_read,
    input  column_slot_t                  probe_slot,
    input  logic         [BeatIndexW-1:0] probe_beat,
    output logic                          conflict
);

  group_t              entries_q[DEPTH];
  logic   [ DEPTH-1:0] valid_q;
  logic   [  PtrW-1:0] head_q;
  logic   [  PtrW-1:0] tail_q;
  logic   [CountW-1:0] count_q;
  logic                push;
  logic   [ DEPTH-1:0] hit;

  assign push       = push_valid && push_ready;
  assign push_ready = rst_n && count_q != CountW'(DEPTH);
  assign head_valid = count_q != '0;
  assign head       = entries_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= tail_q == PtrW'(DEPTH - 1) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= head_q == PtrW'(DEPTH - 1) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entries_q[tail_q] <= push_data;
  end

  // Staged beats not yet read
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      hit[i] = valid_q[i] && entries_q[i].slot == probe_slot && probe_beat < entries_q[i].staged &&
          !(PtrW'(i) == head_q && probe_beat < head_read);
    end
  end

  assign conflict = hit != '0;

endmodule
