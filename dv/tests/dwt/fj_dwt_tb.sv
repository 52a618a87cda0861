// Test top for fj_dwt: the streams as flat fields for the C++ harness
module fj_dwt_tb
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tile commands in
    input  logic                         tile_in_valid,
    output logic                         tile_in_ready,
    input  logic [         ChannelW-1:0] tile_in_channel,
    input  logic [         ContextW-1:0] tile_in_context,
    input  logic [       TileIndexW-1:0] tile_in_tile_index,
    input  logic                         tile_in_first_tile,
    input  logic                         tile_in_last_tile,
    input  logic [                  1:0] tile_in_format,
    input  logic [                  1:0] tile_in_mct,
    input  logic                         tile_in_filter,
    input  logic [           LevelW-1:0] tile_in_levels,
    input  logic                         tile_in_block_32,
    input  logic [                  3:0] tile_in_depth,
    input  logic [           CoordW-1:0] tile_in_x0,
    input  logic [           CoordW-1:0] tile_in_y0,
    input  logic [           CoordW-1:0] tile_in_x1,
    input  logic [           CoordW-1:0] tile_in_y1,
    input  logic [           CoordW-1:0] tile_in_image_x0,
    input  logic [           CoordW-1:0] tile_in_image_y0,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr0,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr1,
    input  logic [         AxiAddrW-1:0] tile_in_plane_addr2,
    input  logic [          StrideW-1:0] tile_in_plane_stride0,
    input  logic [          StrideW-1:0] tile_in_plane_stride1,
    input  logic [          StrideW-1:0] tile_in_plane_stride2,
    input  logic [         AxiAddrW-1:0] tile_in_coef_base,
    input  logic [         AxiAddrW-1:0] tile_in_coded_base,
    output logic [$bits(tile_cmd_t)-1:0] tile_in_bits,

    // samples in
    input  logic                  sample_valid,
    output logic                  sample_ready,
    input  logic [   SampleW-1:0] sample_first,
    input  logic [   SampleW-1:0] sample_second,
    input  logic                  sample_second_valid,
    input  logic [ComponentW-1:0] sample_component,
    input  logic                  sample_line_first,
    input  logic                  sample_line_last,
    input  logic                  sample_tile_last,

    // tile commands out
    output logic                         tile_out_valid,
    input  logic                         tile_out_ready,
    output logic [$bits(tile_cmd_t)-1:0] tile_out_bits,

    // coefficients out; the beat flags get names that the four-state run checks only with coef_valid
    output logic                   coef_valid,
    input  logic                   coef_ready,
    output logic [      CoefW-1:0] coef_first,
    output logic [      CoefW-1:0] coef_second,
    output logic                   coef_pair,
    output logic [ ComponentW-1:0] coef_component,
    output logic [     LevelW-1:0] coef_resolution,
    output logic [            1:0] coef_band,
    output logic [ TileWidthW-1:0] coef_x,
    output logic [TileHeightW-1:0] coef_y,
    output logic                   coef_row_end,
    output logic                   coef_band_end,
    output logic                   coef_tile_end,

    // sticky events
    output logic                 event_valid,
    output logic [ ChannelW-1:0] event_channel,
    output logic [NumEvents-1:0] event_bits
);

  fj_stream_if #(.T(tile_cmd_t)) tile_in ();
  fj_stream_if #(.T(sample_beat_t)) sample_in ();
  fj_stream_if #(.T(tile_cmd_t)) tile_out ();
  fj_stream_if #(.T(coef_beat_t)) coef_out ();
  fj_event_if event_out ();

  // tile command fields
  tile_cmd_t command;

  always_comb begin
    command                 = '0;
    command.channel         = tile_in_channel;
    command.context_id      = tile_in_context;
    command.tile_index      = tile_in_tile_index;
    command.first_tile      = tile_in_first_tile;
    command.last_tile       = tile_in_last_tile;
    command.cfg.format      = format_e'(tile_in_format);
    command.cfg.mct         = mct_e'(tile_in_mct);
    command.cfg.filter      = filter_e'(tile_in_filter);
    command.cfg.levels      = tile_in_levels;
    command.cfg.block_32    = tile_in_block_32;
    command.cfg.depth       = tile_in_depth;
    command.x0              = tile_in_x0;
    command.y0              = tile_in_y0;
    command.x1              = tile_in_x1;
    command.y1              = tile_in_y1;
    command.image_x0        = tile_in_image_x0;
    command.image_y0        = tile_in_image_y0;
    command.plane_addr[0]   = tile_in_plane_addr0;
    command.plane_addr[1]   = tile_in_plane_addr1;
    command.plane_addr[2]   = tile_in_plane_addr2;
    command.plane_stride[0] = tile_in_plane_stride0;
    command.plane_stride[1] = tile_in_plane_stride1;
    command.plane_stride[2] = tile_in_plane_stride2;
    command.coef_base       = tile_in_coef_base;
    command.coded_base      = tile_in_coded_base;
  end

  assign tile_in.valid = tile_in_valid;
  assign tile_in.data  = command;
  assign tile_in_ready = tile_in.ready;
  assign tile_in_bits  = command;

  // sample beat
  always_comb begin
    sample_in.data              = '0;
    sample_in.data.sample[0]    = sample_first;
    sample_in.data.sample[1]    = sample_second;
    sample_in.data.second_valid = sample_second_valid;
    sample_in.data.component    = sample_component;
    sample_in.data.line_first   = sample_line_first;
    sample_in.data.line_last    = sample_line_last;
    sample_in.data.tile_last    = sample_tile_last;
  end

  assign sample_in.valid = sample_valid;
  assign sample_ready = sample_in.ready;

  assign tile_out_valid = tile_out.valid;
  assign tile_out.ready = tile_out_ready;
  assign tile_out_bits = tile_out.data;

  // coefficient beat
  assign coef_valid = coef_out.valid;
  assign coef_out.ready = coef_ready;
  assign coef_first = coef_out.data.coef[0];
  assign coef_second = coef_out.data.coef[1];
  assign coef_pair = coef_out.data.second_valid;
  assign coef_component = coef_out.data.component;
  assign coef_resolution = coef_out.data.resolution;
  assign coef_band = coef_out.data.band;
  assign coef_x = coef_out.data.x;
  assign coef_y = coef_out.data.y;
  assign coef_row_end = coef_out.data.row_last;
  assign coef_band_end = coef_out.data.band_last;
  assign coef_tile_end = coef_out.data.tile_last;

  fj_dwt u_dwt (
      .clk      (clk),
      .rst_n    (rst_n),
      .tile_in  (tile_in),
      .sample_in(sample_in),
      .tile_out (tile_out),
      .coef_out (coef_out),
      .event_out(event_out)
  );

  assign event_valid = event_out.valid;
  assign event_channel = event_out.data.channel;
  assign event_bits = event_out.data.events;

endmodule
