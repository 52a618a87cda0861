// Tile admission. Every channel's walker offers its next tile, and we admit
// one tile at a time, at most one every six cycles: the ring placements and
// room are worked out for every channel, the admissible channel with the
// smallest virtual time wins (lowest channel on a tie), and its reservations,
// virtual time and tile command are written. The coefficient space is held
// per tile and given back in order on read-back done; the coded space is
// reserved for the whole frame with its first tile and given back per frame.
module fj_sched_admit
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Offers and channel settings
    input  logic        [NumChannels-1:0]                  offer_valid,
    input  tile_offer_t [NumChannels-1:0]                  offer,
    output logic        [NumChannels-1:0]                  offer_take,
    input  ring_cfg_t   [NumChannels-1:0]                  ring,
    input  logic        [NumChannels-1:0][TileEntries-1:0] entry_busy,

    // Tile command to the front end
    output logic      tile_valid,
    input  logic      tile_ready,
    output tile_cmd_t tile_data,

    // Tile opened for coding
    output logic                       open_valid,
    output channel_t                   open_channel,
    output context_t                   open_context,
    output logic     [ TileIndexW-1:0] open_tile,
    output addr_t                      open_pointer,
    output logic     [BlockIndexW-1:0] open_blocks,

    // Coded space of a frame, reserved with its first tile
    output logic     reserve_valid,
    output channel_t reserve_channel,
    output context_t reserve_context,
    output addr_t    reserve_base,
    output addr_t    reserve_amount,

    // Releases
    input logic     readback_valid,
    input channel_t readback_channel,
    input logic     release_a_valid,
    input channel_t release_a_channel,
    input addr_t    release_a_amount,
    input logic     release_b_valid,
    input channel_t release_b_channel,
    input addr_t    release_b_amount
);

  localparam int unsigned WideW = AxiAddrW + 1;

  typedef enum logic [2:0] {
    A_EVAL0,
    A_EVAL1,
    A_EVAL2,
    A_PICK,
    A_ISSUE0,
    A_ISSUE1
  } admit_state_e;

  admit_state_e                                      state_q;

  // Ring state
  addr_t        [NumChannels-1:0]                    coef_head_q;
  addr_t        [NumChannels-1:0]                    coef_tail_q;
  addr_t        [NumChannels-1:0]                    coef_used_q;
  addr_t        [NumChannels-1:0]                    coded_head_q;
  addr_t        [NumChannels-1:0]                    coded_tail_q;
  addr_t        [NumChannels-1:0]                    coded_used_q;
  addr_t        [NumChannels-1:0]                    coded_cursor_q;

  // Coefficient reservations in order
  addr_t        [NumChannels-1:0][CoefFifoDepth-1:0] coef_amount_q;
  logic         [NumChannels-1:0][ CoefFifoPtrW-1:0] coef_write_q;
  logic         [NumChannels-1:0][ CoefFifoPtrW-1:0] coef_read_q;
  logic         [NumChannels-1:0][   CoefFifoPtrW:0] coef_count_q;

  // Evaluation
  addr_t        [NumChannels-1:0]                    coef_size_q;
  addr_t        [NumChannels-1:0]                    coded_size_q;
  addr_t        [NumChannels-1:0]                    coef_start_q;
  logic         [NumChannels-1:0][        WideW-1:0] coef_gap_q;
  logic         [NumChannels-1:0][        WideW-1:0] coef_free_q;
  addr_t        [NumChannels-1:0]                    coef_place_q;
  logic         [NumChannels-1:0][        WideW-1:0] coef_consume_q;
  addr_t        [NumChannels-1:0]                    coded_start_q;
  logic         [NumChannels-1:0][        WideW-1:0] coded_gap_q;
  logic         [NumChannels-1:0][        WideW-1:0] coded_free_q;
  addr_t        [NumChannels-1:0]                    coded_place_q;
  logic         [NumChannels-1:0][        WideW-1:0] coded_consume_q;
  logic         [NumChannels-1:0]                    admissible_q;
  logic         [NumChannels-1:0]                    offered_q;
  logic         [NumChannels-1:0][  NumChannels-1:0] beats_q;

  // Virtual time
  vtime_t       [NumChannels-1:0]                    vtime_q;
  vtime_t                                            last_served_q;
  logic         [NumChannels-1:0]                    winner;
  logic                                              win_valid_q;
  channel_t                                          win_q;
  vtime_t                                            win_vtime_q;
  logic                                              raise;
  vtime_t                                            raise_floor;

  // Issue
  // The winner's blocks, tile and addresses are used, its ring needs are not
  /* verilator lint_off UNUSEDSIGNAL */
  tile_offer_t                                       chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t                                             coef_addr_q;
  addr_t                                             tile_coded_q;
  logic                                              tile_valid_q;
  tile_cmd_t                                         tile_q;
  logic         [NumChannels-1:0]                    coef_push;
  logic         [NumChannels-1:0]                    coef_pop;

  assign chosen = offer[win_q];

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= A_EVAL0;
    end else begin
      case (state_q)
        A_EVAL0:  if (!tile_valid_q) state_q <= A_EVAL1;
        A_EVAL1:  state_q <= A_EVAL2;
        A_EVAL2:  state_q <= A_PICK;
        A_PICK:   state_q <= A_ISSUE0;
        A_ISSUE0: state_q <= win_valid_q ? A_ISSUE1 : A_EVAL0;
        default:  state_q <= A_EVAL0;
      endcase
    end
  end

  // Ring sizes, copied next to the room sums. A walker writes its ring
  // settings only while it reads a frame context, many cycles before it
  // offers a tile, so the copy a cycle late never meets an offer.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      coef_size_q[c]  <= ring[c].coef_size;
      coded_size_q[c] <= ring[c].coded_size;
    end
  end

  // Placement and room, three steps. An empty ring is rewound to its base, so
  // a tile never waits on a ring that holds nothing.
  for (genvar c = 0; c < NumChannels; c++) begin : g_eval
    addr_t coef_start;
    addr_t coded_start;
    addr_t coded_need;
    logic  coef_skip;
    logic  coded_skip;

    assign coef_start  = coef_used_q[c] == '0 ? '0 : coef_head_q[c];
    assign coded_start = coded_used_q[c] == '0 ? '0 : coded_head_q[c];
    assign coded_need  = offer[c].first_tile ? offer[c].frame_coded_need : '0;
    assign coef_skip   = WideW'(offer[c].coef_need) > coef_gap_q[c];
    assign coded_skip  = WideW'(coded_need) > coded_gap_q[c];

    always_ff @(posedge clk) begin
      if (state_q == A_EVAL0) begin
        offered_q[c]     <= offer_valid[c];
        coef_start_q[c]  <= coef_start;
        coef_gap_q[c]    <= WideW'(coef_size_q[c]) - WideW'(coef_start);
        coef_free_q[c]   <= WideW'(coef_size_q[c]) - WideW'(coef_used_q[c]);
        coded_start_q[c] <= coded_start;
        coded_gap_q[c]   <= WideW'(coded_size_q[c]) - WideW'(coded_start);
        coded_free_q[c]  <= WideW'(coded_size_q[c]) - WideW'(coded_used_q[c]);
      end
      if (state_q == A_EVAL1) begin
        coef_place_q[c] <= coef_skip ? '0 : coef_start_q[c];
        coef_consume_q[c] <= coef_skip ? coef_gap_q[c] + WideW'(offer[c].coef_need) :
            WideW'(offer[c].coef_need);
        coded_place_q[c] <= coded_skip ? '0 : coded_start_q[c];
        coded_consume_q[c] <= coded_skip ? coded_gap_q[c] + WideW'(coded_need) : WideW'(coded_need);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        admissible_q[c] <= 1'b0;
      end else if (state_q == A_EVAL2) begin
        admissible_q[c] <= offered_q[c] && offer_valid[c] && coef_consume_q[c] <= coef_free_q[c] &&
            coded_consume_q[c] <= coded_free_q[c] &&
            coef_count_q[c] != (CoefFifoPtrW + 1)'(CoefFifoDepth) &&
            !entry_busy[c][tile_entry(offer[c].context_id, offer[c].tile_index)];
      end
    end

    assign winner[c] = admissible_q[c] && &(beats_q[c] | ~admissible_q);
  end

  // Channel i wins over channel j on a smaller time, or an equal one and a
  // lower number
  always_ff @(posedge clk) begin
    if (state_q == A_EVAL2) begin
      for (int i = 0; i < NumChannels; i++) begin
        for (int j = 0; j < NumChannels; j++) begin
          if (i == j) beats_q[i][j] <= 1'b1;
          else if (i < j) beats_q[i][j] <= !vtime_before(vtime_q[j], vtime_q[i]);
          else beats_q[i][j] <= vtime_before(vtime_q[i], vtime_q[j]);
        end
      end
    end
  end

  // Winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
      win_q       <= '0;
    end else if (state_q == A_PICK) begin
      win_valid_q <= winner != '0;
      for (int c = NumChannels - 1; c >= 0; c--) begin
        if (winner[c]) win_q <= channel_t'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == A_PICK) begin
      win_vtime_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (winner[c]) win_vtime_q <= vtime_q[c];
      end
    end
  end

  // Addresses of the chosen tile
  always_ff @(posedge clk) begin
    if (state_q == A_ISSUE0) begin
      coef_addr_q <= ring[win_q].coef_base + coef_place_q[win_q];
      tile_coded_q <= chosen.first_tile ? ring[win_q].coded_base + coded_place_q[win_q] :
          coded_cursor_q[win_q];
    end
  end

  // Virtual times. A channel that is not admissible is raised to the
  // winner's time, or to the last served time when nobody won, so it cannot
  // bank service while it waits.
  assign raise = (state_q == A_ISSUE1) || (state_q == A_ISSUE0 && !win_valid_q);
  assign raise_floor = state_q == A_ISSUE1 ? win_vtime_q : last_served_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vtime_q       <= '0;
      last_served_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (state_q == A_ISSUE1 && win_q == channel_t'(c)) begin
          vtime_q[c] <= vtime_q[c] + chosen.cost;
        end else if (raise && !admissible_q[c] && vtime_before(vtime_q[c], raise_floor)) begin
          vtime_q[c] <= raise_floor;
        end
      end
      if (state_q == A_ISSUE1) last_served_q <= win_vtime_q;
    end
  end

  // Tile command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_valid_q <= 1'b0;
    end else if (state_q == A_ISSUE1) begin
      tile_valid_q <= 1'b1;
    end else if (tile_ready) begin
      tile_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == A_ISSUE1) begin
      tile_q.channel      <= win_q;
      tile_q.context_id   <= chosen.context_id;
      tile_q.tile_index   <= chosen.tile_index;
      tile_q.first_tile   <= chosen.first_tile;
      tile_q.last_tile    <= chosen.last_tile;
      tile_q.cfg          <= chosen.cfg;
      tile_q.x0           <= chosen.x0;
      tile_q.y0           <= chosen.y0;
      tile_q.x1           <= chosen.x1;
      tile_q.y1           <= chosen.y1;
      tile_q.image_x0     <= chosen.image_x0;
      tile_q.image_y0     <= chosen.image_y0;
      tile_q.plane_addr   <= chosen.plane_addr;
      tile_q.plane_stride <= chosen.plane_stride;
      tile_q.coef_base    <= coef_addr_q;
      tile_q.coded_base   <= tile_coded_q;
    end
  end

  assign tile_valid = tile_valid_q;
  assign tile_data  = tile_q;

  for (genvar c = 0; c < NumChannels; c++) begin : g_take
    assign offer_take[c] = state_q == A_ISSUE1 && win_q == channel_t'(c);
    assign coef_push[c]  = offer_take[c];
    assign coef_pop[c]   = readback_valid && readback_channel == channel_t'(c);
  end

  // Tile table entry and frame reservation
  assign open_valid      = state_q == A_ISSUE1;
  assign open_channel    = win_q;
  assign open_context    = chosen.context_id;
  assign open_tile       = chosen.tile_index;
  assign open_pointer    = tile_coded_q + (addr_t'(chosen.blocks) << $clog2(RecordBytes));
  assign open_blocks     = chosen.blocks;

  assign reserve_valid   = state_q == A_ISSUE1 && chosen.first_tile;
  assign reserve_channel = win_q;
  assign reserve_context = chosen.context_id;
  assign reserve_base    = tile_coded_q;
  assign reserve_amount  = addr_t'(coded_consume_q[win_q]);

  // Ring pointers
  function automatic addr_t ring_advance(input addr_t position, input logic [WideW-1:0] amount,
                                         input addr_t size);
    logic [WideW-1:0] sum;
    sum = WideW'(position) + amount;
    ring_advance = sum >= WideW'(size) ? addr_t'(sum - WideW'(size)) : addr_t'(sum);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_head_q    <= '0;
      coef_tail_q    <= '0;
      coef_used_q    <= '0;
      coded_head_q   <= '0;
      coded_tail_q   <= '0;
      coded_used_q   <= '0;
      coded_cursor_q <= '0;
      coef_write_q   <= '0;
      coef_read_q    <= '0;
      coef_count_q   <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        addr_t coef_used;
        addr_t coded_used;
        addr_t coded_released;
        coef_used = coef_used_q[c];
        coded_used = coded_used_q[c];
        coded_released = '0;

        // Coefficient ring
        if (coef_push[c]) begin
          coef_used = coef_used + addr_t'(coef_consume_q[c]);
          coef_head_q[c] <= ring_advance(
              coef_place_q[c], WideW'(offer[c].coef_need), ring[c].coef_size
          );
          if (coef_used_q[c] == '0) coef_tail_q[c] <= coef_start_q[c];
          coef_amount_q[c][coef_write_q[c]] <= addr_t'(coef_consume_q[c]);
          coef_write_q[c] <= coef_write_q[c] + 1'b1;
        end
        if (coef_pop[c]) begin
          coef_used = coef_used - coef_amount_q[c][coef_read_q[c]];
          coef_tail_q[c] <= ring_advance(
              coef_tail_q[c], WideW'(coef_amount_q[c][coef_read_q[c]]), ring[c].coef_size
          );
          coef_read_q[c] <= coef_read_q[c] + 1'b1;
        end
        coef_used_q[c] <= coef_used;
        if (coef_push[c] && !coef_pop[c]) coef_count_q[c] <= coef_count_q[c] + 1'b1;
        if (!coef_push[c] && coef_pop[c]) coef_count_q[c] <= coef_count_q[c] - 1'b1;

        // Coded ring
        if (coef_push[c]) begin
          if (offer[c].first_tile) begin
            coded_used = coded_used + addr_t'(coded_consume_q[c]);
            coded_head_q[c] <= ring_advance(
                coded_place_q[c], WideW'(offer[c].frame_coded_need), ring[c].coded_size
            );
            if (coded_used_q[c] == '0) coded_tail_q[c] <= coded_start_q[c];
          end
          coded_cursor_q[c] <= tile_coded_q + offer[c].coded_need;
        end
        if (release_a_valid && release_a_channel == channel_t'(c)) begin
          coded_released = coded_released + release_a_amount;
        end
        if (release_b_valid && release_b_channel == channel_t'(c)) begin
          coded_released = coded_released + release_b_amount;
        end
        coded_used = coded_used - coded_released;
        coded_used_q[c] <= coded_used;
        if (coded_released != '0) begin
          coded_tail_q[c] <=
              ring_advance(coded_tail_q[c], WideW'(coded_released), ring[c].coded_size);
        end
      end
    end
  end

endmodule
