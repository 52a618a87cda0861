// Keep store. The kept pass counts of fj_rate arrive in frame order and are
// packed eight to a word into one of two tile buffers, which alternate tile by
// tile, so fj_rate can run a tile ahead of packet building. A buffer is full at
// its tile's last block and free again once both paths have finished the tile. The
// header and body paths share the read port, the header path first. A buffer
// also notes whether any of its kept counts came with the error flag.
module fj_t2_keep
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // kept counts in
    input  logic                    keep_valid,
    output logic                    keep_ready,
    // The frame and tile of a kept count follow from the order of arrival
    // verilator lint_off UNUSEDSIGNAL
    input  block_keep_t             keep_data,
    // verilator lint_on UNUSEDSIGNAL
    // buffer state
    output logic        [      1:0] buffer_full,
    output logic        [      1:0] buffer_error,
    input  logic        [      1:0] buffer_release,
    // lookups, data in the cycle after the grant
    input  logic        [      1:0] read_request,
    input  logic        [      1:0] read_buffer,
    input  block_t      [      1:0] read_block,
    output logic        [      1:0] read_grant,
    output logic        [PassW-1:0] read_kept
);

  logic                            fill_select_q;
  logic [          1:0]            full_q;
  logic [          1:0]            error_q;
  logic [KeepLanes-1:0][PassW-1:0] lanes_q;
  logic [KeepLanes-1:0][PassW-1:0] lanes_next;
  logic                            accept;
  logic [KeepLaneW-1:0]            lane;
  logic                            write_en;
  logic [KeepAddrW-1:0]            write_addr;
  logic                            read_en;
  logic                            read_port;
  logic [KeepAddrW-1:0]            read_addr;
  logic [KeepLaneW-1:0]            read_lane_q;
  logic [KeepLanes-1:0][PassW-1:0] read_word;

  // Intake
  assign keep_ready = rst_n && !full_q[fill_select_q];
  assign accept = keep_valid && keep_ready;
  assign lane = keep_data.block_index[KeepLaneW-1:0];

  always_comb begin
    lanes_next = lanes_q;
    lanes_next[lane] = keep_data.kept;
  end

  assign write_en   = accept && (lane == KeepLaneW'(KeepLanes - 1) || keep_data.tile_last);
  assign write_addr = {fill_select_q, keep_data.block_index[TileBlockW-1:KeepLaneW]};

  always_ff @(posedge clk) begin
    if (accept) lanes_q <= lanes_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_select_q <= 1'b0;
      full_q        <= '0;
      error_q       <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (buffer_release[b]) begin
          full_q[b]  <= 1'b0;
          error_q[b] <= 1'b0;
        end
      end
      if (accept && keep_data.error) error_q[fill_select_q] <= 1'b1;
      if (accept && keep_data.tile_last) begin
        full_q[fill_select_q] <= 1'b1;
        fill_select_q         <= !fill_select_q;
      end
    end
  end

  assign buffer_full = full_q;
  assign buffer_error = error_q;

  // Lookups
  assign read_port = !read_request[0];
  assign read_en = read_request != '0;
  assign read_grant = read_request[0] ? 2'b01 : {read_request[1], 1'b0};
  assign read_addr = {read_buffer[read_port], read_block[read_port][TileBlockW-1:KeepLaneW]};

  always_ff @(posedge clk) begin
    if (read_en) read_lane_q <= read_block[read_port][KeepLaneW-1:0];
  end

  fj_ram_1r1w #(
      .DEPTH(KeepWords),
      .WIDTH(KeepWordW)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_word),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(lanes_next)
  );

  assign read_kept = read_word[read_lane_q];

endmodule
