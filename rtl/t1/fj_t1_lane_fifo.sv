// Symbol FIFO of one lane. It takes up to MaxWrite symbols of one pass in a
// cycle. The last symbol of a pass is known only when the scan ends, so the
// tail entry is held back until the pass is closed: closing marks the tail as
// last, or pushes a none entry when the pass had no decision. The next job's
// pass on the lane may follow in the cycle after the close.
module fj_t1_lane_fifo
  import fj_pkg::*;
  import fj_t1_pkg::*;
#(
    parameter int unsigned MaxWrite = GroupSize
) (
    input logic clk,
    input logic rst_n,

    input logic   push,
    input group_t group,
    input logic   close,

    output logic room,
    output logic close_room,

    output logic    out_valid,
    input  logic    out_ready,
    output symbol_t out_symbol,
    output logic    out_last,
    output logic    out_none
);

  localparam int unsigned PointerW = $clog2(LaneDepth);

  lane_entry_t                   entries       [LaneDepth];
  logic        [   PointerW-1:0] write_pointer;
  logic        [   PointerW-1:0] read_pointer;
  logic        [ LaneCountW-1:0] count;
  logic                          written;
  logic        [GroupCountW-1:0] push_count;
  logic                          push_none;
  logic                          mark_last;
  logic                          pop;
  lane_entry_t                   head;

  assign push_count = push ? group.count : '0;
  assign push_none = close && !written;
  assign mark_last = close && written;
  assign room = count <= LaneCountW'(LaneDepth - MaxWrite);
  assign close_room = written || count < LaneCountW'(LaneDepth);

  // Storage
  always_ff @(posedge clk) begin
    for (int e = 0; e < LaneDepth; e++) begin
      logic [PointerW-1:0] offset;
      offset = PointerW'(e) - write_pointer;
      if (push_none && offset == '0) begin
        entries[e] <= '{symbol: '0, last: 1'b1, none: 1'b1};
      end else if (LaneCountW'(offset) < LaneCountW'(push_count) && offset < PointerW'(MaxWrite)) begin
        entries[e] <= '{symbol: group.symbol[offset[1:0]], last: 1'b0, none: 1'b0};
      end else if (mark_last && offset == '1) begin
        entries[e].last <= 1'b1;
      end
    end
  end

  // Pointers, fill and the pass state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
      written <= 1'b0;
    end else begin
      write_pointer <= write_pointer + PointerW'(push_count) + PointerW'(push_none);
      read_pointer <= read_pointer + PointerW'(pop);
      count <= count + LaneCountW'(push_count) + LaneCountW'(push_none) - LaneCountW'(pop);
      if (close) written <= 1'b0;
      else if (push_count != '0) written <= 1'b1;
    end
  end

  // A lone entry leaves only once its pass is closed
  assign head = entries[read_pointer];
  assign out_valid = count > LaneCountW'(1) || (count == LaneCountW'(1) && head.last);
  assign pop = out_valid && out_ready;
  assign out_symbol = head.symbol;

  // The flags are held low while nothing is offered, because the entries are
  // not reset and the flags are read as control.
  assign out_last = out_valid && head.last;
  assign out_none = out_valid && head.none;

endmodule
