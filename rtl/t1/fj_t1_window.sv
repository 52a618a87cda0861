// Neighbourhood of one coefficient in all plane slots, from the three stripe
// columns around it and the row above the stripe. Each pass sees its own
// state: the significance propagation sees earlier neighbours after the pass
// and later ones before it, the cleanup sees earlier neighbours at the end of
// the plane and later ones after the significance propagation, and the
// refinement sees everything after the significance propagation.
// Column records and entries pass whole, and each view reads only some of their fields
/* verilator lint_off UNUSEDSIGNAL */
module fj_t1_window
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input  scan_column_t                   left,
    input  scan_column_t                   middle,
    input  scan_column_t                   right,
    input  logic           [RowIndexW-1:0] row,
    input  logic           [MaxPlanes-1:0] cleanup_ok,
    output neighbourhood_t                 view
);

  // Entry 0 is the row above, 1 to 4 the stripe rows, and the rest up to the
  // index range the insignificant row below
  localparam int unsigned EntryW = 3;
  localparam int unsigned NumEntries = 1 << EntryW;

  typedef struct packed {
    logic                 sign;
    logic [MaxPlanes-1:0] finished;
    logic [MaxPlanes-1:0] prior;
    logic [MaxPlanes-1:0] after;
  } entry_t;

  function automatic entry_t above_entry(input above_t above);
    above_entry.sign = above.sign;
    above_entry.finished = above.reach[MagW-1:0];
    above_entry.prior = above.reach[MagW:1];
    above_entry.after = above.reach[MagW:1] | above.spp_new;
  endfunction

  function automatic entry_t row_entry(input scan_column_t source, input int r);
    row_entry.sign = source.coef[r].sign;
    row_entry.finished = source.coef[r].reach[MagW-1:0];
    row_entry.prior = source.coef[r].reach[MagW:1];
    row_entry.after = source.coef[r].reach[MagW:1] | source.spp_new[r];
  endfunction

  // Significance counts and sign contributions of one view
  function automatic view_t make_view(
      input logic north, input logic south, input logic west, input logic east,
      input logic north_west, input logic north_east, input logic south_west,
      input logic south_east, input logic north_sign, input logic south_sign, input logic west_sign,
      input logic east_sign);
    logic horizontal_plus;
    logic horizontal_minus;
    logic vertical_plus;
    logic vertical_minus;
    make_view.horizontal = {1'b0, west} + {1'b0, east};
    make_view.vertical = {1'b0, north} + {1'b0, south};
    make_view.diagonal = {2'b0, north_west} + {2'b0, north_east} + {2'b0, south_west} +
        {2'b0, south_east};
    horizontal_plus = (west && !west_sign) || (east && !east_sign);
    horizontal_minus = (west && west_sign) || (east && east_sign);
    vertical_plus = (north && !north_sign) || (south && !south_sign);
    vertical_minus = (north && north_sign) || (south && south_sign);
    make_view.horizontal_pos = horizontal_plus && !horizontal_minus;
    make_view.horizontal_neg = horizontal_minus && !horizontal_plus;
    make_view.vertical_pos = vertical_plus && !vertical_minus;
    make_view.vertical_neg = vertical_minus && !vertical_plus;
  endfunction

  entry_t                 left_entry     [NumEntries];
  entry_t                 middle_entry   [NumEntries];
  entry_t                 right_entry    [NumEntries];

  logic   [   EntryW-1:0] north_index;
  logic   [   EntryW-1:0] center_index;
  logic   [   EntryW-1:0] south_index;
  entry_t                 north;
  entry_t                 center;
  entry_t                 south;
  entry_t                 west;
  entry_t                 east;
  entry_t                 north_west;
  entry_t                 north_east;
  entry_t                 south_west;
  entry_t                 south_east;
  logic   [MaxPlanes-1:0] north_east_spp;
  logic   [MaxPlanes-1:0] north_east_cup;

  logic   [MaxPlanes-1:0] run_blocked;
  logic   [MaxPlanes-1:0] run_ok;

  // Column entries
  always_comb begin
    left_entry[0]   = above_entry(left.above);
    middle_entry[0] = above_entry(middle.above);
    right_entry[0]  = above_entry(right.above);
    for (int r = 0; r < StripeRows; r++) begin
      left_entry[r+1]   = row_entry(left, r);
      middle_entry[r+1] = row_entry(middle, r);
      right_entry[r+1]  = row_entry(right, r);
    end
    for (int e = StripeRows + 1; e < NumEntries; e++) begin
      left_entry[e]   = '0;
      middle_entry[e] = '0;
      right_entry[e]  = '0;
    end
  end

  // Three rows around the coefficient
  assign north_index = {1'b0, row};
  assign center_index = north_index + 1'b1;
  assign south_index = north_index + 2'd2;
  assign north = middle_entry[north_index];
  assign center = middle_entry[center_index];
  assign south = middle_entry[south_index];
  assign west = left_entry[center_index];
  assign east = right_entry[center_index];
  assign north_west = left_entry[north_index];
  assign south_west = left_entry[south_index];
  assign north_east = right_entry[north_index];
  assign south_east = right_entry[south_index];

  // Above the first row, the upper right neighbour belongs to the previous stripe
  assign north_east_spp = (row == '0) ? north_east.after : north_east.prior;
  assign north_east_cup = (row == '0) ? north_east.finished : north_east.after;

  // Run-length mode per plane: the whole column and its neighbours insignificant
  always_comb begin
    run_blocked = left_entry[0].finished | middle_entry[0].finished | right_entry[0].finished;
    for (int r = 0; r < StripeRows; r++) begin
      run_blocked |= left_entry[r+1].finished | right_entry[r+1].after |
          middle_entry[r+1].prior | middle.spp_visit[r];
    end
    run_ok = (middle.rows == RowW'(StripeRows)) ? cleanup_ok & ~run_blocked : '0;
  end

  always_comb begin
    view = '0;
    view.valid = middle.rows > {1'b0, row};
    view.final_token = middle.final_column;
    view.bank = middle.bank;
    view.row = row;
    view.sign = center.sign;
    view.magnitude = middle.coef[row].magnitude;
    for (int j = 0; j < MaxPlanes; j++) begin
      view.plane[j].spp = make_view(
        north.after[j],
        south.prior[j],
        west.after[j],
        east.prior[j],
        north_west.after[j],
        north_east_spp[j],
        south_west.after[j],
        south_east.prior[j],
        north.sign,
        south.sign,
        west.sign,
        east.sign
      );
      view.plane[j].cup = make_view(
        north.finished[j],
        south.after[j],
        west.finished[j],
        east.after[j],
        north_west.finished[j],
        north_east_cup[j],
        south_west.finished[j],
        south_east.after[j],
        north.sign,
        south.sign,
        west.sign,
        east.sign
      );
      view.plane[j].mrp_any = north.after[j] | south.after[j] | west.after[j] | east.after[j] |
          north_west.after[j] | north_east.after[j] | south_west.after[j] | south_east.after[j];
      view.plane[j].significant = center.prior[j];
      view.plane[j].refined = middle.coef[row].reach[j+2];
      view.plane[j].bit_value = middle.coef[row].magnitude[j];
      view.plane[j].spp_visit = middle.spp_visit[row][j];
      view.plane[j].run = run_ok[j];
      view.plane[j].run_any = middle.coef[0].magnitude[j] | middle.coef[1].magnitude[j] |
          middle.coef[2].magnitude[j] | middle.coef[3].magnitude[j];
      if (middle.coef[0].magnitude[j]) view.plane[j].run_first = 2'd0;
      else if (middle.coef[1].magnitude[j]) view.plane[j].run_first = 2'd1;
      else if (middle.coef[2].magnitude[j]) view.plane[j].run_first = 2'd2;
      else view.plane[j].run_first = 2'd3;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
