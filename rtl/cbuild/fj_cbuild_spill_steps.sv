// Frame-context words of the presented tile: GUARD, the eight step words of
// the irreversible quantizer and the two precinct words. When a tile message
// is presented we read them, even while the previous tile still drains,
// unless the last words read are already this frame's, and the tile is taken
// only once they stand. Once a 9/7 tile is taken, sixteen restoring dividers
// form the reciprocals floor(2^35 / (2048 + u)) one quotient bit per cycle,
// which ends well inside the subband table walk of the geometry.
module fj_cbuild_spill_steps
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      tile_valid,
    input  channel_t                                  tile_channel,
    input  context_t                                  tile_context,
    input  logic                                      tile_first,
    input  logic                                      tile_irreversible,
    input  logic                                      tile_fire,
           fj_ctx_rd_if.reader                        ctx_rd,
    output logic                                      words_ready,
    output logic               [    MaxLevels:0][7:0] precincts,
    output logic                                      ready,
    output quant_param_t       [NumSubbands-1:0]      params
);

  localparam int unsigned FetchWords = StepWords + 3;
  localparam int unsigned PrecinctFirst = StepWords + 1;
  localparam int unsigned FetchCountW = $clog2(FetchWords + 1);
  localparam logic [RecipRemainderW-1:0] RemainderStart = RecipRemainderW'(1 << (QuantMantissaW - 1));

  // Words of the last frame context read
  logic                                                words_valid_q;
  channel_t                                            words_channel_q;
  context_t                                            words_context_q;
  logic            [ContextWordW-1:0]                  request_word;
  logic            [ContextWordW-1:0]                  response_word;
  // Only the precincts, the guard bits and the steps are read here
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                                     geometry_q;
  frame_coding_t                                       coding_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                hit;
  logic                                                claim;
  logic                                                claimed_q;
  logic                                                fetch_start;
  logic                                                fetch_active_q;
  logic            [ FetchCountW-1:0]                  request_count_q;
  logic            [ FetchCountW-1:0]                  response_count_q;
  logic                                                response_last;

  logic                                                divide_pending_q;
  logic                                                divide_start;
  logic                                                divide_active_q;
  logic            [ RecipCountW-1:0]                  divide_count_q;
  logic                                                divide_last;
  logic                                                ready_q;
  logic            [ NumSubbands-1:0][     RecipW-1:0] quotient_q;
  logic            [ NumSubbands-1:0][QuantShiftW-1:0] shift_q;
  logic            [ NumSubbands-1:0][     PlaneW-1:0] planes_q;

  // Claim of the presented tile. A claim waits until the table of the tile
  // before it is formed, because the dividers read the step words.
  assign hit = words_valid_q && words_channel_q == tile_channel && words_context_q == tile_context &&
      !tile_first;
  assign claim = tile_valid && !claimed_q && !fetch_active_q && !divide_pending_q && !divide_active_q;
  assign fetch_start = claim && !hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed_q <= 1'b0;
    end else if (tile_fire) begin
      claimed_q <= 1'b0;
    end else if (claim) begin
      claimed_q <= 1'b1;
    end
  end

  // Context reads: QUANT, QSTEP0 to QSTEP7, PRECINCT0 and PRECINCT1
  assign ctx_rd.req_valid   = fetch_active_q && request_count_q != FetchCountW'(FetchWords);
  assign ctx_rd.req_channel = words_channel_q;
  assign ctx_rd.req_context = words_context_q;

  function automatic logic [ContextWordW-1:0] fetch_word(input logic [FetchCountW-1:0] count);
    if (count == '0) fetch_word = FcQuant;
    else if (count == FetchCountW'(PrecinctFirst)) fetch_word = FcPrecinct0;
    else if (count == FetchCountW'(PrecinctFirst + 1)) fetch_word = FcPrecinct1;
    else fetch_word = FcQstep0 + ContextWordW'(count - 1'b1);
  endfunction

  assign request_word = fetch_word(request_count_q);
  assign response_word = fetch_word(response_count_q);
  assign ctx_rd.req_word = request_word;
  assign response_last = ctx_rd.rsp_valid && response_count_q == FetchCountW'(FetchWords - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_q   <= 1'b0;
      words_valid_q    <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
    end else if (fetch_start) begin
      fetch_active_q   <= 1'b1;
      words_valid_q    <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
    end else if (fetch_active_q) begin
      if (ctx_rd.req_valid && ctx_rd.req_ready) request_count_q <= request_count_q + 1'b1;
      if (ctx_rd.rsp_valid) response_count_q <= response_count_q + 1'b1;
      if (response_last) begin
        fetch_active_q <= 1'b0;
        words_valid_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      words_channel_q <= tile_channel;
      words_context_q <= tile_context;
    end
    if (fetch_active_q && ctx_rd.rsp_valid) begin
      geometry_q <= geometry_load(geometry_q, response_word, ctx_rd.rsp_data);
      coding_q   <= coding_load(coding_q, response_word, ctx_rd.rsp_data);
    end
  end

  // The presented tile may be taken once its frame's words stand
  assign words_ready = claimed_q && words_valid_q;
  assign precincts = geometry_q.precincts;

  // Division sequence of the taken tile
  assign divide_start = divide_pending_q && words_valid_q;
  assign divide_last = divide_active_q && divide_count_q == RecipCountW'(RecipW - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_pending_q <= 1'b0;
      divide_active_q  <= 1'b0;
      divide_count_q   <= '0;
      ready_q          <= 1'b0;
    end else begin
      if (tile_fire) begin
        divide_pending_q <= tile_irreversible;
        ready_q          <= 1'b0;
      end else if (divide_start) begin
        divide_pending_q <= 1'b0;
      end
      if (divide_start) begin
        divide_active_q <= 1'b1;
        divide_count_q  <= '0;
      end else if (divide_last) begin
        divide_active_q <= 1'b0;
        ready_q         <= 1'b1;
      end else if (divide_active_q) begin
        divide_count_q <= divide_count_q + 1'b1;
      end
    end
  end

  // One divider per subband. The remainder starts at 2^10, so that the first
  // doubling gives quotient bit 24 of 2^35 / d.
  for (genvar b = 0; b < NumSubbands; b++) begin : g_subband
    localparam int unsigned Gain = b == 0 ? 0 : b % 3 == 0 ? 2 : 1;

    logic [     QuantExponentW-1:0] exponent;
    logic [    RecipRemainderW-1:0] divisor;
    logic [      RecipRemainderW:0] doubled;
    logic [      RecipRemainderW:0] difference;
    logic [    RecipRemainderW-1:0] remainder_q;
    logic [GuardW+QuantExponentW:0] planes_plus_one;

    assign exponent = coding_q.steps[b].exponent;
    assign divisor = {1'b1, coding_q.steps[b].mantissa};
    assign doubled = {remainder_q, 1'b0};
    assign difference = doubled - {1'b0, divisor};
    assign planes_plus_one = (GuardW + QuantExponentW + 1)'(coding_q.guard) +
        (GuardW + QuantExponentW + 1)'(exponent);

    always_ff @(posedge clk) begin
      if (divide_start) begin
        remainder_q   <= RemainderStart;
        quotient_q[b] <= '0;
        shift_q[b]    <= QuantShiftW'(QuantShiftBase + Gain) - QuantShiftW'(exponent);
        if (planes_plus_one == '0) planes_q[b] <= '0;
        else if (planes_plus_one > (GuardW + QuantExponentW + 1)'(MagW + 1))
          planes_q[b] <= PlaneW'(MagW);
        else planes_q[b] <= PlaneW'(planes_plus_one - 1'b1);
      end else if (divide_active_q) begin
        remainder_q   <= difference[RecipRemainderW] ? doubled[RecipRemainderW-1:0] :
            difference[RecipRemainderW-1:0];
        quotient_q[b] <= {quotient_q[b][RecipW-2:0], !difference[RecipRemainderW]};
      end
    end

    assign params[b] = '{recip: quotient_q[b], shift: shift_q[b], planes: planes_q[b]};
  end

  assign ready = ready_q;

endmodule
