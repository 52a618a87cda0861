// Checks of the packet order and the precinct-band grids
module fj_t2_order_chk
  import fj_pkg::*;
  import fj_t2_pkg::*;
#(
    localparam int unsigned StreamW = $clog2(NumComponents * (MaxLevels + 1))
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            setup_done,
    input logic              [        7:0] part_count,
    input logic                            request_valid,
    input logic                            request_ready,
    input precinct_request_t               request,
    input logic              [StreamW-1:0] stream,
    input logic                            finished,
    input logic                            grid_valid,
    input logic                            grid_ready,
    input precinct_grid_t                  grid
);

  logic counted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) counted_q <= 1'b0;
    else if (setup_done) counted_q <= 1'b1;
  end

  assert property (@(posedge clk) !rst_n |-> !request_valid && !grid_valid)
  else $error("fj_t2_order: valid high during reset");

  assert property (@(posedge clk) disable iff (!rst_n)
                   request_valid && !request_ready |=> request_valid && $stable(
      request
  ))
  else $error("fj_t2_order: request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   grid_valid && !grid_ready |=> grid_valid && $stable(
      grid
  ))
  else $error("fj_t2_cell: grid changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) finished |-> !request_valid)
  else $error("fj_t2_order: request after the tile's last packet");

  // The resolution and component carried with a stream name its grid entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_valid |-> int'(stream) ==
                   int'(request.resolution) * NumComponents + int'(request.component))
  else
    $error(
        "fj_t2_order: stream %0d sent as resolution %0d, component %0d",
        stream,
        request.resolution,
        request.component
    );

  // Every tile has one to six tile-parts (layers, resolutions or components)
  assert property (@(posedge clk) disable iff (!rst_n)
                   counted_q && !setup_done |-> part_count >= 8'd1 && part_count <= 8'(MaxLevels + 1))
  else $error("fj_t2_order: %0d tile-parts", part_count);

  // A band has blocks in both directions or in neither
  for (genvar b = 0; b < NumBands; b++) begin : g_band
    assert property (@(posedge clk) disable iff (!rst_n)
                     grid_valid |-> (grid.bands[b].columns == '0) == (grid.bands[b].rows == '0))
    else
      $error(
          "fj_t2_cell: band %0d with %0d columns and %0d rows",
          b,
          grid.bands[b].columns,
          grid.bands[b].rows
      );
  end

endmodule
