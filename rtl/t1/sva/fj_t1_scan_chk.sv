// Scan order checks: the columns of a stripe enter the scan back to back
module fj_t1_scan_chk
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               step,
    input logic               column_valid,
    input logic [   RowW-1:0] rows,
    input logic [ColumnW-1:0] column,
    input logic [StripeW-1:0] stripe,
    input logic               final_column
);

  logic               previous_real;
  logic [ColumnW-1:0] previous_column;
  logic [StripeW-1:0] previous_stripe;

  // Last column loaded into the look-ahead, empty columns included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_real   <= 1'b0;
      previous_column <= '0;
      previous_stripe <= '0;
    end else if (step) begin
      previous_real   <= column_valid && rows != '0;
      previous_column <= column;
      previous_stripe <= stripe;
    end
  end

  // A column after the first of its stripe follows its left neighbour directly,
  // so no empty column can be taken for that neighbour
  assert property (@(posedge clk) disable iff (!rst_n)
      step && column_valid && rows != '0 && column != '0 |->
      previous_real && previous_column + 1'b1 == column && previous_stripe == stripe)
  else $error("stripe column entered the scan apart from its left neighbour");

  // The first column of a stripe follows a pad, never a column
  assert property (@(posedge clk) disable iff (!rst_n)
      step && column_valid && rows != '0 && column == '0 |-> !previous_real)
  else $error("first column of a stripe entered the scan right behind another column");

  // Nothing follows a job's final pad but empty columns or the next job's pad
  assert property (@(posedge clk) disable iff (!rst_n)
      step && column_valid && final_column |-> rows == '0)
  else $error("final column of a job carries rows");

endmodule
