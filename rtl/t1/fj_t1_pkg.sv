// Column records, symbol groups and context tables of the block coders
package fj_t1_pkg;
  import fj_pkg::*;

  // Scan geometry
  localparam int unsigned StripeRows = 4;
  localparam int unsigned RowW = 3;
  localparam int unsigned RowIndexW = 2;
  localparam int unsigned StripeW = 4;
  localparam int unsigned StripeCountW = 5;
  localparam int unsigned NumColumns = 64;
  localparam int unsigned ColumnW = 6;

  // Plane slots: slot j holds plane top_plane - (15 - j), so slot 15 is the
  // job's top plane. ReachW covers the two planes above the top slot.
  localparam int unsigned ReachW = MagW + 2;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned FractionW = 6;

  // Pass slots: 3 per plane slot, lane = slot - 2 when the job holds the top plane
  localparam int unsigned NumPassTypes = 3;
  localparam int unsigned NumPassSlots = MaxPlanes * NumPassTypes;
  localparam int unsigned PassSlotW = 6;
  localparam int unsigned TypeSignificance = 0;
  localparam int unsigned TypeRefinement = 1;
  localparam int unsigned TypeCleanup = 2;

  // Symbols of one pass for one coefficient cycle
  localparam int unsigned GroupSize = 4;
  localparam int unsigned GroupCountW = 3;
  localparam int unsigned ContributionW = 10;

  // Lane FIFOs
  localparam int unsigned LaneDepth = 16;
  localparam int unsigned LaneCountW = 5;

  // Column FIFO between slot reads and the scan
  localparam int unsigned ColumnDepth = 8;
  localparam int unsigned ColumnCountW = 4;

  // Slot word fields
  localparam int unsigned UpperRowLsb = 0;
  localparam int unsigned LowerRowLsb = SlotCoefW;

  // One coefficient as read, magnitude shifted to the job's plane slots
  typedef struct packed {
    logic            sign;
    logic [MagW-1:0] magnitude;
    logic            above_top;
    logic            above_next;
  } raw_coef_t;

  // Job banks: a coder holds the job it scans and the next one
  localparam int unsigned NumBanks = 2;

  typedef struct packed {
    logic                       bank;
    logic [RowW-1:0]            rows;
    logic                       final_column;
    logic [StripeW-1:0]         stripe;
    logic [ColumnW-1:0]         column;
    raw_coef_t [StripeRows-1:0] coef;
  } raw_column_t;

  // reach[j]: the magnitude has a one at or above plane slot j
  typedef struct packed {
    logic              sign;
    logic [MagW-1:0]   magnitude;
    logic [ReachW-1:0] reach;
  } coef_t;

  // Last row of the stripe above, as the line register keeps it
  typedef struct packed {
    logic                 sign;
    logic [MagW:0]        reach;
    logic [MaxPlanes-1:0] spp_new;
  } above_t;

  // Column waiting for its significance propagation
  typedef struct packed {
    logic                   bank;
    logic [RowW-1:0]        rows;
    logic                   final_column;
    logic [ColumnW-1:0]     column;
    above_t                 above;
    coef_t [StripeRows-1:0] coef;
  } look_column_t;

  // Column with its significance propagation done
  typedef struct packed {
    logic                                 bank;
    logic [RowW-1:0]                      rows;
    logic                                 final_column;
    above_t                               above;
    coef_t [StripeRows-1:0]               coef;
    logic [StripeRows-1:0][MaxPlanes-1:0] spp_new;
    logic [StripeRows-1:0][MaxPlanes-1:0] spp_visit;
  } scan_column_t;

  // Neighbour counts and sign contributions of one pass view
  typedef struct packed {
    logic [1:0] horizontal;
    logic [1:0] vertical;
    logic [2:0] diagonal;
    logic       horizontal_pos;
    logic       horizontal_neg;
    logic       vertical_pos;
    logic       vertical_neg;
  } view_t;

  // Everything one plane slot needs to code one coefficient
  typedef struct packed {
    view_t      spp;
    view_t      cup;
    logic       mrp_any;
    logic       significant;
    logic       refined;
    logic       bit_value;
    logic       spp_visit;
    logic       run;
    logic       run_any;
    logic [1:0] run_first;
  } plane_view_t;

  typedef struct packed {
    logic                        valid;
    logic                        final_token;
    logic                        bank;
    logic [RowIndexW-1:0]        row;
    logic                        sign;
    logic [MagW-1:0]             magnitude;
    plane_view_t [MaxPlanes-1:0] plane;
  } neighbourhood_t;

  typedef struct packed {
    logic [GroupCountW-1:0]  count;
    symbol_t [GroupSize-1:0] symbol;
  } group_t;

  // Lane FIFO entry
  typedef struct packed {
    symbol_t symbol;
    logic    last;
    logic    none;
  } lane_entry_t;

  // Zero coding, Table D.1 (HL swaps the two directions)
  function automatic logic [CxW-1:0] zero_context(input band_e band, input logic [1:0] horizontal,
                                                  input logic [1:0] vertical,
                                                  input logic [2:0] diagonal);
    logic [1:0] primary;
    logic [1:0] secondary;
    logic [2:0] straight;
    if (band == BAND_HH) begin
      straight = {1'b0, horizontal} + {1'b0, vertical};
      if (diagonal >= 3'd3) zero_context = 5'd8;
      else if (diagonal == 3'd2) zero_context = (straight != 3'd0) ? 5'd7 : 5'd6;
      else if (diagonal == 3'd1)
        zero_context = (straight >= 3'd2) ? 5'd5 : ((straight == 3'd1) ? 5'd4 : 5'd3);
      else zero_context = (straight >= 3'd2) ? 5'd2 : {4'b0, straight[0]};
    end else begin
      primary   = (band == BAND_HL) ? vertical : horizontal;
      secondary = (band == BAND_HL) ? horizontal : vertical;
      if (primary == 2'd2) zero_context = 5'd8;
      else if (primary == 2'd1)
        zero_context = (secondary != 2'd0) ? 5'd7 : ((diagonal != 3'd0) ? 5'd6 : 5'd5);
      else if (secondary == 2'd2) zero_context = 5'd4;
      else if (secondary == 2'd1) zero_context = 5'd3;
      else if (diagonal >= 3'd2) zero_context = 5'd2;
      else zero_context = {4'b0, diagonal[0]};
    end
  endfunction

  // Sign coding, Table D.3: context and the bit the sign is XORed with
  function automatic symbol_t sign_symbol(input logic horizontal_pos, input logic horizontal_neg,
                                          input logic vertical_pos, input logic vertical_neg,
                                          input logic sign);
    logic [CxW-1:0] context_label;
    logic           flip;
    if (horizontal_pos) begin
      context_label = vertical_pos ? 5'd13 : (vertical_neg ? 5'd11 : 5'd12);
      flip = 1'b0;
    end else if (horizontal_neg) begin
      context_label = vertical_neg ? 5'd13 : (vertical_pos ? 5'd11 : 5'd12);
      flip = 1'b1;
    end else begin
      context_label = (vertical_pos || vertical_neg) ? 5'd10 : 5'd9;
      flip = vertical_neg;
    end
    sign_symbol.cx = context_label;
    sign_symbol.d  = sign ^ flip;
  endfunction

  // Coefficient with its reach vector, from the record of the column FIFO
  function automatic coef_t expand(input raw_coef_t raw);
    expand.sign = raw.sign;
    expand.magnitude = raw.magnitude;
    expand.reach[MagW+1] = raw.above_next;
    expand.reach[MagW] = raw.above_top;
    for (int j = MagW - 1; j >= 0; j--) begin
      expand.reach[j] = expand.reach[j+1] | raw.magnitude[j];
    end
  endfunction

endpackage
