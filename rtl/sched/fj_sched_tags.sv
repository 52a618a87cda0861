// Block tag table of dispatch. A ready block takes the lowest free tag, which
// records its frame and tile and counts its jobs down as their done reports
// come in. The lowest free tag is found a cycle ahead, from the tags in use
// and the one being taken, because takes are at least two cycles apart. The
// tag's last done report closes the block and frees the tag.
module fj_sched_tags
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block becoming ready
    input  logic                      take,
    input  channel_t                  take_channel,
    input  context_t                  take_context,
    input  logic     [TileIndexW-1:0] take_tile,
    input  logic     [      JobW-1:0] take_jobs,
    output logic                      free,
    output logic                      free_next,
    output logic     [ BlockTagW-1:0] next,

    // Done report of a job
    input  logic                 done_valid,
    input  logic [BlockTagW-1:0] done_tag,
    input  logic                 done_error,
    output logic                 done_closes,

    // Block finished
    output logic        close_valid,
    output block_done_t close_block,

    // Tags in use, with their channel and jobs left
    output logic     [NumBlockTags-1:0]           in_use,
    output channel_t [NumBlockTags-1:0]           owner,
    output logic     [NumBlockTags-1:0][JobW-1:0] jobs_left
);

  logic        [NumBlockTags-1:0]                 valid_q;
  channel_t    [NumBlockTags-1:0]                 channel_q;
  context_t    [NumBlockTags-1:0]                 context_q;
  logic        [NumBlockTags-1:0][TileIndexW-1:0] tile_q;
  logic        [NumBlockTags-1:0][      JobW-1:0] left_q;
  logic        [NumBlockTags-1:0]                 error_q;
  logic        [NumBlockTags-1:0]                 busy;
  logic                                           found;
  logic        [   BlockTagW-1:0]                 lowest;
  logic                                           free_q;
  logic        [   BlockTagW-1:0]                 next_q;

  logic        [        JobW-1:0]                 done_left;
  channel_t                                       done_channel;
  context_t                                       done_context;
  logic        [  TileIndexW-1:0]                 done_tile;
  logic                                           done_tag_error;
  logic                                           close_valid_q;
  block_done_t                                    close_q;

  // Lowest free tag
  assign busy = valid_q | (take ? NumBlockTags'(1) << next_q : '0);

  always_comb begin
    found  = 1'b0;
    lowest = '0;
    for (int t = NumBlockTags - 1; t >= 0; t--) begin
      if (!busy[t]) begin
        found  = 1'b1;
        lowest = BlockTagW'(t);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= 1'b0;
      next_q <= '0;
    end else begin
      free_q <= found;
      next_q <= lowest;
    end
  end

  assign free      = free_q;
  assign free_next = found;
  assign next      = next_q;

  // Tag arrays are read through loops over their entries, because the tag
  // index can name more entries than there are tags
  always_comb begin
    done_left      = '0;
    done_channel   = '0;
    done_context   = '0;
    done_tile      = '0;
    done_tag_error = 1'b0;
    for (int t = 0; t < NumBlockTags; t++) begin
      if (done_tag == BlockTagW'(t)) begin
        done_left      = left_q[t];
        done_channel   = channel_q[t];
        done_context   = context_q[t];
        done_tile      = tile_q[t];
        done_tag_error = error_q[t];
      end
    end
  end

  assign done_closes = done_valid && done_left == JobW'(1);

  // Block close
  always_ff @(posedge clk) begin
    if (!rst_n) close_valid_q <= 1'b0;
    else close_valid_q <= done_closes;
  end

  always_ff @(posedge clk) begin
    if (done_closes) begin
      close_q.channel    <= done_channel;
      close_q.context_id <= done_context;
      close_q.tile_index <= done_tile;
      close_q.error      <= done_error || done_tag_error;
    end
  end

  assign close_valid = close_valid_q;
  assign close_block = close_q;

  // Take and count down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      left_q  <= '0;
      error_q <= '0;
    end else begin
      for (int t = 0; t < NumBlockTags; t++) begin
        if (done_valid && done_tag == BlockTagW'(t)) begin
          left_q[t] <= done_left - 1'b1;
          if (done_error) error_q[t] <= 1'b1;
          if (done_closes) valid_q[t] <= 1'b0;
        end
        if (take && next_q == BlockTagW'(t)) begin
          valid_q[t] <= 1'b1;
          left_q[t]  <= take_jobs;
          error_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumBlockTags; t++) begin
      if (take && next_q == BlockTagW'(t)) begin
        channel_q[t] <= take_channel;
        context_q[t] <= take_context;
        tile_q[t]    <= take_tile;
      end
    end
  end

  assign in_use    = valid_q;
  assign owner     = channel_q;
  assign jobs_left = left_q;

endmodule
