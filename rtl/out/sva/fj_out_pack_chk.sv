// Packer invariants: queues are pushed only with room, a beat never lands on
// the read pointer, and a burst stays inside 256 bytes and the ring
module fj_out_pack_chk
  import fj_pkg::*;
  import fj_out_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 item_valid,
    input item_t                item,
    input logic                 data_push,
    input logic                 data_ready,
    input logic                 burst_push,
    input logic                 burst_ready,
    input burst_t               burst,
    input logic                 drop_valid,
    input logic                 dropped,
    input logic   [OffsetW-1:0] here,
    input logic   [OffsetW-1:0] next,
    input logic   [OffsetW-1:0] size_less_beat,
    input logic   [OffsetW-1:0] read_pointer
);

  logic [OffsetW-1:0] ring_size;

  // Ring size, bits 3:0 dropped
  assign ring_size = item.size_less_beat + OffsetW'(BeatBytes);

  // The scheduler rejects a frame whose output ring is below two beats with
  // CONFIG. At a size of 0 the size less a beat wraps, and no beat would find
  // the ring full.
  a_ring_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item.kind == ITEM_BEGIN |-> ring_size >= OffsetW'(2 * BeatBytes))
  else $error("%m: frame begun on an output ring below two beats");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_ready)
  else $error("%m: data beat pushed into a full queue");

  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> burst_ready)
  else $error("%m: burst pushed into a full queue");

  a_bytes_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item.kind == ITEM_BYTES |-> item.count >= 1 && 32'(item.count) <= BeatBytes)
  else $error("%m: byte item with a count outside 1 to 16");

  a_beat_free :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> next != read_pointer)
  else $error("%m: beat written onto the read pointer");

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_push |-> here <= size_less_beat && here[LaneW-1:0] == '0)
  else $error("%m: beat outside the ring");

  a_burst_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_push && !burst.patch |-> 32'(burst.addr[7:LaneW]) + 32'(burst.len) < 16)
  else $error("%m: data burst crosses a 256-byte boundary");

  a_patch_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_push && burst.patch |-> burst.len == '0)
  else $error("%m: patch burst longer than one beat");

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !dropped)
  else $error("%m: second drop of one frame");

endmodule
