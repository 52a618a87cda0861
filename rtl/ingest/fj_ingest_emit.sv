// Emission of the tile message and the sample stream. The sequencer walks
// each tile line by line and component by component, two samples a beat,
// and a beat goes ahead when every ring it reads has its words queued and the
// output queue has room for everything already in the transform pipeline. A
// tile's message enters tile_out before its first beat is taken, and the
// tile's first sample waits at the output until that message has been taken.
module fj_ingest_emit
  import fj_pkg::*;
  import fj_ingest_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                desc_valid,
    output logic                                desc_ready,
    input  tile_desc_t                          desc_data,
    output logic                                beat_first,
    output logic                                beat_last,
    output logic                                beat_pair,
    input  logic            [NumComponents-1:0] beat_ready,
    output logic            [NumComponents-1:0] beat_take,
    input  container_pair_t [NumComponents-1:0] beat_samples,
    output logic                                tile_done,
    output logic                                tile_out_valid,
    input  logic                                tile_out_ready,
    output tile_cmd_t                           tile_out_data,
    output logic                                sample_out_valid,
    input  logic                                sample_out_ready,
    output sample_beat_t                        sample_out_data
);

  localparam int unsigned ReservedW = $clog2(OutputDepth + 1);

  typedef struct packed {
    logic [ComponentW-1:0] component;
    logic                  line_first;
    logic                  line_last;
    logic                  tile_last;
    logic                  second_valid;
    logic                  tile_first;
  } side_t;

  typedef struct packed {
    sample_beat_t beat;
    logic         tile_first;
  } queued_beat_t;

  logic                                             head_valid;
  tile_desc_t                                       head_desc;
  logic                                             head_take;
  logic                                             running_q;
  tile_desc_t                                       tile_q;
  logic            [   ComponentW-1:0]              component_q;
  logic            [  TileHeightW-1:0]              line_q;
  logic            [   TileWidthW-1:0]              left_q;
  logic                                             odd_q;
  logic                                             first_q;
  logic                                             tile_first_q;
  logic                                             tile_done_q;
  logic            [NumComponents-1:0]              involved;
  logic                                             fire;
  logic                                             last_component;
  logic                                             last_line;
  logic                                             tile_last;
  logic            [   ComponentW-1:0]              next_component;
  logic            [   TileWidthW-1:0]              next_width;
  logic                                             announce_ready;
  logic            [    ReservedW-1:0]              reserved_q;
  logic                                             stage_valid_q;
  container_pair_t [NumComponents-1:0]              stage_samples_q;
  logic            [              3:0]              stage_depth_q;
  filter_e                                          stage_filter_q;
  logic                                             stage_rct_q;
  logic                                             stage_ict_q;
  side_t                                            stage_side_q;
  logic                                             result_valid;
  logic            [              1:0][SampleW-1:0] result_samples;
  side_t                                            result_side;
  queued_beat_t                                     result_beat;
  logic                                             queue_valid;
  logic                                             queue_take;
  queued_beat_t                                     queue_head;
  logic            [   TileCountW-1:0]              announced_q;
  logic                                             held;
  logic                                             sample_fire;
  logic                                             tile_out_fire;

  // Tiles waiting for emission
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(tile_desc_t)),
      .DEPTH(2)
  ) u_desc_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (desc_valid),
      .in_ready   (desc_ready),
      .in_data    (desc_data),
      .out_valid  (head_valid),
      .out_ready  (head_take),
      .out_data   (head_desc),
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tile message
  assign head_take = head_valid && !running_q && announce_ready;

  fj_skid #(
      .WIDTH($bits(tile_cmd_t))
  ) u_tile_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_take),
      .in_ready (announce_ready),
      .in_data  (head_desc.cmd),
      .out_valid(tile_out_valid),
      .out_ready(tile_out_ready),
      .out_data (tile_out_data)
  );

  // Beat sequence
  assign involved = tile_q.rct || tile_q.ict ? {NumComponents{1'b1}} :
      NumComponents'(1) << component_q;
  assign fire = running_q && ((beat_ready | ~involved) == '1) &&
      reserved_q < ReservedW'(OutputDepth);
  assign beat_take = fire ? involved : '0;
  assign beat_first = first_q;
  assign beat_last = left_q == '0;
  assign beat_pair = !(beat_last && odd_q);

  assign last_component = component_q == tile_q.last_component;
  assign last_line = line_q == tile_q.height - 1'b1;
  assign tile_last = beat_last && last_component && last_line;
  assign next_component = last_component ? '0 : component_q + 1'b1;
  assign next_width = tile_q.width[component_slot(next_component)];

  always_ff @(posedge clk) begin
    if (head_take) begin
      tile_q <= head_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      component_q  <= '0;
      line_q       <= '0;
      left_q       <= '0;
      odd_q        <= 1'b0;
      first_q      <= 1'b0;
      tile_first_q <= 1'b0;
      tile_done_q  <= 1'b0;
    end else begin
      tile_done_q <= fire && tile_last;
      if (head_take) begin
        running_q    <= 1'b1;
        component_q  <= '0;
        line_q       <= '0;
        left_q       <= (head_desc.width[0] - 1'b1) >> 1;
        odd_q        <= head_desc.width[0][0];
        first_q      <= 1'b1;
        tile_first_q <= 1'b1;
      end else if (fire) begin
        tile_first_q <= 1'b0;
        if (beat_last) begin
          component_q <= next_component;
          left_q      <= (next_width - 1'b1) >> 1;
          odd_q       <= next_width[0];
          first_q     <= 1'b1;
          if (last_component) begin
            line_q <= line_q + 1'b1;
            if (last_line) running_q <= 1'b0;
          end
        end else begin
          left_q  <= left_q - 1'b1;
          first_q <= 1'b0;
        end
      end
    end
  end

  assign tile_done = tile_done_q;

  // Extraction register
  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid_q <= 1'b0;
    else stage_valid_q <= fire;
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      stage_samples_q <= beat_samples;
      stage_depth_q <= tile_q.cmd.cfg.depth;
      stage_filter_q <= tile_q.cmd.cfg.filter;
      stage_rct_q <= tile_q.rct;
      stage_ict_q <= tile_q.ict;
      stage_side_q <= '{
          component: component_q,
          line_first: first_q,
          line_last: beat_last,
          tile_last: tile_last,
          second_valid: beat_pair,
          tile_first: tile_first_q
      };
    end
  end

  fj_ingest_transform #(
      .SIDE_W($bits(side_t))
  ) u_transform (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stage_valid_q),
      .in_depth    (stage_depth_q),
      .in_filter   (stage_filter_q),
      .in_rct      (stage_rct_q),
      .in_ict      (stage_ict_q),
      .in_component(stage_side_q.component),
      .in_samples  (stage_samples_q),
      .in_side     (stage_side_q),
      .out_valid   (result_valid),
      .out_samples (result_samples),
      .out_side    (result_side)
  );

  // Output queue, with room reserved at the beat's issue, so its ready is
  // left open. The bound checker asserts that it is never pushed while full.
  assign result_beat = '{
          beat: '{
              sample : result_samples,
              second_valid: result_side.second_valid,
              component: result_side.component,
              line_first: result_side.line_first,
              line_last: result_side.line_last,
              tile_last: result_side.tile_last
          },
          tile_first: result_side.tile_first
      };

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH     ($bits(queued_beat_t)),
      .DEPTH     (OutputDepth),
      .OUTPUT_REG(1'b1)
  ) u_output_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (result_valid),
      .in_ready   (),
      .in_data    (result_beat),
      .out_valid  (queue_valid),
      .out_ready  (queue_take),
      .out_data   (queue_head),
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A tile's first beat is held until its message has been taken
  assign held             = queue_valid && queue_head.tile_first && announced_q == '0;
  assign sample_out_valid = queue_valid && !held;
  assign queue_take       = sample_out_ready && !held;
  assign sample_fire      = sample_out_valid && sample_out_ready;
  assign tile_out_fire    = tile_out_valid && tile_out_ready;

  // The beat flags are forced low while the queue is empty, because its head
  // register is not reset and the flags are read as control.
  always_comb begin
    sample_out_data              = queue_head.beat;
    sample_out_data.second_valid = queue_valid && queue_head.beat.second_valid;
    sample_out_data.line_last    = queue_valid && queue_head.beat.line_last;
    sample_out_data.tile_last    = queue_valid && queue_head.beat.tile_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q  <= '0;
      announced_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReservedW'(fire) - ReservedW'(sample_fire);
      if (tile_out_fire && !(sample_fire && queue_head.tile_first)) begin
        announced_q <= announced_q + 1'b1;
      end else if (!tile_out_fire && sample_fire && queue_head.tile_first) begin
        announced_q <= announced_q - 1'b1;
      end
    end
  end

endmodule
