// Checker of the coefficient spill: port protocol, burst shape, area bounds
// and the order of progress reports
module fj_cbuild_spill_chk
  import fj_pkg::*;
  import fj_cbuild_spill_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              tile_valid,
    input logic                              tile_ready,
    input tile_cmd_t                         tile_data,
    input logic                              coef_valid,
    input logic                              coef_ready,
    input logic                              coef_odd,
    input logic                              geometry_done,
    input addr_t                             coef_base,
    input logic                              block_32,
    input logic            [BlockIndexW-1:0] total_blocks,
    input logic            [ StageColumnW:0] total_columns,
    input logic                              aw_valid,
    input logic                              aw_ready,
    input addr_t                             aw_addr,
    input logic            [    MemLenW-1:0] aw_len,
    input logic            [    MemTagW-1:0] aw_tag,
    input logic                              aw_tile_end,
    input logic                              w_valid,
    input logic                              w_ready,
    input logic            [   AxiDataW-1:0] w_data,
    input logic            [   AxiStrbW-1:0] w_strb,
    input logic                              w_last,
    input logic                              b_valid,
    input logic                              b_ready,
    input logic            [    MemTagW-1:0] b_tag,
    input logic                              progress_valid,
    input spill_progress_t                   progress_data,
    input logic                              spilled_valid,
    input tile_ref_t                         spilled_data,
    input logic                              poison_valid,
    input logic                              merge_valid,
    input logic                              merge_tile_end,
    input logic                              merge_block_end
);

  localparam int unsigned TileSlots = 4;
  localparam int unsigned BurstSlots = 64;

  logic aw_fire;
  logic w_fire;
  logic tile_fire;
  assign aw_fire   = aw_valid && aw_ready;
  assign w_fire    = w_valid && w_ready;
  assign tile_fire = tile_valid && tile_ready;

  // Handshakes
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tile_valid && !tile_ready |=> tile_valid && $stable(
      tile_data
  ))
  else $error("%m: tile message dropped or changed while waiting");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_addr, aw_len, aw_tag}
  ))
  else $error("%m: write address dropped or changed while waiting");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_strb, w_last}
  ))
  else $error("%m: write data dropped or changed while waiting");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tile_ready,
        coef_ready,
        aw_valid,
        w_valid,
        b_ready,
        progress_valid,
        spilled_valid,
        poison_valid
      }
  ))
  else $error("%m: unknown control output");

  a_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (aw_valid |-> aw_tag == '0) and (b_valid |-> b_tag == '0))
  else $error("%m: spill traffic on a tag other than 0");

  a_whole_beats :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_strb == '1)
  else $error("%m: partial write strobe");

  // Beats come in pairs from an even position
  a_even_beat :
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid |-> !coef_odd)
  else $error("%m: coefficient beat at an odd x");

  // Beats of every burst: len + 1, and never ahead of its address
  logic [MemLenW-1:0] burst_len_q[BurstSlots];
  int unsigned aw_count_q;
  int unsigned w_burst_q;
  int unsigned w_beat_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_burst_q  <= 0;
      w_beat_q   <= 0;
    end else begin
      if (aw_fire) begin
        burst_len_q[aw_count_q%BurstSlots] <= aw_len;
        aw_count_q <= aw_count_q + 1;
      end
      if (w_fire) begin
        w_beat_q <= w_last ? 0 : w_beat_q + 1;
        if (w_last) w_burst_q <= w_burst_q + 1;
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_burst_q < aw_count_q)
  else $error("%m: write data ahead of its address");

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_fire && w_burst_q < aw_count_q |->
                   w_last == (w_beat_q == int'(burst_len_q[w_burst_q%BurstSlots])))
  else $error("%m: burst %0d has a beat count other than len + 1", w_burst_q);

  // Memory client rule: from the cycle after its address is taken, a burst
  // offers a beat in every cycle until its last is taken
  a_w_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) w_burst_q < aw_count_q |-> w_valid)
  else $error("%m: burst %0d holds back its data after its address", w_burst_q);

  // Tile areas in address order: the oldest tile whose last burst is not yet sent
  addr_t           area_base_q [TileSlots];
  longint unsigned area_size_q [TileSlots];
  int unsigned     area_head_q;
  int unsigned     area_tail_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      area_head_q <= 0;
      area_tail_q <= 0;
    end else begin
      if (geometry_done) begin
        area_base_q[area_tail_q%TileSlots] <= coef_base;
        area_size_q[area_tail_q%TileSlots] <= longint'(total_blocks) * (block_32 ? 2304 : 9216);
        area_tail_q <= area_tail_q + 1;
      end
      if (aw_fire && aw_tile_end) area_head_q <= area_head_q + 1;
    end
  end

  a_geometry_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   geometry_done |-> total_columns <= (StageColumnW + 1)'(StageColumns))
  else $error("%m: tile needs %0d staging columns", total_columns);

  a_burst_owned :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> area_head_q < area_tail_q)
  else $error("%m: burst with no tile");

  a_burst_in_area :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_fire && area_head_q < area_tail_q |->
                   aw_addr >= area_base_q[area_head_q%TileSlots] &&
                   longint'(aw_addr) + 16 * (longint'(aw_len) + 1) <=
                   longint'(area_base_q[area_head_q%TileSlots]) + area_size_q[area_head_q%TileSlots])
  else $error("%m: burst at %h outside the tile's coefficient area", aw_addr);

  // The tile's last beat closes a block, so its last group carries the tile end
  a_tile_last_closes_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_valid && merge_tile_end |-> merge_block_end)
  else $error("%m: tile's last beat does not end a block");

  // Progress and tile order
  tile_ref_t tile_q[TileSlots];
  int unsigned accepted_q;
  int unsigned spilled_q;
  int unsigned poisons_q;
  logic [RowCountW-1:0] rows_q[SubbandEntries];
  int unsigned progress_id;
  int unsigned band_index;

  assign band_index = progress_data.resolution == '0 ? 0 :
      3 * (int'(progress_data.resolution) - 1) + int'(progress_data.band);
  assign progress_id = int'(progress_data.component) * NumSubbands + band_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= 0;
      spilled_q  <= 0;
      poisons_q  <= 0;
      for (int i = 0; i < SubbandEntries; i++) rows_q[i] <= '0;
    end else begin
      if (tile_fire) begin
        tile_q[accepted_q%TileSlots] <= '{
            channel: tile_data.channel,
            context_id: tile_data.context_id,
            tile_index: tile_data.tile_index
        };
        accepted_q <= accepted_q + 1;
      end
      if (progress_valid && progress_id < SubbandEntries)
        rows_q[progress_id] <= progress_data.rows_done;
      if (spilled_valid) begin
        spilled_q <= spilled_q + 1;
        poisons_q <= 0;
        for (int i = 0; i < SubbandEntries; i++) rows_q[i] <= '0;
      end else if (poison_valid) begin
        poisons_q <= poisons_q + 1;
      end
    end
  end

  a_spilled_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   spilled_valid |-> spilled_q < accepted_q && spilled_data == tile_q[spilled_q%TileSlots])
  else $error("%m: tile_spilled for a tile not open or out of order");

  a_progress_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
                   progress_valid |-> spilled_q < accepted_q &&
                   progress_data.tile == tile_q[spilled_q%TileSlots])
  else $error("%m: progress for a tile not the oldest open one");

  a_rows_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   progress_valid |-> progress_id < SubbandEntries &&
                   progress_data.rows_done > rows_q[progress_id])
  else $error("%m: rows_done %0d does not grow", progress_data.rows_done);

  a_poison_once :
  assert property (@(posedge clk) disable iff (!rst_n) poison_valid |-> poisons_q == 0)
  else $error("%m: second poison for one tile");

  // Cover points
  c_progress :
  cover property (@(posedge clk) disable iff (!rst_n) progress_valid);
  c_poison :
  cover property (@(posedge clk) disable iff (!rst_n) poison_valid);
  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready);
  c_coef_stall :
  cover property (@(posedge clk) disable iff (!rst_n) coef_valid && !coef_ready);

endmodule
