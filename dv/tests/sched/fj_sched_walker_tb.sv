// fj_sched_walker with flat ports for the precinct and tile-limit tests
module fj_sched_walker_tb
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    setup_valid,
    input  logic [    ContextW-1:0] setup_context,
    output logic                    setup_take,
    output logic                    read_request,
    input  logic                    read_grant,
    output logic                    ctx_req_valid,
    input  logic                    ctx_req_ready,
    output logic [    ContextW-1:0] ctx_req_context,
    output logic [ContextWordW-1:0] ctx_req_word,
    input  logic                    ctx_rsp_valid,
    input  logic [ContextDataW-1:0] ctx_rsp_data,

    output logic                   fail_valid,
    output logic [           31:0] fail_tag,
    input  logic                   fail_taken,
    output logic                   frame_ready,
    output logic [FrameBlockW-1:0] frame_blocks,
    output logic [ TileIndexW-1:0] frame_tiles,
    output logic                   frame_admitted,

    output logic                   offer_valid,
    input  logic                   offer_take,
    output logic [ TileIndexW-1:0] offer_tile_index,
    output logic                   offer_first_tile,
    output logic                   offer_last_tile,
    output logic [     CoordW-1:0] offer_x0,
    output logic [     CoordW-1:0] offer_y0,
    output logic [     CoordW-1:0] offer_x1,
    output logic [     CoordW-1:0] offer_y1,
    output logic [BlockIndexW-1:0] offer_blocks,
    output logic [   AxiAddrW-1:0] offer_coef_need
);

  // verilator lint_off UNUSEDSIGNAL
  // The tests read the offer fields below and nothing of the channel settings
  context_t                  fail_context;
  context_t                  frame_context;
  tile_offer_t               offer;
  ring_cfg_t                 ring;
  logic        [WeightW-1:0] weight;
  logic        [   CapW-1:0] common_cap;
  // verilator lint_on UNUSEDSIGNAL

  fj_sched_walker u_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup_valid    (setup_valid),
      .setup_context  (context_t'(setup_context)),
      .setup_take     (setup_take),
      .read_request   (read_request),
      .read_grant     (read_grant),
      .ctx_req_valid  (ctx_req_valid),
      .ctx_req_ready  (ctx_req_ready),
      .ctx_req_context(ctx_req_context),
      .ctx_req_word   (ctx_req_word),
      .ctx_rsp_valid  (ctx_rsp_valid),
      .ctx_rsp_data   (ctx_rsp_data),
      .fail_valid     (fail_valid),
      .fail_context   (fail_context),
      .fail_tag       (fail_tag),
      .fail_taken     (fail_taken),
      .frame_ready    (frame_ready),
      .frame_context  (frame_context),
      .frame_blocks   (frame_blocks),
      .frame_tiles    (frame_tiles),
      .frame_admitted (frame_admitted),
      .offer_valid    (offer_valid),
      .offer          (offer),
      .offer_take     (offer_take),
      .weight         (weight),
      .common_cap     (common_cap),
      .ring           (ring)
  );

  assign offer_tile_index = offer.tile_index;
  assign offer_first_tile = offer.first_tile;
  assign offer_last_tile  = offer.last_tile;
  assign offer_x0         = offer.x0;
  assign offer_y0         = offer.y0;
  assign offer_x1         = offer.x1;
  assign offer_y1         = offer.y1;
  assign offer_blocks     = offer.blocks;
  assign offer_coef_need  = offer.coef_need;

endmodule
