// Slot reader of one coder. A sequencer walks a job's block stripe by stripe
// and column by column, with one read per pair of rows, and puts a pad column
// ahead of the first stripe and after every stripe so that the scan sees an
// empty column beyond each edge. Each job sits in one of two banks, and every
// read carries its bank, so the next job's first columns can be read while the
// scan is still on the last stripes of the current one. Reads are issued only
// against free places in the column FIFO, because the slot port has no
// backpressure.
module fj_t1_fetch
  import fj_pkg::*;
  import fj_t1_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job banks, each held from its start to its final pad
    input  logic                    start,
    input  logic                    start_bank,
    input  logic [       SlotW-1:0] slot_id     [NumBanks],
    input  logic [   BlockDimW-1:0] width       [NumBanks],
    input  logic [   BlockDimW-1:0] height      [NumBanks],
    input  logic [StripeCountW-1:0] stripes     [NumBanks],
    input  logic [      ShiftW-1:0] shift       [NumBanks],
    input  logic [        MagW-1:0] mask_top    [NumBanks],
    input  logic [        MagW-1:0] mask_next   [NumBanks],
    output logic                    idle,
    // Last read of a job answered
    output logic                    fetched,
    output logic                    fetched_bank,

    fj_slot_rd_if.coder slot,

    // Columns in scan order
    output logic        column_valid,
    output raw_column_t column,
    input  logic        column_pop
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_LEAD,
    SEQ_COLUMN,
    SEQ_TRAIL
  } sequence_e;

  typedef struct packed {
    logic               valid;
    logic               bank;
    logic               pad;
    logic               final_column;
    logic               complete;
    logic               job_end;
    logic               half;
    logic [RowW-1:0]    rows;
    logic [StripeW-1:0] stripe;
    logic [ColumnW-1:0] column;
  } tag_t;

  sequence_e                      state;
  logic                           bank;
  logic        [     StripeW-1:0] stripe;
  logic        [     ColumnW-1:0] column_index;
  logic                           half;
  logic        [   BlockDimW-1:0] rows_left;
  logic        [ColumnCountW-1:0] reserved;

  logic        [        RowW-1:0] rows;
  logic                           need_second;
  logic                           last_column;
  logic                           last_stripe;
  logic                           credit;

  tag_t                           issue;
  tag_t                           request_tag;
  tag_t                           delivered;
  tag_t                           tag_pipe         [SlotReadLatency];
  logic                           column_start;

  logic                           read_valid;
  logic        [   SlotAddrW-1:0] read_addr;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           response_valid;
  logic                           response_due;
  logic                           fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   SlotWordW-1:0] first_word;
  logic                           fifo_push;
  raw_column_t                    fifo_data;
  // The credit count bounds the column FIFO, so its status outputs are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ColumnCountW-1:0] fifo_count;
  logic                           fifo_full;
  logic                           fifo_empty;
  logic                           fifo_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stripe geometry
  assign rows = (rows_left >= BlockDimW'(StripeRows)) ? RowW'(StripeRows) : rows_left[RowW-1:0];
  assign need_second = rows > RowW'(2);
  assign last_column = {1'b0, column_index} == width[bank] - 1'b1;
  assign last_stripe = {1'b0, stripe} + 1'b1 == stripes[bank];
  assign idle = state == SEQ_IDLE;
  assign credit = reserved < ColumnCountW'(ColumnDepth);

  // Next item: a pad, or one read of a stripe column
  always_comb begin
    issue = '0;
    issue.bank = bank;
    issue.rows = rows;
    issue.stripe = stripe;
    issue.column = column_index;
    issue.half = half;
    unique case (state)
      SEQ_LEAD: begin
        issue.valid = credit;
        issue.pad = 1'b1;
        issue.complete = 1'b1;
        issue.rows = '0;
        issue.final_column = stripes[bank] == '0;
        issue.job_end = stripes[bank] == '0;
      end
      SEQ_COLUMN: begin
        issue.valid = half || credit;
        issue.complete = half || !need_second;
        issue.job_end = issue.complete && last_column && last_stripe;
      end
      SEQ_TRAIL: begin
        issue.valid = credit;
        issue.pad = 1'b1;
        issue.complete = 1'b1;
        issue.rows = '0;
        issue.final_column = last_stripe;
      end
      default: ;
    endcase
  end

  assign column_start = issue.valid && (issue.pad || !issue.half);

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      bank <= 1'b0;
      stripe <= '0;
      column_index <= '0;
      half <= 1'b0;
      rows_left <= '0;
    end else if (start) begin
      state <= SEQ_LEAD;
      bank <= start_bank;
      stripe <= '0;
      column_index <= '0;
      half <= 1'b0;
      rows_left <= height[start_bank];
    end else if (issue.valid) begin
      unique case (state)
        SEQ_LEAD: state <= (stripes[bank] == '0) ? SEQ_IDLE : SEQ_COLUMN;
        SEQ_COLUMN: begin
          if (!issue.complete) begin
            half <= 1'b1;
          end else begin
            half <= 1'b0;
            column_index <= column_index + 1'b1;
            if (last_column) state <= SEQ_TRAIL;
          end
        end
        SEQ_TRAIL: begin
          column_index <= '0;
          if (last_stripe) begin
            state <= SEQ_IDLE;
          end else begin
            state <= SEQ_COLUMN;
            stripe <= stripe + 1'b1;
            rows_left <= rows_left - BlockDimW'(StripeRows);
          end
        end
        default:  ;
      endcase
    end
  end

  // Column FIFO places taken by columns in flight or queued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + ColumnCountW'(column_start) - ColumnCountW'(column_pop);
    end
  end

  // Read request and the tags that follow it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_tag <= '0;
      for (int i = 0; i < SlotReadLatency; i++) tag_pipe[i] <= '0;
    end else begin
      request_tag <= issue;
      tag_pipe[0] <= request_tag;
      for (int i = 1; i < SlotReadLatency; i++) tag_pipe[i] <= tag_pipe[i-1];
    end
  end

  assign read_valid = request_tag.valid && !request_tag.pad;
  assign read_addr = {request_tag.stripe, request_tag.column, request_tag.half};
  assign response_valid = slot.rsp_valid;
  assign slot.req_valid = read_valid;
  assign slot.req_slot = slot_id[request_tag.bank];
  assign slot.req_addr = read_addr;

  assign delivered = tag_pipe[SlotReadLatency-1];
  assign response_due = delivered.valid && !delivered.pad;

  // A job without planes reads nothing, and ends with its lead pad
  assign fetched = delivered.valid && delivered.job_end;
  assign fetched_bank = delivered.bank;

  // Column assembly
  always_ff @(posedge clk) begin
    if (delivered.valid && !delivered.pad && !delivered.half) first_word <= slot.rsp_data;
  end

  // Magnitudes are shifted to the plane slots of the bank the read belongs to
  logic [ShiftW-1:0] delivered_shift;
  logic [  MagW-1:0] delivered_top;
  logic [  MagW-1:0] delivered_next;

  assign delivered_shift = shift[delivered.bank];
  assign delivered_top   = mask_top[delivered.bank];
  assign delivered_next  = mask_next[delivered.bank];

  function automatic raw_coef_t shifted(input logic [SlotCoefW-1:0] value, input logic present,
                                        input logic [ShiftW-1:0] places, input logic [MagW-1:0] top,
                                        input logic [MagW-1:0] next);
    logic [MagW-1:0] magnitude;
    magnitude = present ? value[MagW-1:0] : '0;
    shifted.sign = present && value[MagW];
    shifted.magnitude = magnitude << places;
    shifted.above_top = |(magnitude & top);
    shifted.above_next = |(magnitude & next);
  endfunction

  // Bits 38 to 34 of a slot word are spare
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [SlotWordW-1:0] upper_word;
    logic [SlotWordW-1:0] lower_word;
    upper_word = delivered.half ? first_word : slot.rsp_data;
    lower_word = delivered.half ? slot.rsp_data : '0;
    fifo_push = delivered.valid && delivered.complete;
    fifo_data = '0;
    fifo_data.bank = delivered.bank;
    fifo_data.rows = delivered.rows;
    fifo_data.final_column = delivered.final_column;
    fifo_data.stripe = delivered.stripe;
    fifo_data.column = delivered.column;
    if (!delivered.pad) begin
      fifo_data.coef[0] = shifted(
        upper_word[UpperRowLsb+:SlotCoefW],
        delivered.rows > 3'd0,
        delivered_shift,
        delivered_top,
        delivered_next
      );
      fifo_data.coef[1] = shifted(
        upper_word[LowerRowLsb+:SlotCoefW],
        delivered.rows > 3'd1,
        delivered_shift,
        delivered_top,
        delivered_next
      );
      fifo_data.coef[2] = shifted(
        lower_word[UpperRowLsb+:SlotCoefW],
        delivered.rows > 3'd2,
        delivered_shift,
        delivered_top,
        delivered_next
      );
      fifo_data.coef[3] = shifted(
        lower_word[LowerRowLsb+:SlotCoefW],
        delivered.rows > 3'd3,
        delivered_shift,
        delivered_top,
        delivered_next
      );
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  fj_fifo #(
      .WIDTH($bits(raw_column_t)),
      .DEPTH(ColumnDepth)
  ) u_columns (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fifo_push),
      .in_ready   (fifo_ready),
      .in_data    (fifo_data),
      .out_valid  (column_valid),
      .out_ready  (column_pop),
      .out_data   (column),
      .count      (fifo_count),
      .full       (fifo_full),
      .empty      (fifo_empty),
      .almost_full(fifo_almost_full)
  );

endmodule
