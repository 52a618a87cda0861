// Frame-context reads of the rate unit, and the subband weights formed from
// the step words once they are in
module fj_rate_context
  import fj_pkg::*;
  import fj_regs_pkg::*;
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

  logic          [ ReadIndexW-1:0]      issue_q;
  logic          [ ReadIndexW-1:0]      receive_q;
  logic          [           31:0]      format_word_q;
  logic          [     CoordW-1:0]      frame_width_q;
  logic          [     CoordW-1:0]      frame_height_q;
  logic          [ TileWidthW-1:0]      tile_width_q;
  logic          [TileHeightW-1:0]      tile_height_q;
  logic          [           11:0]      image_x_q;
  logic          [           11:0]      image_y_q;
  logic          [           11:0]      tile_x_q;
  logic          [           11:0]      tile_y_q;
  logic          [    MaxLevels:0][7:0] precincts_q;
  logic          [           31:0]      budget_q;
  logic          [           31:0]      sequence_q;
  step_table_t                          steps_q;
  weight_table_t                        weights_q;
  logic          [            2:0]      step_index;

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

  always_ff @(posedge clk) begin
    if (!rst_n || !fetch) begin
      issue_q   <= '0;
      receive_q <= '0;
    end else begin
      if (ctx_rd.req_valid && ctx_rd.req_ready) issue_q <= issue_q + 1'b1;
      if (ctx_rd.rsp_valid) receive_q <= receive_q + 1'b1;
    end
  end

  assign ctx_rd.req_valid   = rst_n && fetch && issue_q < ReadIndexW'(NumReadWords);
  assign ctx_rd.req_channel = channel;
  assign ctx_rd.req_context = context_id;
  assign ctx_rd.req_word    = read_word(issue_q);

  always_ff @(posedge clk) begin
    if (fetch && ctx_rd.rsp_valid) begin
      case (receive_q)
        5'd0: format_word_q <= ctx_rd.rsp_data;
        5'd1: begin
          frame_width_q  <= ctx_rd.rsp_data[RegCfgFrameSizeWidthLsb+:CoordW];
          frame_height_q <= ctx_rd.rsp_data[RegCfgFrameSizeHeightLsb+:CoordW];
        end
        5'd2: begin
          tile_width_q  <= ctx_rd.rsp_data[RegCfgTileSizeWidthLsb+:TileWidthW];
          tile_height_q <= ctx_rd.rsp_data[RegCfgTileSizeHeightLsb+:TileHeightW];
        end
        5'd3: begin
          image_x_q <= ctx_rd.rsp_data[RegCfgImageOffsetXLsb+:12];
          image_y_q <= ctx_rd.rsp_data[RegCfgImageOffsetYLsb+:12];
        end
        5'd4: begin
          tile_x_q <= ctx_rd.rsp_data[RegCfgTileOffsetXLsb+:12];
          tile_y_q <= ctx_rd.rsp_data[RegCfgTileOffsetYLsb+:12];
        end
        5'd5: precincts_q[3:0] <= ctx_rd.rsp_data;
        5'd6: precincts_q[MaxLevels:4] <= ctx_rd.rsp_data[15:0];
        5'd7: budget_q <= ctx_rd.rsp_data;
        5'd8: sequence_q <= ctx_rd.rsp_data;
        default: begin
          steps_q[2*StepKeepW*step_index+:StepKeepW] <= {
            ctx_rd.rsp_data[StepW-1-:StepExponentW], ctx_rd.rsp_data[StepMantissaW-1-:5]
          };
          steps_q[(2*step_index+1)*StepKeepW+:StepKeepW] <= {
            ctx_rd.rsp_data[2*StepW-1-:StepExponentW], ctx_rd.rsp_data[StepW+StepMantissaW-1-:5]
          };
        end
      endcase
    end
  end

  assign step_index = 3'(receive_q - ReadIndexW'(FirstStepRead));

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
        step_part_q <= step_weight(BandGain, steps_q[StepKeepW*b+:StepKeepW]);
      end
      if (setup_q) begin
        if (filter == FILTER_53) weights_q[b] <= '0;
        else weights_q[b] <= subband_energy(levels, SubbandW'(b)) + step_part_q;
      end
    end
  end

  assign format    = format_e'(format_word_q[RegCfgFormatFormatLsb+:RegCfgFormatFormatWidth]);
  assign filter    = filter_e'(format_word_q[RegCfgFormatFilterLsb]);
  assign levels    = format_word_q[RegCfgFormatLevelsLsb+:RegCfgFormatLevelsWidth];
  assign block_32  = format_word_q[RegCfgFormatBlock32Lsb];
  assign layers_m1 = format_word_q[RegCfgFormatLayersM1Lsb+:RegCfgFormatLayersM1Width];
  assign order = order_e'(format_word_q[RegCfgFormatOrderLsb+:RegCfgFormatOrderWidth]);
  assign tile_parts = format_word_q[RegCfgFormatTilePartsLsb];

  always_comb begin
    precincts_coded = 1'b0;
    for (int unsigned r = 0; r <= MaxLevels; r++) begin
      if (LevelW'(r) <= levels && (precincts_q[r][3:0] != 4'hf || precincts_q[r][7:4] != 4'hf)) begin
        precincts_coded = 1'b1;
      end
    end
  end

  assign frame_width     = frame_width_q;
  assign frame_height    = frame_height_q;
  assign tile_width      = tile_width_q;
  assign tile_height     = tile_height_q;
  assign image_x         = image_x_q;
  assign image_y         = image_y_q;
  assign tile_x          = tile_x_q;
  assign tile_y          = tile_y_q;
  assign precincts       = precincts_q;
  assign budget          = budget_q;
  assign sequence_number = sequence_q;
  assign weights         = weights_q;

endmodule
