// Boundary checker of fj_ingest: handshakes, one answer per burst, one tile
// message per tile and line lengths that match the tile-component widths
module fj_ingest_chk
  import fj_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tile_in_valid,
    input logic                       tile_in_ready,
    input tile_cmd_t                  tile_in_data,
    input logic                       ar_valid,
    input logic                       ar_ready,
    input addr_t                      ar_addr,
    input logic         [MemLenW-1:0] ar_len,
    input logic         [MemTagW-1:0] ar_tag,
    input logic                       r_valid,
    input logic                       r_ready,
    input logic                       r_last,
    input logic                       r_error,
    input logic         [MemTagW-1:0] r_tag,
    input logic                       tile_out_valid,
    input logic                       tile_out_ready,
    input tile_cmd_t                  tile_out_data,
    input logic                       sample_out_valid,
    input logic                       sample_out_ready,
    input sample_beat_t               sample_out_data,
    input logic                       poison_valid
);

  localparam int unsigned NumTags = 1 << MemTagW;
  localparam int unsigned BeatCountW = MemLenW + 1;
  localparam int unsigned TileQueueDepth = 8;
  localparam int unsigned TileQueuePtrW = $clog2(TileQueueDepth);
  localparam int unsigned CounterW = 32;

  logic                                     ar_fire;
  logic                                     r_fire;
  logic                                     tile_in_fire;
  logic                                     tile_out_fire;
  logic                                     sample_fire;
  logic [      NumTags-1:0]                 outstanding_q;
  logic [      NumTags-1:0][BeatCountW-1:0] beats_left_q;
  logic [     CounterW-1:0]                 tiles_in_q;
  logic [     CounterW-1:0]                 tiles_out_q;
  logic [     CounterW-1:0]                 tiles_done_q;
  logic [     CounterW-1:0]                 errors_q;
  logic [     CounterW-1:0]                 poisons_q;
  logic [NumComponents-1:0][TileWidthW-1:0] widths_q        [TileQueueDepth];
  logic [   ComponentW-1:0]                 last_component_q[TileQueueDepth];
  logic [TileQueuePtrW-1:0]                 tile_write_q;
  logic [TileQueuePtrW-1:0]                 tile_read_q;
  logic [   TileWidthW-1:0]                 line_count_q;
  logic [   ComponentW-1:0]                 component_q;
  logic [   TileWidthW-1:0]                 beat_samples;
  logic [NumComponents-1:0][TileWidthW-1:0] expected_widths;
  logic [   ComponentW-1:0]                 expected_last;

  assign ar_fire       = ar_valid && ar_ready;
  assign r_fire        = r_valid && r_ready;
  assign tile_in_fire  = tile_in_valid && tile_in_ready;
  assign tile_out_fire = tile_out_valid && tile_out_ready;
  assign sample_fire   = sample_out_valid && sample_out_ready;
  assign beat_samples  = sample_out_data.second_valid ? TileWidthW'(2) : TileWidthW'(1);

  // Quiet from the second reset cycle, since some outputs come from flops
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !tile_in_ready && !ar_valid && !r_ready && !tile_out_valid && !sample_out_valid && !poison_valid)
  else $error("%m: valid or ready high during reset");

  // Handshakes
  fj_handshake_chk #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tile_in_valid),
      .ready(tile_in_ready),
      .data (tile_in_data)
  );

  fj_handshake_chk #(
      .WIDTH(AxiAddrW + MemLenW + MemTagW)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ar_valid),
      .ready(ar_ready),
      .data ({ar_addr, ar_len, ar_tag})
  );

  fj_handshake_chk #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tile_out_valid),
      .ready(tile_out_ready),
      .data (tile_out_data)
  );

  fj_handshake_chk #(
      .WIDTH($bits(sample_beat_t))
  ) u_sample_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sample_out_valid),
      .ready(sample_out_ready),
      .data (sample_out_data)
  );

  // Bursts
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[3:0] == '0)
  else $error("%m: read address 0x%08x not on a beat", ar_addr);

  a_tag_unused :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !outstanding_q[ar_tag])
  else $error("%m: tag %0d requested while its burst is outstanding", ar_tag);

  a_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> outstanding_q[r_tag])
  else $error("%m: beat on tag %0d with no burst outstanding", r_tag);

  a_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && outstanding_q[r_tag] |-> r_last == (beats_left_q[r_tag] == BeatCountW'(1)))
  else $error("%m: r_last on tag %0d with %0d beats left", r_tag, beats_left_q[r_tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      beats_left_q  <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (ar_fire && ar_tag == MemTagW'(t)) begin
          outstanding_q[t] <= 1'b1;
          beats_left_q[t]  <= BeatCountW'(ar_len) + 1'b1;
        end else if (r_fire && r_tag == MemTagW'(t)) begin
          beats_left_q[t] <= beats_left_q[t] - 1'b1;
          if (r_last) outstanding_q[t] <= 1'b0;
        end
      end
    end
  end

  // Tiles
  a_tile_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n) tile_out_fire |-> tiles_out_q < tiles_in_q)
  else $error("%m: more tile messages out than in");

  a_samples_after_tile_out :
  assert property (@(posedge clk) disable iff (!rst_n) sample_fire |-> tiles_done_q < tiles_out_q)
  else $error("%m: sample beat before its tile message");

  a_poison_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) poison_valid |-> poisons_q < errors_q)
  else $error("%m: more poison reports than error beats");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_in_q   <= '0;
      tiles_out_q  <= '0;
      tiles_done_q <= '0;
      errors_q     <= '0;
      poisons_q    <= '0;
    end else begin
      if (tile_in_fire) tiles_in_q <= tiles_in_q + 1'b1;
      if (tile_out_fire) tiles_out_q <= tiles_out_q + 1'b1;
      if (sample_fire && sample_out_data.tile_last) tiles_done_q <= tiles_done_q + 1'b1;
      if (r_fire && r_error) errors_q <= errors_q + 1'b1;
      if (poison_valid) poisons_q <= poisons_q + 1'b1;
    end
  end

  // Line lengths from the tile message
  function automatic logic [CoordW-1:0] on_component(input logic [CoordW-1:0] coord,
                                                     input logic half);
    return half ? CoordW'(({1'b0, coord} + 1'b1) >> 1) : coord;
  endfunction

  always_comb begin
    for (int c = 0; c < NumComponents; c++) begin
      logic half;
      half = tile_out_data.cfg.format == FORMAT_YUV422 && c != 0;
      expected_widths[c] =
          TileWidthW'(on_component(tile_out_data.x1, half) - on_component(tile_out_data.x0, half));
    end
    expected_last = tile_out_data.cfg.format == FORMAT_MONO || expected_widths[1] == '0 ?
        ComponentW'(0) : ComponentW'(NumComponents - 1);
  end

  always_ff @(posedge clk) begin
    if (tile_out_fire) begin
      widths_q[tile_write_q]         <= expected_widths;
      last_component_q[tile_write_q] <= expected_last;
    end
  end

  a_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire |-> sample_out_data.line_first == (line_count_q == '0))
  else $error("%m: line_first wrong after %0d samples of the line", line_count_q);

  a_component_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire |-> sample_out_data.component == component_q)
  else $error("%m: component %0d where %0d was due", sample_out_data.component, component_q);

  a_line_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire |-> sample_out_data.line_last ==
          (line_count_q + beat_samples == widths_q[tile_read_q][component_q]))
  else
    $error(
        "%m: line_last %0b on component %0d at %0d samples, width %0d",
        sample_out_data.line_last,
        component_q,
        line_count_q + beat_samples,
        widths_q[tile_read_q][component_q]
    );

  a_line_not_past_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire |-> line_count_q + beat_samples <= widths_q[tile_read_q][component_q])
  else $error("%m: line of component %0d runs past its width", component_q);

  a_tile_last_on_last_component :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire && sample_out_data.tile_last |->
          sample_out_data.line_last && component_q == last_component_q[tile_read_q])
  else $error("%m: tile_last away from the last line end");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_write_q <= '0;
      tile_read_q  <= '0;
      line_count_q <= '0;
      component_q  <= '0;
    end else begin
      if (tile_out_fire) tile_write_q <= tile_write_q + 1'b1;
      if (sample_fire) begin
        if (sample_out_data.line_last) begin
          line_count_q <= '0;
          component_q  <= component_q == last_component_q[tile_read_q] ? '0 : component_q + 1'b1;
          if (sample_out_data.tile_last) begin
            tile_read_q <= tile_read_q + 1'b1;
            component_q <= '0;
          end
        end else begin
          line_count_q <= line_count_q + beat_samples;
        end
      end
    end
  end

endmodule
