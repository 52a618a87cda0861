// Node store check of the tag trees
module fj_t2_tagtree_chk
  import fj_t2_pkg::*;
#(
    parameter int unsigned NODE_WIDTH = 24
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  read_valid,
    input logic [ NodeAddrW-1:0] read_addr,
    input logic [NODE_WIDTH-1:0] node,
    input logic                  write_en,
    input logic [ NodeAddrW-1:0] write_addr,
    input logic [NODE_WIDTH-1:0] write_data
);

  // Last word written to each node. Like the store, the copy survives reset.
  logic [NODE_WIDTH-1:0] shadow  [NodeDepth];
  logic [ NodeDepth-1:0] written;

  initial written = '0;

  always @(posedge clk) begin
    if (rst_n && write_en) begin
      shadow[write_addr]  <= write_data;
      written[write_addr] <= 1'b1;
    end
  end

  // An op works on the newest word of its node, which may still be at the write port
  logic                  write_hit;
  logic [NODE_WIDTH-1:0] latest;

  assign write_hit = rst_n && write_en && write_addr == read_addr;
  assign latest = write_hit ? write_data : shadow[read_addr];

  a_node_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid && (write_hit || written[read_addr]) |-> node === latest)
  else $error("%m: node %0d holds %h, last written %h", read_addr, node, latest);

endmodule
