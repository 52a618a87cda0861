// Block read-back of fj_cbuild. A walker per channel finds the blocks of the
// channel's tiles in geometric order as their rows reach DRAM, a fetch stage
// reads them ahead into a shared 8 KiB prefetch buffer, and two fill ports
// write them into their granted slots. A channel's blocks are handed to one
// fill port at a time, so they fill, and finish, in geometric order.
module fj_cbuild_readback
  import fj_pkg::*;
  import fj_cbuild_readback_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // tiles as the spill takes them, and the spill's reports
    input  logic                                                 tile_push,
    input  tile_cmd_t                                            tile_cmd,
    input  logic               [     MaxLevels:0][          7:0] tile_precincts,
    output logic               [ NumChannels-1:0]                tile_room,
    input  logic                                                 progress_valid,
    input  spill_progress_t                                      progress_data,
    input  logic                                                 spilled_valid,
    input  tile_ref_t                                            spilled_data,
    // DRAM
           fj_mem_rd_if.client                                   readback_rd,
    // slots
    output logic               [ NumChannels-1:0]                slot_request,
           fj_stream_if.dst                                      slot_grant,
    output logic               [NumFillPorts-1:0]                write_valid,
    output logic               [NumFillPorts-1:0][    SlotW-1:0] write_slot,
    output logic               [NumFillPorts-1:0][SlotAddrW-1:0] write_addr,
    output logic               [NumFillPorts-1:0][SlotWordW-1:0] write_data,
    // reports
    output logic               [NumFillPorts-1:0]                start_valid,
    output block_info_t        [NumFillPorts-1:0]                start_data,
    output logic               [NumFillPorts-1:0]                fill_valid,
    output fill_beat_t         [NumFillPorts-1:0]                fill_data,
    output logic                                                 done_valid,
    output tile_ref_t                                            done_data,
    output logic                                                 poison_valid,
    output frame_ref_t                                           poison_data
);

  localparam int unsigned PortCountW = PortBlockW + 1;

  logic enable_q;

  // Walkers and channel rings
  logic [NumChannels-1:0] channel_push;
  tile_ref_t [NumChannels-1:0] query_tile;
  subband_id_t [NumChannels-1:0] query_subband;
  logic [NumChannels-1:0][RowCountW-1:0] query_rows;
  logic [NumChannels-1:0] rows_ok_q;
  logic [NumChannels-1:0] emit_ok;
  logic [NumChannels-1:0] found_valid;
  found_block_t [NumChannels-1:0] found;
  logic [NumChannels-1:0] grant_valid;
  logic [NumChannels-1:0] burst_pending;
  logic [NumChannels-1:0][BeatAddrW-1:0] burst_addr;
  logic [NumChannels-1:0][BurstBeatsW-1:0] burst_beats;
  logic [NumChannels-1:0] burst_issue;
  logic [NumChannels-1:0] claim_ready;
  block_entry_t [NumChannels-1:0] claim_entry;
  logic [NumChannels-1:0][SlotW-1:0] claim_slot;
  logic [NumChannels-1:0] channel_claim;

  // Rows in DRAM of the tile at the head of the spill
  logic table_valid_q;
  tile_ref_t table_tile_q;
  logic [RowCountW-1:0] rows_done_q[SubbandEntries];
  subband_id_t progress_subband;
  logic [SubbandIndexW-1:0] progress_index;
  logic [SubbandIndexW-1:0] resolution_less_one;
  logic table_hit;

  // Hand-over to the fill ports
  logic claim_turn_q;
  logic claim_port;
  logic [NumFillPorts-1:0][NumChannels-1:0] port_free;
  logic [NumChannels-1:0] claim_request;
  logic claim_valid;
  logic [NumChannels-1:0] claim_grant;
  logic [ChannelW-1:0] claim_channel;
  logic [NumFillPorts-1:0] port_claim;
  logic [NumFillPorts-1:0] claim_room;
  port_block_t claim_block;
  logic [PortCountW-1:0] port_count_q[NumFillPorts][NumChannels];

  // Prefetch reads
  logic [NumFillPorts-1:0] read_request;
  channel_t [NumFillPorts-1:0] read_channel;
  logic [NumFillPorts-1:0] read_grant;
  logic [NumFillPorts-1:0] beat_valid;
  logic [AxiDataW-1:0] beat_data;
  logic beat_error;

  // Block and tile completion
  logic [NumFillPorts-1:0] port_done;
  channel_t [NumFillPorts-1:0] port_done_channel;
  tile_ref_t [NumFillPorts-1:0] port_done_tile;
  logic [NumFillPorts-1:0] port_done_last;
  logic [NumFillPorts-1:0] port_done_error;
  logic [NumChannels-1:0] tile_error_q;
  logic [NumFillPorts-1:0] event_push;
  tile_event_t [NumFillPorts-1:0] event_in;
  logic [NumFillPorts-1:0] event_valid;
  logic [NumFillPorts-1:0] event_pop;
  tile_event_t [NumFillPorts-1:0] event_out;
  logic [NumFillPorts-1:0] event_almost_full;
  logic [NumFillPorts-1:0] event_room;
  logic event_turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Channels
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign channel_push[c] = tile_push && tile_cmd.channel == channel_t'(c);
    assign grant_valid[c] = slot_grant.valid && slot_grant.ready &&
        slot_grant.data.channel == channel_t'(c);

    fj_cbuild_readback_walker u_walker (
        .clk           (clk),
        .rst_n         (rst_n),
        .tile_push     (channel_push[c]),
        .tile_cmd      (tile_cmd),
        .tile_precincts(tile_precincts),
        .tile_room     (tile_room[c]),
        .spilled_valid (spilled_valid && spilled_data.channel == channel_t'(c)),
        .spilled_tile  (spilled_data),
        .query_tile    (query_tile[c]),
        .query_subband (query_subband[c]),
        .query_rows    (query_rows[c]),
        .rows_ok       (rows_ok_q[c]),
        .emit_ok       (emit_ok[c]),
        .found_valid   (found_valid[c]),
        .found         (found[c])
    );

    fj_cbuild_readback_channel u_channel (
        .clk          (clk),
        .rst_n        (rst_n),
        .emit_ok      (emit_ok[c]),
        .found_valid  (found_valid[c]),
        .found        (found[c]),
        .slot_request (slot_request[c]),
        .grant_valid  (grant_valid[c]),
        .grant_slot   (slot_grant.data.slot),
        .burst_pending(burst_pending[c]),
        .burst_addr   (burst_addr[c]),
        .burst_beats  (burst_beats[c]),
        .burst_issue  (burst_issue[c]),
        .claim_ready  (claim_ready[c]),
        .claim_entry  (claim_entry[c]),
        .claim_slot   (claim_slot[c]),
        .claim        (channel_claim[c])
    );

    // Rows check against the table, one cycle behind the walker's query
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rows_ok_q[c] <= 1'b0;
      end else begin
        rows_ok_q[c] <= table_valid_q && table_tile_q.channel == channel_t'(c) &&
            table_tile_q.context_id == query_tile[c].context_id &&
            table_tile_q.tile_index == query_tile[c].tile_index &&
            rows_done_q[subband_slot(query_subband[c])] >= query_rows[c];
      end
    end
  end

  assign slot_grant.ready = enable_q;

  // Spill progress. Responses come back in order, so every report belongs
  // to the oldest tile not yet spilled, and a report of another tile starts
  // a fresh table.
  assign resolution_less_one = SubbandIndexW'(progress_data.resolution) - 1'b1;
  assign progress_index = progress_data.resolution == '0 ? '0 :
      (resolution_less_one << 1) + resolution_less_one + SubbandIndexW'(progress_data.band);
  assign progress_subband = {progress_data.component, progress_index};
  assign table_hit = table_valid_q && table_tile_q == progress_data.tile;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid_q <= 1'b0;
      for (int i = 0; i < SubbandEntries; i++) rows_done_q[i] <= '0;
    end else if (spilled_valid) begin
      table_valid_q <= 1'b0;
    end else if (progress_valid) begin
      table_valid_q <= 1'b1;
      for (int i = 0; i < SubbandEntries; i++) begin
        if (subband_id_t'(i) == progress_subband) rows_done_q[i] <= progress_data.rows_done;
        else if (!table_hit) rows_done_q[i] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (progress_valid) table_tile_q <= progress_data.tile;
  end

  // Read requests and prefetch buffer
  fj_cbuild_readback_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_pending(burst_pending),
      .burst_addr   (burst_addr),
      .burst_beats  (burst_beats),
      .burst_issue  (burst_issue),
      .readback_rd  (readback_rd),
      .read_request (read_request),
      .read_channel (read_channel),
      .read_grant   (read_grant),
      .beat_valid   (beat_valid),
      .beat_data    (beat_data),
      .beat_error   (beat_error)
  );

  // Hand-over. A channel's next block may go to a port only while the other
  // port holds none of the channel's blocks, which keeps each channel's
  // blocks in order.
  always_comb begin
    for (int p = 0; p < NumFillPorts; p++) begin
      for (int c = 0; c < NumChannels; c++) begin
        port_free[p][c] = claim_room[p] && claim_ready[c] && port_count_q[1-p][c] == '0;
      end
    end
    claim_port = port_free[claim_turn_q] != '0 ? claim_turn_q : !claim_turn_q;
    claim_request = port_free[claim_port];
  end

  fj_rr_arb #(
      .N(NumChannels)
  ) u_claim_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (claim_request),
      .hold       (1'b0),
      .ready      (enable_q),
      .grant_valid(claim_valid),
      .grant      (claim_grant),
      .grant_index(claim_channel)
  );

  assign channel_claim = enable_q ? claim_grant : '0;
  assign claim_block = '{
          channel: claim_channel,
          slot: claim_slot[claim_channel],
          entry: claim_entry[claim_channel]
      };

  always_comb begin
    port_claim = '0;
    port_claim[claim_port] = claim_valid && enable_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_turn_q <= 1'b0;
      for (int p = 0; p < NumFillPorts; p++) begin
        for (int c = 0; c < NumChannels; c++) port_count_q[p][c] <= '0;
      end
    end else begin
      if (port_claim[claim_turn_q]) claim_turn_q <= !claim_turn_q;
      for (int p = 0; p < NumFillPorts; p++) begin
        for (int c = 0; c < NumChannels; c++) begin
          port_count_q[p][c] <= port_count_q[p][c] +
              PortCountW'(port_claim[p] && claim_channel == channel_t'(c)) -
              PortCountW'(port_done[p] && port_done_channel[p] == channel_t'(c));
        end
      end
    end
  end

  // Fill ports
  for (genvar p = 0; p < NumFillPorts; p++) begin : g_port
    fj_cbuild_readback_fill u_fill (
        .clk           (clk),
        .rst_n         (rst_n),
        .claim         (port_claim[p]),
        .claim_block   (claim_block),
        .claim_room    (claim_room[p]),
        .read_request  (read_request[p]),
        .read_channel  (read_channel[p]),
        .read_grant    (read_grant[p]),
        .beat_valid    (beat_valid[p]),
        .beat_data     (beat_data),
        .beat_error    (beat_error),
        .event_room    (event_room[p]),
        .write_valid   (write_valid[p]),
        .write_slot    (write_slot[p]),
        .write_addr    (write_addr[p]),
        .write_data    (write_data[p]),
        .start_valid   (start_valid[p]),
        .start_data    (start_data[p]),
        .fill_valid    (fill_valid[p]),
        .fill_data     (fill_data[p]),
        .done_valid    (port_done[p]),
        .done_channel  (port_done_channel[p]),
        .done_tile     (port_done_tile[p]),
        .done_tile_last(port_done_last[p]),
        .done_error    (port_done_error[p])
    );

    assign event_push[p] = port_done[p] && port_done_last[p];
    assign event_in[p] = '{
            tile: port_done_tile[p],
            poison: tile_error_q[port_done_channel[p]] || port_done_error[p]
        };
    assign event_room[p] = !event_almost_full[p];

    /* verilator lint_off PINCONNECTEMPTY */
    fj_fifo #(
        .WIDTH            ($bits(tile_event_t)),
        .DEPTH            (EventDepth),
        .ALMOST_FULL_LEVEL(EventDepth - 1)
    ) u_event_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (event_push[p]),
        .in_ready   (),
        .in_data    (event_in[p]),
        .out_valid  (event_valid[p]),
        .out_ready  (event_pop[p]),
        .out_data   (event_out[p]),
        .count      (),
        .full       (),
        .empty      (),
        .almost_full(event_almost_full[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Read errors of a tile, gathered over its blocks, which finish in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_error_q <= '0;
    end else begin
      for (int p = 0; p < NumFillPorts; p++) begin
        if (port_done[p]) begin
          if (port_done_last[p]) tile_error_q[port_done_channel[p]] <= 1'b0;
          else if (port_done_error[p]) tile_error_q[port_done_channel[p]] <= 1'b1;
        end
      end
    end
  end

  // Tile reports, one per cycle
  always_comb begin
    event_pop = '0;
    if (event_valid[event_turn_q]) event_pop[event_turn_q] = 1'b1;
    else if (event_valid[!event_turn_q]) event_pop[!event_turn_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_turn_q <= 1'b0;
      done_valid   <= 1'b0;
      poison_valid <= 1'b0;
    end else begin
      if (event_pop != '0) event_turn_q <= !event_pop[1];
      done_valid <= event_pop != '0;
      poison_valid <= (event_pop[0] && event_out[0].poison) ||
          (event_pop[1] && event_out[1].poison);
    end
  end

  always_ff @(posedge clk) begin
    if (event_pop != '0) begin
      done_data <= event_pop[1] ? event_out[1].tile : event_out[0].tile;
      poison_data <= event_pop[1] ?
      '{channel: event_out[1].tile.channel, context_id: event_out[1].tile.context_id}
      :
      '{channel: event_out[0].tile.channel, context_id: event_out[0].tile.context_id};
    end
  end

endmodule
