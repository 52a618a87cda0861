// Stripe-column scan of one coder. Columns move through two look-ahead
// registers and three scan registers in steps: at each step the significance
// propagation of a whole column is formed, one column ahead of the column
// being coded, and the coded column then spends one cycle per row (one for a
// pad) in the window while its neighbourhoods go out. The last row of each
// column is kept in a line register for the stripe below. Jobs follow each
// other without a restart, their pad columns keeping them apart, and every
// column reads the plane masks of its own job bank.
module fj_t1_scan
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 advance,
    input logic [MaxPlanes-1:0] spp_ok    [NumBanks],
    input logic [MaxPlanes-1:0] cleanup_ok[NumBanks],

    input  logic        column_valid,
    input  raw_column_t column,
    output logic        column_pop,

    output neighbourhood_t view_q
);

  look_column_t                                   look_next;
  look_column_t                                   look_right;
  scan_column_t                                   scan_right;
  scan_column_t                                   scan_middle;
  scan_column_t                                   scan_left;

  above_t                                         line         [NumColumns];
  above_t                                         line_data;
  above_t                                         above_in;
  logic                                           line_write;

  logic                                           flushing;
  logic                                           pending;
  logic           [ RowIndexW-1:0]                row;
  logic                                           last_row;
  logic                                           row_fire;
  logic                                           step;

  logic           [StripeRows-1:0][MaxPlanes-1:0] spp_new;
  logic           [StripeRows-1:0][MaxPlanes-1:0] spp_visit;
  scan_column_t                                   scanned;
  look_column_t                                   loaded;
  neighbourhood_t                                 window_view;

  // Step control. While a job's final pad is still ahead of the window and
  // nothing has been loaded behind it, empty columns are stepped in when the
  // next job has no column ready, so that a job ends without waiting for the
  // next one. Once the next job's first column is in, the scan waits for its
  // columns instead, because an empty column between two of them would be
  // taken for a neighbour.
  logic                                           behind_final;

  assign last_row = {1'b0, row} + 1'b1 >= scan_middle.rows;
  assign row_fire = advance && pending;
  assign flushing = behind_final && (look_next.final_column || look_right.final_column ||
      scan_right.final_column || (scan_middle.final_column && pending));
  assign step = advance && (column_valid || flushing) && (!pending || last_row);
  assign column_pop = step && column_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) behind_final <= 1'b0;
    else if (column_pop) behind_final <= column.final_column;
  end

  // Significance propagation of the column entering the scan registers
  fj_t1_spp_column u_spp (
      .left     (scan_right),
      .center   (look_right),
      .right    (look_next),
      .plane_ok (spp_ok[look_right.bank]),
      .spp_new  (spp_new),
      .spp_visit(spp_visit)
  );

  always_comb begin
    scanned.bank = look_right.bank;
    scanned.rows = look_right.rows;
    scanned.final_column = look_right.final_column;
    scanned.above = look_right.above;
    scanned.coef = look_right.coef;
    scanned.spp_new = spp_new;
    scanned.spp_visit = spp_visit;
  end

  // Line register, with the column just written forwarded to a block one column wide
  assign line_write = step && look_right.rows != '0;
  assign line_data = '{
          sign: look_right.coef[StripeRows-1].sign,
          reach: look_right.coef[StripeRows-1].reach[MagW:0],
          spp_new: spp_new[StripeRows-1]
      };

  always_ff @(posedge clk) begin
    if (line_write) line[look_right.column] <= line_data;
  end

  always_comb begin
    if (column.rows == '0 || column.stripe == '0) above_in = '0;
    else if (line_write && look_right.column == column.column) above_in = line_data;
    else above_in = line[column.column];
  end

  // Column entering the look-ahead, or an empty column while flushing
  always_comb begin
    loaded = '0;
    if (column_valid) begin
      loaded.bank = column.bank;
      loaded.rows = column.rows;
      loaded.final_column = column.final_column;
      loaded.column = column.column;
      loaded.above = above_in;
      for (int r = 0; r < StripeRows; r++) loaded.coef[r] = expand(column.coef[r]);
    end
  end

  // Column registers: control and bank are reset, data is written at every step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_next.bank <= 1'b0;
      look_right.bank <= 1'b0;
      scan_right.bank <= 1'b0;
      scan_middle.bank <= 1'b0;
      scan_left.bank <= 1'b0;
      look_next.rows <= '0;
      look_next.final_column <= 1'b0;
      look_right.rows <= '0;
      look_right.final_column <= 1'b0;
      scan_right.rows <= '0;
      scan_right.final_column <= 1'b0;
      scan_middle.rows <= '0;
      scan_middle.final_column <= 1'b0;
      scan_left.rows <= '0;
      scan_left.final_column <= 1'b0;
    end else if (step) begin
      look_next.bank <= loaded.bank;
      look_right.bank <= look_next.bank;
      scan_right.bank <= scanned.bank;
      scan_middle.bank <= scan_right.bank;
      scan_left.bank <= scan_middle.bank;
      look_next.rows <= loaded.rows;
      look_next.final_column <= loaded.final_column;
      look_right.rows <= look_next.rows;
      look_right.final_column <= look_next.final_column;
      scan_right.rows <= scanned.rows;
      scan_right.final_column <= scanned.final_column;
      scan_middle.rows <= scan_right.rows;
      scan_middle.final_column <= scan_right.final_column;
      scan_left.rows <= scan_middle.rows;
      scan_left.final_column <= scan_middle.final_column;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      look_next.column <= loaded.column;
      look_next.above <= loaded.above;
      look_next.coef <= loaded.coef;
      look_right.column <= look_next.column;
      look_right.above <= look_next.above;
      look_right.coef <= look_next.coef;
      scan_right.above <= scanned.above;
      scan_right.coef <= scanned.coef;
      scan_right.spp_new <= scanned.spp_new;
      scan_right.spp_visit <= scanned.spp_visit;
      scan_middle.above <= scan_right.above;
      scan_middle.coef <= scan_right.coef;
      scan_middle.spp_new <= scan_right.spp_new;
      scan_middle.spp_visit <= scan_right.spp_visit;
      scan_left.above <= scan_middle.above;
      scan_left.coef <= scan_middle.coef;
      scan_left.spp_new <= scan_middle.spp_new;
      scan_left.spp_visit <= scan_middle.spp_visit;
    end
  end

  // Row sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      row <= '0;
    end else if (step) begin
      pending <= 1'b1;
      row <= '0;
    end else if (row_fire) begin
      if (last_row) pending <= 1'b0;
      else row <= row + 1'b1;
    end
  end

  // Neighbourhood of the current row
  fj_t1_window u_window (
      .left      (scan_left),
      .middle    (scan_middle),
      .right     (scan_right),
      .row       (row),
      .cleanup_ok(cleanup_ok[scan_middle.bank]),
      .view      (window_view)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_q.valid <= 1'b0;
      view_q.final_token <= 1'b0;
      view_q.bank <= 1'b0;
    end else if (advance) begin
      view_q.valid <= row_fire && window_view.valid;
      view_q.final_token <= row_fire && window_view.final_token;
      view_q.bank <= window_view.bank;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      view_q.row <= window_view.row;
      view_q.sign <= window_view.sign;
      view_q.magnitude <= window_view.magnitude;
      view_q.plane <= window_view.plane;
    end
  end

endmodule
