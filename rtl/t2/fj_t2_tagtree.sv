// Inclusion and zero bit-plane tag trees (Annex B.10.2) of one packet, in one
// node store. Setup lays out the levels of each band's trees. A scan op writes
// a leaf's two values and folds them into its ancestors by a minimum; a node
// is first touched by the leaf at its top-left corner, which sets it. A code op
// walks one node per cycle from the root and returns the bits that node adds.
// A node's state from earlier layers follows from its values and the last
// layer in which the precinct sent passes, so it is set on the node's first
// visit in each packet instead of being kept between packets.
module fj_t2_tagtree
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // band layout
    input  logic                               setup_start,
    input  logic [  NumBands-1:0][ColumnW-1:0] setup_columns,
    input  logic [  NumBands-1:0][   RowW-1:0] setup_rows,
    output logic                               setup_done,
    output logic [  NumBands-1:0][        3:0] band_levels,
    // node ops
    input  logic                               op_valid,
    input  logic                               op_scan,
    input  logic                               op_zero_tree,
    input  logic                               op_walk_first,
    input  logic [           1:0]              op_band,
    input  logic [TreeLevelW-1:0]              op_level,
    input  logic [   ColumnW-1:0]              op_x,
    input  logic [      RowW-1:0]              op_y,
    input  logic [InclusionW-1:0]              op_inclusion,
    input  logic [    PlaneW-1:0]              op_zero_planes,
    input  logic [      PlaneW:0]              op_threshold,
    input  logic [    LayerW-1:0]              op_layer,
    input  logic [InclusionW-1:0]              op_sent_through,
    // bits of a code op, in the cycle after it
    output logic                               bits_valid,
    output logic [ BitCountW-1:0]              bits_count,
    output logic                               bits_value
);

  // Node word: both trees' values and per-tree state of this packet
  typedef struct packed {
    logic                  inclusion_visited;
    logic [InclusionW-1:0] inclusion_value;
    logic [InclusionW-1:0] inclusion_low;
    logic                  inclusion_known;
    logic                  zero_visited;
    logic [PlaneW-1:0]     zero_value;
    logic [PlaneW:0]       zero_low;
    logic                  zero_known;
  } node_t;

  localparam int unsigned NodeW = $bits(node_t);

  // Layout
  logic                                                setup_busy_q;
  logic [          1:0]                                setup_band_q;
  logic [ TreeLevelW:0]                                setup_level_q;
  logic [  ColumnW-1:0]                                setup_width_q;
  logic [     RowW-1:0]                                setup_height_q;
  logic [NodeAddrW-1:0]                                setup_base_q;
  logic [ NumBands-1:0][TreeLevels-1:0][NodeAddrW-1:0] level_base_q;
  logic [ NumBands-1:0][TreeLevels-1:0][  ColumnW-1:0] level_width_q;
  logic [ NumBands-1:0][           3:0]                levels_q;
  logic [ NumBands-1:0][   ColumnW-1:0]                columns_q;
  logic [ NumBands-1:0][      RowW-1:0]                rows_q;
  logic                                                setup_band_empty;
  logic                                                setup_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_busy_q <= 1'b0;
      setup_done   <= 1'b0;
    end else begin
      setup_done <= 1'b0;
      if (setup_start) begin
        setup_busy_q <= 1'b1;
      end else if (setup_busy_q && (setup_band_empty || setup_top) &&
                   setup_band_q == 2'(NumBands - 1)) begin
        setup_busy_q <= 1'b0;
        setup_done   <= 1'b1;
      end
    end
  end

  assign setup_band_empty = setup_width_q == '0 || setup_height_q == '0;
  assign setup_top = setup_width_q == ColumnW'(1) && setup_height_q == RowW'(1);

  always_ff @(posedge clk) begin
    if (setup_start) begin
      columns_q      <= setup_columns;
      rows_q         <= setup_rows;
      setup_band_q   <= '0;
      setup_level_q  <= '0;
      setup_width_q  <= setup_columns[0];
      setup_height_q <= setup_rows[0];
      setup_base_q   <= '0;
    end else if (setup_busy_q) begin
      if (!setup_band_empty) begin
        level_base_q[band_index(setup_band_q)][setup_level_q[TreeLevelW-1:0]] <= setup_base_q;
        level_width_q[band_index(setup_band_q)][setup_level_q[TreeLevelW-1:0]] <= setup_width_q;
        setup_base_q <= setup_base_q + NodeAddrW'(setup_width_q * setup_height_q);
      end
      if (setup_band_empty || setup_top) begin
        levels_q[band_index(setup_band_q)] <= setup_band_empty ? '0 : 4'(setup_level_q + 1'b1);
        if (setup_band_q != 2'(NumBands - 1)) begin
          setup_band_q   <= setup_band_q + 1'b1;
          setup_level_q  <= '0;
          setup_width_q  <= columns_q[band_index(setup_band_q+1'b1)];
          setup_height_q <= rows_q[band_index(setup_band_q+1'b1)];
        end
      end else begin
        setup_level_q  <= setup_level_q + 1'b1;
        setup_width_q  <= ColumnW'((setup_width_q + 1'b1) >> 1);
        setup_height_q <= RowW'((setup_height_q + 1'b1) >> 1);
      end
    end
  end

  assign band_levels = levels_q;

  // Stage 0: node address and read
  logic [  ColumnW-1:0] node_x;
  logic [     RowW-1:0] node_y;
  logic [NodeAddrW-1:0] node_addr;
  logic                 first_touch;
  logic [  ColumnW-1:0] level_mask;

  assign node_x = op_x >> op_level;
  assign node_y = op_y >> op_level;
  assign node_addr = level_base_q[band_index(
      op_band
  )][op_level] + NodeAddrW'(node_y * level_width_q[band_index(
      op_band
  )][op_level]) + NodeAddrW'(node_x);
  assign level_mask = ColumnW'((ColumnW'(1) << op_level) - 1'b1);
  assign first_touch = (op_x & level_mask) == '0 && (RowW'(op_y) & RowW'(level_mask)) == '0;

  // Stage 1
  logic                   s1_valid_q;
  logic                   s1_scan_q;
  logic                   s1_zero_q;
  logic                   s1_walk_first_q;
  logic                   s1_first_touch_q;
  logic  [ NodeAddrW-1:0] s1_addr_q;
  logic  [InclusionW-1:0] s1_inclusion_q;
  logic  [    PlaneW-1:0] s1_zero_planes_q;
  logic  [      PlaneW:0] s1_threshold_q;
  logic  [    LayerW-1:0] s1_layer_q;
  logic  [InclusionW-1:0] s1_sent_q;
  logic                   s2_valid_q;
  logic  [ NodeAddrW-1:0] s2_addr_q;
  node_t                  s2_word_q;
  logic                   read_en;
  logic                   forward_q;
  logic                   forward_write_q;
  node_t                  written_word_q;
  node_t                  forward_word;
  node_t                  read_word;
  node_t                  node;
  node_t                  node_next;
  logic  [      PlaneW:0] low_q;
  logic  [      PlaneW:0] value;
  logic  [      PlaneW:0] low;
  logic                   known;
  logic  [      PlaneW:0] start;
  logic  [      PlaneW:0] target;
  logic  [      PlaneW:0] low_next;
  logic                   one;
  logic  [      PlaneW:0] zeros;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= op_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      s1_scan_q        <= op_scan;
      s1_zero_q        <= op_zero_tree;
      s1_walk_first_q  <= op_walk_first;
      s1_first_touch_q <= first_touch;
      s1_addr_q        <= node_addr;
      s1_inclusion_q   <= op_inclusion;
      s1_zero_planes_q <= op_zero_planes;
      s1_threshold_q   <= op_threshold;
      s1_layer_q       <= op_layer;
      s1_sent_q        <= op_sent_through;
    end
    // A node's new word reaches the store two cycles after its read. A read of
    // the node of an op in stage 1 or 2 takes that op's word instead, and the
    // one in stage 1 wins, because it is newer.
    forward_q       <= op_valid && s1_valid_q && node_addr == s1_addr_q;
    forward_write_q <= op_valid && s2_valid_q && node_addr == s2_addr_q;
    written_word_q  <= s2_word_q;
  end

  assign forward_word = forward_q ? s2_word_q : written_word_q;
  assign node = forward_q || forward_write_q ? forward_word : read_word;

  // A scan op that first touches a node sets it without reading it
  assign read_en = op_valid && !(op_scan && first_touch);

  // Node state on the first visit of the packet, then one step of the coder
  always_comb begin
    if (s1_zero_q) begin
      value = {1'b0, node.zero_value};
      if (node.zero_visited) begin
        low   = node.zero_low;
        known = node.zero_known;
      end else if (node.inclusion_value < {1'b0, s1_layer_q}) begin
        low   = value;
        known = 1'b1;
      end else begin
        low   = '0;
        known = 1'b0;
      end
    end else begin
      value = (PlaneW + 1)'(node.inclusion_value);
      if (node.inclusion_visited) begin
        low   = (PlaneW + 1)'(node.inclusion_low);
        known = node.inclusion_known;
      end else begin
        low   = node.inclusion_value < s1_sent_q ? value : (PlaneW + 1)'(s1_sent_q);
        known = node.inclusion_value < s1_sent_q;
      end
    end

    start = (s1_walk_first_q || low > low_q) ? low : low_q;
    target = value < s1_threshold_q ? value : s1_threshold_q;
    zeros = '0;
    one = 1'b0;
    low_next = start;
    if (start < s1_threshold_q) begin
      if (target > start) begin
        zeros    = target - start;
        low_next = target;
      end
      one = low_next < s1_threshold_q && !known;
    end
  end

  always_comb begin
    node_next = node;
    if (s1_scan_q) begin
      node_next.inclusion_visited = 1'b0;
      node_next.zero_visited = 1'b0;
      if (s1_first_touch_q) begin
        node_next = '0;
        node_next.inclusion_value = s1_inclusion_q;
        node_next.zero_value = s1_zero_planes_q;
      end else begin
        if (s1_inclusion_q < node.inclusion_value) node_next.inclusion_value = s1_inclusion_q;
        if (s1_zero_planes_q < node.zero_value) node_next.zero_value = s1_zero_planes_q;
      end
    end else if (s1_zero_q) begin
      node_next.zero_visited = 1'b1;
      node_next.zero_low = low_next;
      node_next.zero_known = known || low_next < s1_threshold_q;
    end else begin
      node_next.inclusion_visited = 1'b1;
      node_next.inclusion_low = InclusionW'(low_next);
      node_next.inclusion_known = known || low_next < s1_threshold_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) low_q <= low_next;
  end

  // Stage 2: node write
  always_ff @(posedge clk) begin
    s2_addr_q <= s1_addr_q;
    s2_word_q <= node_next;
  end

  assign bits_valid = s1_valid_q && !s1_scan_q;
  assign bits_count = BitCountW'(zeros) + BitCountW'(one);
  assign bits_value = one;

  fj_ram_1r1w #(
      .DEPTH(NodeDepth),
      .WIDTH(NodeW)
  ) u_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (read_en),
      .read_addr (node_addr),
      .read_data (read_word),
      .write_en  (s2_valid_q),
      .write_addr(s2_addr_q),
      .write_data(s2_word_q)
  );

endmodule
