// Formal harness of tile admission at the small size
//
// Offers, rings and releases are free within their contracts for both
// channels. The reservations of one channel, picked by a free constant, are
// shadowed from the ports: each coefficient reservation from its tile command
// and each frame's coded reservation from its reserve report. Read-back and
// the output stage give them back in order, as fj_sched does.
module fj_sched_admit_formal
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic        [NumChannels-1:0]                  offer_valid,
    input tile_offer_t [NumChannels-1:0]                  offer,
    input ring_cfg_t   [NumChannels-1:0]                  ring,
    input logic        [NumChannels-1:0][TileEntries-1:0] entry_busy,
    input logic                                           tile_ready,
    input logic                                           readback_valid,
    input channel_t                                       readback_channel,
    input logic        [            1:0]                  release_valid,
    input channel_t    [            1:0]                  release_channel,
    input channel_t                                       watch
);

  localparam int unsigned CoefDepth = CoefFifoDepth;
  localparam int unsigned FrameDepth = NumContexts;
  localparam int unsigned WideW = AxiAddrW + 1;

  // The proofs are stated for this size only
  if (NumChannels != 2 || AxiAddrW != 5 || CoefFifoDepth != 4 || NumContexts != 2) begin : g_size
    $error("formal harness expects the small package");
  end

  logic [NumChannels-1:0] offer_take;
  logic tile_valid;
  tile_cmd_t tile_data;
  logic open_valid;
  channel_t open_channel;
  context_t open_context;
  logic [TileIndexW-1:0] open_tile;
  addr_t open_pointer;
  logic [BlockIndexW-1:0] open_blocks;
  logic reserve_valid;
  channel_t reserve_channel;
  context_t reserve_context;
  addr_t reserve_base;
  addr_t reserve_amount;

  // Coded space given back on two ports, oldest frame of a channel first
  logic [1:0] give_valid;
  addr_t [1:0] give_amount;

  fj_sched_admit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .offer_valid      (offer_valid),
      .offer            (offer),
      .offer_take       (offer_take),
      .ring             (ring),
      .entry_busy       (entry_busy),
      .tile_valid       (tile_valid),
      .tile_ready       (tile_ready),
      .tile_data        (tile_data),
      .open_valid       (open_valid),
      .open_channel     (open_channel),
      .open_context     (open_context),
      .open_tile        (open_tile),
      .open_pointer     (open_pointer),
      .open_blocks      (open_blocks),
      .reserve_valid    (reserve_valid),
      .reserve_channel  (reserve_channel),
      .reserve_context  (reserve_context),
      .reserve_base     (reserve_base),
      .reserve_amount   (reserve_amount),
      .readback_valid   (readback_valid),
      .readback_channel (readback_channel),
      .release_a_valid  (give_valid[0]),
      .release_a_channel(release_channel[0]),
      .release_a_amount (give_amount[0]),
      .release_b_valid  (give_valid[1]),
      .release_b_channel(release_channel[1]),
      .release_b_amount (give_amount[1])
  );

  // The proof starts in reset; this initial value exists only in the harness
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  logic checking;
  assign checking = rst_n && !first_q;

  // -------------------------------------------------------------------------
  // Book-keeping of every channel: coefficient reservations counted, and the
  // coded region of each frame held, oldest first

  localparam int unsigned FrameCountW = $clog2(FrameDepth) + 1;

  logic [NumChannels-1:0][$clog2(CoefDepth):0] tiles_q;
  logic [NumChannels-1:0][FrameCountW-1:0] frames_q;
  addr_t [NumChannels-1:0][FrameDepth-1:0] frame_start_q;
  addr_t [NumChannels-1:0][FrameDepth-1:0] frame_length_q;
  addr_t [NumChannels-1:0][FrameDepth-1:0] frame_amount_q;

  // The second port gives back the next frame when both name one channel
  logic second_behind;
  assign second_behind = release_valid[0] && release_valid[1] &&
      release_channel[0] == release_channel[1];
  assign give_valid[0] = release_valid[0] && frames_q[release_channel[0]] != '0;
  assign give_valid[1] = release_valid[1] && (second_behind ?
      give_valid[0] && frames_q[release_channel[1]] == FrameCountW'(2) :
      frames_q[release_channel[1]] != '0);
  assign give_amount[0] = frame_amount_q[release_channel[0]][0];
  assign give_amount[1] = frame_amount_q[release_channel[1]][second_behind?1 : 0];

  for (genvar c = 0; c < NumChannels; c++) begin : g_books
    logic take_q;
    logic pop;
    logic frame_push;
    logic [1:0] frame_pops;

    assign pop = readback_valid && readback_channel == channel_t'(c);
    assign frame_push = reserve_valid && reserve_channel == channel_t'(c);
    assign frame_pops = 2'(give_valid[0] && release_channel[0] == channel_t'(c)) +
        2'(give_valid[1] && release_channel[1] == channel_t'(c));

    // A tile's reservation is counted when its command appears
    always_ff @(posedge clk) begin
      if (!rst_n) take_q <= 1'b0;
      else take_q <= offer_take[c];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tiles_q[c]  <= '0;
        frames_q[c] <= '0;
      end else begin
        tiles_q[c]  <= tiles_q[c] + take_q - pop;
        frames_q[c] <= frames_q[c] + FrameCountW'(frame_push) - FrameCountW'(frame_pops);
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < FrameDepth; i++) begin
        if (i + frame_pops < FrameDepth) begin
          frame_start_q[c][i]  <= frame_start_q[c][i+frame_pops];
          frame_length_q[c][i] <= frame_length_q[c][i+frame_pops];
          frame_amount_q[c][i] <= frame_amount_q[c][i+frame_pops];
        end
      end
      if (frame_push) begin
        frame_start_q[c][frames_q[c]-frame_pops]  <= reserve_base - ring[c].coded_base;
        frame_length_q[c][frames_q[c]-frame_pops] <= offer[c].frame_coded_need;
        frame_amount_q[c][frames_q[c]-frame_pops] <= reserve_amount;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Environment

  always_comb begin
    if (first_q) assume (!rst_n);
    for (int c = 0; c < NumChannels; c++) begin
      // every tile needs coefficient space, and the rings passed the frame
      // start check
      assume (offer[c].coef_need != '0);
      assume (offer[c].coef_need <= ring[c].coef_size);
      assume (offer[c].frame_coded_need <= ring[c].coded_size);
      // a frame's first tile comes only with a frame context free
      if (offer_valid[c] && offer[c].first_tile) assume (frames_q[c] < FrameCountW'(FrameDepth));
    end
    // read-back finishes only tiles that were admitted
    if (readback_valid) assume (tiles_q[readback_channel] != '0);
  end

  // Rings hold while a channel is busy, which here is always; offers hold
  // until taken
  always_ff @(posedge clk) begin
    if (!first_q) begin
      assume (ring == $past(ring));
      assume (watch == $past(watch));
      for (int c = 0; c < NumChannels; c++) begin
        // only the fields that steer admission are held here, which keeps the
        // harness small; the others reach the tile command alone
        if ($past(offer_valid[c] && !offer_take[c])) begin
          assume (offer_valid[c]);
          assume (offer[c].first_tile == $past(offer[c].first_tile));
          assume (offer[c].context_id == $past(offer[c].context_id));
          assume (offer[c].tile_index[FrameTileEntryW-1:0] == $past(
              offer[c].tile_index[FrameTileEntryW-1:0]
          ));
          assume (offer[c].coef_need == $past(offer[c].coef_need));
          assume (offer[c].coded_need == $past(offer[c].coded_need));
          assume (offer[c].frame_coded_need == $past(offer[c].frame_coded_need));
          assume (offer[c].cost == $past(offer[c].cost));
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Shadow of the watched channel's reservations, in ring offsets

  logic [CoefDepth-1:0] coef_held_q;
  addr_t [CoefDepth-1:0] coef_start_q;
  addr_t [CoefDepth-1:0] coef_length_q;
  logic [$clog2(CoefDepth)-1:0] coef_write_q;
  logic [$clog2(CoefDepth)-1:0] coef_read_q;

  logic watch_take_q;
  addr_t watch_need_q;
  logic coef_new;
  addr_t coef_new_start;
  addr_t coef_new_length;
  logic coef_pop;
  logic frame_new;
  addr_t frame_new_start;
  addr_t frame_new_length;
  logic [1:0] frame_pops;

  always_ff @(posedge clk) begin
    if (!rst_n) watch_take_q <= 1'b0;
    else watch_take_q <= offer_take[watch];
    if (offer_take[watch]) watch_need_q <= offer[watch].coef_need;
  end

  assign coef_new = watch_take_q;
  assign coef_new_start = tile_data.coef_base - ring[watch].coef_base;
  assign coef_new_length = watch_need_q;
  assign coef_pop = readback_valid && readback_channel == watch;
  assign frame_new = reserve_valid && reserve_channel == watch;
  assign frame_new_start = reserve_base - ring[watch].coded_base;
  assign frame_new_length = offer[watch].frame_coded_need;
  assign frame_pops = 2'(give_valid[0] && release_channel[0] == watch) +
      2'(give_valid[1] && release_channel[1] == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_held_q  <= '0;
      coef_write_q <= '0;
      coef_read_q  <= '0;
    end else begin
      if (coef_pop) begin
        coef_held_q[coef_read_q] <= 1'b0;
        coef_read_q <= coef_read_q + 1'b1;
      end
      if (coef_new) begin
        coef_held_q[coef_write_q] <= 1'b1;
        coef_start_q[coef_write_q] <= coef_new_start;
        coef_length_q[coef_write_q] <= coef_new_length;
        coef_write_q <= coef_write_q + 1'b1;
      end
    end
  end

  // Two regions of one ring share a byte; an empty region shares none
  function automatic logic overlap(input addr_t start_a, input addr_t length_a,
                                   input addr_t start_b, input addr_t length_b);
    overlap = length_a != '0 && length_b != '0 &&
        WideW'(start_a) < WideW'(start_b) + WideW'(length_b) &&
        WideW'(start_b) < WideW'(start_a) + WideW'(length_a);
  endfunction

  // -------------------------------------------------------------------------
  // Properties

  always_comb begin
    if (checking) begin
      // a new reservation lies inside its ring and clear of every one held
      if (coef_new) begin
        assert (WideW'(coef_new_start) + WideW'(coef_new_length) <= WideW'(ring[watch].coef_size));
        for (int i = 0; i < CoefDepth; i++) begin
          if (coef_held_q[i] && !(coef_pop && coef_read_q == i)) begin
            assert (!overlap(coef_new_start, coef_new_length, coef_start_q[i], coef_length_q[i]));
          end
        end
      end
      if (frame_new) begin
        assert (WideW'(frame_new_start) + WideW'(frame_new_length) <=
                WideW'(ring[watch].coded_size));
        assert (reserve_amount >= frame_new_length);
        for (int i = 0; i < FrameDepth; i++) begin
          if (i >= frame_pops && i < frames_q[watch]) begin
            assert (!overlap(frame_new_start, frame_new_length, frame_start_q[watch][i],
                             frame_length_q[watch][i]));
          end
        end
      end

      // a tile is admitted only with room in the reservation queue
      assert (tiles_q[watch] <= ($clog2(CoefDepth) + 1)'(CoefDepth));

      // nothing lost: a ring that holds nothing has all its space back, and
      // space held never passes the ring's size
      if (tiles_q[watch] == '0 && !watch_take_q) assert (u_dut.coef_used_q[watch] == '0);
      if (frames_q[watch] == '0) assert (u_dut.coded_used_q[watch] == '0);
      assert (u_dut.coef_used_q[watch] <= ring[watch].coef_size);
      assert (u_dut.coded_used_q[watch] <= ring[watch].coded_size);
    end
  end

endmodule
