// Frame-context reads of the rate unit, and the subband weights formed from
// the step words once they are in
module fj_rate_context
  import fj_pkg::*;
  import fj_regs_pkg::*;
  import fj_frame_pkg::*;
  import fj_rate_pkg::*;
  import fj_weight_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reads of the frame's context, then the setup cycle
    input  logic               fetch,
    input  logic               setup,
    input  channel_t           channel,
    input  context_t           context_id,
           fj_ctx_rd_if.reader ctx_rd,
    output logic               done,

    // Frame configuration
    output logic          [     CoordW-1:0]      frame_width,
    output logic          [     CoordW-1:0]      frame_height,
    output logic          [ TileWidthW-1:0]      tile_width,
    output logic          [TileHeightW-1:0]      tile_height,
    output logic          [           11:0]      image_x,
    output logic          [           11:0]      image_y,
    output logic          [           11:0]      tile_x,
    output logic          [           11:0]      tile_y,
    output logic          [    MaxLevels:0][7:0] precincts,
    output logic          [           31:0]      budget,
    output logic          [           31:0]      sequence_number,
    output weight_table_t                        weights,
    output format_e                              format,
    output filter_e                              filter,
    output logic          [     LevelW-1:0]      levels,
    output logic                                 block_32,
    output logic          [     LayerW-1:0]      layers_m1,
    output order_e                               order,
    output logic                                 tile_parts,
    output logic                                 precincts_coded
);

  localparam int unsigned NumReadWords = 17;
  localparam int unsigned ReadIndexW = 5;
  localparam int unsigned FirstStepRead = 9;

  logic            [  ReadIndexW-1:0] issue_q;
  logic            [  ReadIndexW-1:0] receive_q;
  logic                               request_q;
  logic                               request_fire;
  logic            [ContextWordW-1:0] response_word;

  // Depth, colour transform and the low mantissa bits of the steps are not
  // used here, and neither are the other coding words
  // verilator lint_off UNUSEDSIGNAL
  frame_geometry_t                    geometry_q;
  frame_coding_t                      coding_q;
  // verilator lint_on UNUSEDSIGNAL
  weight_table_t                      weights_q;

  assign done = fetch && ctx_rd.rsp_valid && receive_q == ReadIndexW'(NumReadWords - 1);

  function automatic logic [ContextWordW-1:0] read_word(input logic [ReadIndexW-1:0] index);
    case (index)
      5'd0:    read_word = FcFormat;
      5'd1:    read_word = FcFrameSize;
      5'd2:    read_word = FcTileSize;
      5'd3:    read_word = FcImageOffset;
      5'd4:    read_word = FcTileOffset;
      5'd5:    read_word = FcPrecinct0;
      5'd6:    read_word = FcPrecinct1;
      5'd7:    read_word = FcBudget;
      5'd8:    read_word = FcSeq;
      default: read_word = FcQstep0 + ContextWordW'(index - ReadIndexW'(FirstStepRead));
    endcase
  endfunction

  // Context reads. The request comes from a flop with a synchronous reset,
  // so it rises a cycle after fetch.
  assign request_fire = request_q && ctx_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !fetch) begin
      issue_q   <= '0;
      receive_q <= '0;
      request_q <= 1'b0;
    end else begin
      if (request_fire) issue_q <= issue_q + 1'b1;
      if (ctx_rd.rsp_valid) receive_q <= receive_q + 1'b1;
      if (request_fire) request_q <= issue_q != ReadIndexW'(NumReadWords - 1);
      else request_q <= issue_q < ReadIndexW'(NumReadWords);
    end
  end

  assign ctx_rd.req_valid   = request_q;
  assign ctx_rd.req_channel = channel;
  assign ctx_rd.req_context = context_id;
  assign ctx_rd.req_word    = read_word(issue_q);

  assign response_word = read_word(receive_q);

  always_ff @(posedge clk) begin
    if (fetch && ctx_rd.rsp_valid) begin
      geometry_q <= geometry_load(geometry_q, response_word, ctx_rd.rsp_data);
      coding_q   <= coding_load(coding_q, response_word, ctx_rd.rsp_data);
    end
  end

  // Subband weights, formed once the step words are in: the step's part in
  // the setup cycle and the sum with the subband energy in the next. The
  // walk's first block reaches the hulls many cycles later. The reversible
  // path leaves every weight at zero.
  logic setup_q;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= setup;
  end

  for (genvar b = 0; b < NumSubbands; b++) begin : g_weight
    localparam logic [1:0] BandGain = b == 0 ? 2'd0 : (b % 3 == 0 ? 2'd2 : 2'd1);

    logic signed [WeightW-1:0] step_part_q;

    always_ff @(posedge clk) begin
      if (setup) begin
        step_part_q <= step_weight(
            BandGain,
            {
              coding_q.steps[b].exponent,
              coding_q.steps[b].mantissa[QuantMantissaW-1-:StepKeepW-StepExponentW]
            }
        );
      end
      if (setup_q) begin
        if (filter == FILTER_53) weights_q[b] <= '0;
        else weights_q[b] <= subband_energy(levels, SubbandW'(b)) + step_part_q;
      end
    end
  end

  assign format     = geometry_q.format;
  assign filter     = geometry_q.filter;
  assign levels     = geometry_q.levels;
  assign block_32   = geometry_q.block_32;
  assign layers_m1  = geometry_q.last_layer;
  assign order      = order_e'(geometry_q.order);
  assign tile_parts = geometry_q.tile_parts;

  always_comb begin
    precincts_coded = 1'b0;
    for (int unsigned r = 0; r <= MaxLevels; r++) begin
      if (LevelW'(r) <= levels &&
          (geometry_q.precincts[r][3:0] != 4'hf || geometry_q.precincts[r][7:4] != 4'hf)) begin
        precincts_coded = 1'b1;
      end
    end
  end

  assign frame_width     = geometry_q.frame_width;
  assign frame_height    = geometry_q.frame_height;
  assign tile_width      = geometry_q.tile_width;
  assign tile_height     = geometry_q.tile_height;
  assign image_x         = geometry_q.image_x;
  assign image_y         = geometry_q.image_y;
  assign tile_x          = geometry_q.tile_x;
  assign tile_y          = geometry_q.tile_y;
  assign precincts       = geometry_q.precincts;
  assign budget          = coding_q.budget;
  assign sequence_number = coding_q.sequence_number;
  assign weights         = weights_q;

endmodule
