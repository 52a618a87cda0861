// Slot read checks: reads stay inside the job's block, responses arrive where expected
module fj_t1_fetch_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           read_valid,
    input logic        [   SlotAddrW-1:0] read_addr,
    input logic        [   BlockDimW-1:0] width,
    input logic        [   BlockDimW-1:0] height,
    input logic                           response_valid,
    input logic                           expect_response,
    input logic                           fifo_push,
    input logic                           fifo_ready,
    input logic        [ColumnCountW-1:0] reserved,
    input logic                           start,
    input logic                           issue_valid,
    input logic                           issue_complete,
    input logic                           issue_job_end,
    input logic        [   BlockDimW-1:0] issue_width,
    input logic        [   BlockDimW-1:0] issue_height,
    input logic        [StripeCountW-1:0] issue_stripes,
    input logic                           column_pop,
    input raw_column_t                    fifo_data
);

  logic [StripeW-1:0] stripe;
  logic [ColumnW-1:0] column;
  logic               half;
  logic [BlockDimW:0] first_row;

  assign {stripe, column, half} = read_addr;
  assign first_row = {1'b0, stripe, 2'b00} + {{(BlockDimW - 1) {1'b0}}, half, 1'b0};

  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> {1'b0, column} < width && first_row < {1'b0, height})
  else $error("slot read outside the job's block");

  assert property (@(posedge clk) disable iff (!rst_n) expect_response == response_valid)
  else $error("slot response does not match the reads issued");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready)
  else $error("column FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) reserved <= ColumnCountW'(ColumnDepth))
  else $error("more columns in flight than the column FIFO holds");

  // Known control. The branches of the sequencer and the FIFO would absorb an unknown
  // job field or coefficient in simulation, where the gates carry it on. Coefficients
  // count as control here, because their bits set each lane's decision count.
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, issue_valid, read_valid, fifo_push, column_pop, reserved}
  ))
  else $error("unknown fetch control");

  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !$isunknown(
      {issue_complete, issue_job_end, issue_width, issue_height, issue_stripes}
  ))
  else $error("unknown job geometry in a fetch step");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !$isunknown(fifo_data))
  else $error("unknown coefficient or tag in a column");

endmodule
