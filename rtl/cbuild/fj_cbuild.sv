// Code-block builder: the coefficient spill, the block read-back into the
// 24 slots and the slots' coder read ports. Tiles go to the spill, and each
// tile the spill takes is queued for its channel's read-back walker, so a
// tile is taken only while its channel's queue has room.
module fj_cbuild
  import fj_pkg::*;
  import fj_cbuild_readback_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           fj_stream_if.dst                      tile_in,
           fj_stream_if.dst                      coef_in,
           fj_mem_wr_if.client                   spill_wr,
           fj_mem_rd_if.client                   readback_rd,
           fj_ctx_rd_if.reader                   ctx_rd,
    output logic               [NumChannels-1:0] slot_request,
           fj_stream_if.dst                      slot_grant,
           fj_pulse_if.src                       fill_start     [NumFillPorts],
           fj_pulse_if.src                       fill           [NumFillPorts],
           fj_slot_rd_if.slots                   slot_rd        [   NumCoders],
           fj_pulse_if.src                       readback_done,
           fj_pulse_if.src                       poison_spill,
           fj_pulse_if.src                       poison_readback,
           fj_event_if.src                       event_out
);

  fj_stream_if #(.T(tile_cmd_t)) spill_tile ();
  fj_pulse_if #(.T(spill_progress_t)) progress ();
  fj_pulse_if #(.T(tile_ref_t)) tile_spilled ();

  tile_cmd_t                                         tile_cmd;
  logic            [     MaxLevels:0][          7:0] tile_precincts;
  logic            [ NumChannels-1:0]                tile_room;
  logic                                              channel_room;
  logic                                              tile_push;
  spill_progress_t                                   progress_data;
  tile_ref_t                                         spilled_data;
  logic            [NumFillPorts-1:0]                write_valid;
  logic            [NumFillPorts-1:0][    SlotW-1:0] write_slot;
  logic            [NumFillPorts-1:0][SlotAddrW-1:0] write_addr;
  logic            [NumFillPorts-1:0][SlotWordW-1:0] write_data;
  logic            [NumFillPorts-1:0]                start_valid;
  block_info_t     [NumFillPorts-1:0]                start_data;
  logic            [NumFillPorts-1:0]                fill_valid;
  fill_beat_t      [NumFillPorts-1:0]                fill_data;
  tile_ref_t                                         done_data;
  frame_ref_t                                        poison_data;

  // Tiles into the spill, gated by the room of their channel's queue
  assign tile_cmd = tile_cmd_t'(tile_in.data);
  assign channel_room = tile_room[tile_cmd.channel];
  assign spill_tile.valid = tile_in.valid && channel_room;
  assign spill_tile.data = tile_cmd;
  assign tile_in.ready = spill_tile.ready && channel_room;
  assign tile_push = tile_in.valid && tile_in.ready;

  fj_cbuild_spill u_spill (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_in       (spill_tile),
      .coef_in       (coef_in),
      .spill_wr      (spill_wr),
      .ctx_rd        (ctx_rd),
      .progress      (progress),
      .tile_spilled  (tile_spilled),
      .poison        (poison_spill),
      .event_out     (event_out),
      .tile_precincts(tile_precincts)
  );

  assign progress_data = spill_progress_t'(progress.data);
  assign spilled_data  = tile_ref_t'(tile_spilled.data);

  fj_cbuild_readback u_readback (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_push     (tile_push),
      .tile_cmd      (tile_cmd),
      .tile_precincts(tile_precincts),
      .tile_room     (tile_room),
      .progress_valid(progress.valid),
      .progress_data (progress_data),
      .spilled_valid (tile_spilled.valid),
      .spilled_data  (spilled_data),
      .readback_rd   (readback_rd),
      .slot_request  (slot_request),
      .slot_grant    (slot_grant),
      .write_valid   (write_valid),
      .write_slot    (write_slot),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .start_valid   (start_valid),
      .start_data    (start_data),
      .fill_valid    (fill_valid),
      .fill_data     (fill_data),
      .done_valid    (readback_done.valid),
      .done_data     (done_data),
      .poison_valid  (poison_readback.valid),
      .poison_data   (poison_data)
  );

  assign readback_done.data   = done_data;
  assign poison_readback.data = poison_data;

  for (genvar p = 0; p < NumFillPorts; p++) begin : g_port
    assign fill_start[p].valid = start_valid[p];
    assign fill_start[p].data  = start_data[p];
    assign fill[p].valid       = fill_valid[p];
    assign fill[p].data        = fill_data[p];
  end

  fj_cbuild_slots u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_slot (write_slot),
      .write_addr (write_addr),
      .write_data (write_data),
      .slot_rd    (slot_rd)
  );

endmodule
