// Exact header bits of a block at every point of its hull. Passes go into
// their layer's packet by the record's layer counts, and the bits of a point
// are those of the packets closed before it plus those of the open packet as
// it stands. The packet state is the only loop, and the bits are formed a
// stage later from registered state.
module fj_rate_exact
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass entries of the block, and its end
    input logic                            pass_take,
    input logic          [PassLengthW-1:0] pass_length,
    input logic          [     PlaneW-1:0] zero_planes,
    input logic          [      TreeW-1:0] band_levels,
    input layer_passes_t                   layer_passes,
    input logic          [     LayerW-1:0] layers_m1,
    input logic                            block_done,

    // Bits of the point after pass index
    output logic               point_valid,
    output logic [  PassW-1:0] point_index,
    output logic [HeaderW-1:0] point_bits,
    output logic               busy
);

  logic               exact_valid_q;
  logic [  PassW-1:0] exact_index_q;
  logic [ LayerW-1:0] pass_layer;
  logic [        4:0] pass_bits;
  logic [ LayerW-1:0] layer_q;
  logic [        4:0] bits_q;
  logic [HeaderW-1:0] base_q;
  logic [  PassW-1:0] pass_index_q;

  logic               packet_valid_q;
  logic               packet_new;
  logic [ LayerW-1:0] packet_layer_q;
  logic [  PassW-1:0] packet_passes_q;
  logic [        4:0] packet_longest_q;
  logic [        4:0] packet_lblock_q;
  logic               open_valid_q;
  logic               open_first_q;
  logic               open_closes_q;
  logic [  PassW-1:0] open_index_q;
  logic [HeaderW-1:0] open_base_q;
  logic [  PassW-1:0] closed_passes_q;
  logic [        4:0] closed_longest_q;
  logic [        4:0] closed_lblock_q;

  logic               bits_valid_q;
  logic               bits_first_q;
  logic [  PassW-1:0] bits_index_q;
  logic [HeaderW-1:0] bits_base_q;
  logic [HeaderW-1:0] open_bits_q;
  logic [HeaderW-1:0] close_bits_q;

  logic [HeaderW-1:0] closed_sum;
  logic [HeaderW-1:0] closed_q;
  logic               point_valid_q;
  logic [  PassW-1:0] point_index_q;
  logic [HeaderW-1:0] point_bits_q;

  // Layer of the pass: the first layer before the last whose count is above
  // the pass index
  always_comb begin
    pass_layer = LayerW'(layers_m1);
    for (int l = MaxLayers - 2; l >= 0; l--) begin
      if (LayerW'(l) < layers_m1 && exact_index_q < layer_passes[l]) pass_layer = LayerW'(l);
    end
    pass_bits = '0;
    for (int unsigned k = 0; k < PassLengthW; k++) begin
      if (pass_length[k]) pass_bits = 5'(k + 1);
    end
  end

  // Stage 1: the pass's layer and bit length
  always_ff @(posedge clk) begin
    if (!rst_n) exact_valid_q <= 1'b0;
    else exact_valid_q <= pass_take;
    if (pass_take) begin
      layer_q      <= pass_layer;
      bits_q       <= pass_bits;
      base_q       <= HeaderW'(zero_planes) + HeaderW'(band_levels);
      pass_index_q <= exact_index_q;
    end
  end

  // Stage 2: the open packet, and the one the pass closes
  assign packet_new = !packet_valid_q || layer_q != packet_layer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || block_done) begin
      exact_index_q  <= '0;
      packet_valid_q <= 1'b0;
    end else begin
      if (pass_take) exact_index_q <= exact_index_q + 1'b1;
      if (exact_valid_q) packet_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (exact_valid_q) begin
      if (packet_new) begin
        packet_layer_q   <= layer_q;
        packet_passes_q  <= PassW'(1);
        packet_longest_q <= bits_q;
        if (!packet_valid_q) packet_lblock_q <= 5'd3;
        else if (packet_longest_q > packet_lblock_q) packet_lblock_q <= packet_longest_q;
      end else begin
        packet_passes_q <= packet_passes_q + 1'b1;
        if (bits_q > packet_longest_q) packet_longest_q <= bits_q;
      end
      open_first_q     <= !packet_valid_q;
      open_closes_q    <= packet_valid_q && packet_new;
      open_index_q     <= pass_index_q;
      open_base_q      <= base_q;
      closed_passes_q  <= packet_passes_q;
      closed_longest_q <= packet_longest_q;
      closed_lblock_q  <= packet_lblock_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_valid_q <= 1'b0;
    else open_valid_q <= exact_valid_q;
  end

  // Stage 3: bits of the open packet and of the closed one
  always_ff @(posedge clk) begin
    if (!rst_n) bits_valid_q <= 1'b0;
    else bits_valid_q <= open_valid_q;
    if (open_valid_q) begin
      bits_first_q <= open_first_q;
      bits_index_q <= open_index_q;
      bits_base_q <= open_base_q;
      open_bits_q <= packet_bits(packet_passes_q, packet_longest_q, packet_lblock_q);
      close_bits_q <= open_closes_q ? packet_bits(
          closed_passes_q, closed_longest_q, closed_lblock_q
      ) : '0;
    end
  end

  // Stage 4: the closed packets so far, then the point's bits, which count
  // the zero bit planes and tag-tree levels from the block's first pass on
  assign closed_sum = (bits_first_q ? bits_base_q : closed_q) + close_bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) point_valid_q <= 1'b0;
    else point_valid_q <= bits_valid_q;
    if (bits_valid_q) begin
      closed_q      <= closed_sum;
      point_bits_q  <= closed_sum + open_bits_q;
      point_index_q <= bits_index_q;
    end
  end

  assign point_valid = point_valid_q;
  assign point_index = point_index_q;
  assign point_bits  = point_bits_q;
  assign busy        = exact_valid_q || open_valid_q || bits_valid_q || point_valid_q;

endmodule
