// Frame totals of the block walk: the header units of empty blocks, the
// precinct count and the tile-part count. Each is summed in short parts
// with registered carries, and is exact a few cycles after the last block.
module fj_rate_geometry_totals
  import fj_pkg::*;
  import fj_rate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame settings
    input logic                start,
    input logic   [LayerW-1:0] layers_m1,
    input order_e              order,
    input logic                tile_parts,

    // Steps of the walk
    input logic                  tile_start,
    input logic                  has_packets,
    input logic [ComponentW-1:0] component,
    input logic [    LevelW-1:0] resolution,
    input logic                  precinct_start,
    input logic                  emit,
    input logic [     TreeW-1:0] tree_depth,
    input logic                  first_of_precinct,

    // Totals
    output logic [     CostW-1:0] empty_units,
    output logic [          31:0] precinct_count,
    output logic [PartCountW-1:0] part_count
);

  localparam int unsigned LowW = 12;
  localparam int unsigned EmptyTopLsb = LowW + (CostW - LowW) / 2;
  localparam int unsigned PrecinctLowW = 11;
  localparam int unsigned PrecinctTopLsb = 22;
  localparam int unsigned PartLowW = 10;

  logic [  CostW-1:0] empty_q;
  logic [       31:0] precinct_q;
  logic               precinct_carry_q;
  logic               precinct_mid_carry_q;
  logic [HeaderW-1:0] block_units;
  logic [HeaderW-1:0] units_q;
  logic               units_valid_q;
  logic               empty_carry_q;
  logic               empty_mid_carry_q;

  // Header units of the block, if it stays empty
  assign block_units = HeaderW'(tree_depth) + (HeaderW'(layers_m1) << 1) +
      (first_of_precinct ? HeaderW'(UnitsPerByte) * (HeaderW'(layers_m1) + 1'b1) : '0);

  // The empty units of a block are added a cycle after it leaves, the low
  // part first, its carry into the middle part a cycle later and the middle
  // part's carry into the top part a cycle after that. Synthesis builds such
  // increments as ripple chains, so each part is kept short.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      units_valid_q <= 1'b0;
    end else begin
      units_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) units_q <= block_units;
  end

  // The precinct count is split the same way.
  always_ff @(posedge clk) begin
    if (start) begin
      empty_q              <= '0;
      precinct_q           <= '0;
      empty_carry_q        <= 1'b0;
      empty_mid_carry_q    <= 1'b0;
      precinct_carry_q     <= 1'b0;
      precinct_mid_carry_q <= 1'b0;
    end else begin
      {empty_carry_q, empty_q[LowW-1:0]} <= (LowW + 1)'(empty_q[LowW-1:0]) +
          (units_valid_q ? (LowW + 1)'(units_q) : '0);
      {empty_mid_carry_q, empty_q[EmptyTopLsb-1:LowW]} <= (EmptyTopLsb - LowW + 1)'(
          empty_q[EmptyTopLsb-1:LowW]) + (EmptyTopLsb - LowW + 1)'(empty_carry_q);
      empty_q[CostW-1:EmptyTopLsb] <= empty_q[CostW-1:EmptyTopLsb] +
          (CostW - EmptyTopLsb)'(empty_mid_carry_q);
      precinct_carry_q <= 1'b0;
      if (precinct_start) begin
        {precinct_carry_q, precinct_q[PrecinctLowW-1:0]} <= (PrecinctLowW + 1)'(precinct_q[PrecinctLowW-1:0]) + 1'b1;
      end
      {precinct_mid_carry_q, precinct_q[PrecinctTopLsb-1:PrecinctLowW]} <= (PrecinctTopLsb - PrecinctLowW + 1)'(
          precinct_q[PrecinctTopLsb-1:PrecinctLowW]) + (PrecinctTopLsb - PrecinctLowW + 1)'(precinct_carry_q);
      precinct_q[31:PrecinctTopLsb] <= precinct_q[31:PrecinctTopLsb] + (32 - PrecinctTopLsb)'(precinct_mid_carry_q);
    end
  end

  // Tile-parts. A tile has one for each value of the progression's first
  // index that has a packet in it (the layer in LRCP, the resolution in RLCP
  // and RPCL, the component in CPRL), or one in all with PCRL or without
  // TILE_PARTS. A resolution has packets when its rectangle is not empty.
  logic                     tile_seen_q;
  logic [    2**LevelW-1:0] resolution_seen_q;
  logic [2**ComponentW-1:0] component_seen_q;
  logic [              2:0] part_step;
  logic [              2:0] part_step_q;
  logic [   PartCountW-1:0] part_q;

  always_comb begin
    part_step = '0;
    if (has_packets) begin
      if (!tile_parts || order == ORDER_PCRL) begin
        part_step = 3'(!tile_seen_q);
      end else if (order == ORDER_LRCP) begin
        part_step = tile_seen_q ? '0 : 3'(layers_m1) + 1'b1;
      end else if (order == ORDER_CPRL) begin
        part_step = 3'(!component_seen_q[component]);
      end else begin
        part_step = 3'(!resolution_seen_q[resolution]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_start) begin
      tile_seen_q       <= 1'b0;
      resolution_seen_q <= '0;
      component_seen_q  <= '0;
    end else if (has_packets) begin
      tile_seen_q                   <= 1'b1;
      resolution_seen_q[resolution] <= 1'b1;
      component_seen_q[component]   <= 1'b1;
    end
  end

  // The count takes each step a cycle late, and the carry of its low part
  // a cycle after that
  logic part_carry_q;

  always_ff @(posedge clk) begin
    if (start) begin
      part_step_q  <= '0;
      part_q       <= '0;
      part_carry_q <= 1'b0;
    end else begin
      part_step_q <= part_step;
      {part_carry_q, part_q[PartLowW-1:0]} <= (PartLowW + 1)'(part_q[PartLowW-1:0]) + (PartLowW + 1)'(part_step_q);
      part_q[PartCountW-1:PartLowW] <= part_q[PartCountW-1:PartLowW] + (PartCountW - PartLowW)'(part_carry_q);
    end
  end

  assign empty_units    = empty_q;
  assign precinct_count = precinct_q;
  assign part_count     = part_q;

endmodule
