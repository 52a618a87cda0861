// Read data placement. Every tag in use has one burst outstanding, and its
// table entry holds the ring word for its next beat, so beats of different
// tags can arrive in any order. A beat is written one cycle after it arrives.
// The first error beat of a tile sends one poison report for its frame.
module fj_ingest_fill
  import fj_pkg::*;
  import fj_ingest_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           tag_alloc,
    input  logic       [      MemTagW-1:0] tag_alloc_index,
    input  tag_entry_t                     tag_alloc_entry,
    output logic                           tag_available,
    output logic       [      MemTagW-1:0] tag_index,
    input  logic                           r_valid,
    output logic                           r_ready,
    input  ring_word_t                     r_data,
    input  logic                           r_last,
    input  logic                           r_error,
    input  logic       [      MemTagW-1:0] r_tag,
    input  logic                           tile_start,
    input  logic       [     TileSeqW-1:0] tile_start_seq,
    output logic       [NumComponents-1:0] write_en,
    output logic       [    RingAddrW-1:0] write_addr,
    output ring_word_t                     write_data,
    output logic                           poison_valid,
    output frame_ref_t                     poison_data
);

  tag_entry_t                        table_q        [NumTags];
  logic       [         NumTags-1:0] free_q;
  logic                              ready_q;
  logic       [MaxTilesInFlight-1:0] poisoned_q;
  logic       [   NumComponents-1:0] write_en_q;
  logic       [       RingAddrW-1:0] write_addr_q;
  ring_word_t                        write_data_q;
  logic                              poison_valid_q;
  frame_ref_t                        poison_data_q;
  logic                              beat;
  tag_entry_t                        entry;

  // Always ready out of reset, because the write port is ours alone
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign r_ready = ready_q;
  assign beat    = r_valid && r_ready;
  assign entry   = table_q[r_tag];

  // Free tags, lowest first
  always_comb begin
    tag_index = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (free_q[t]) tag_index = MemTagW'(t);
    end
  end
  assign tag_available = free_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (tag_alloc && tag_alloc_index == MemTagW'(t)) free_q[t] <= 1'b0;
        else if (beat && r_last && r_tag == MemTagW'(t)) free_q[t] <= 1'b1;
      end
    end
  end

  // Tag table
  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTags; t++) begin
      if (tag_alloc && tag_alloc_index == MemTagW'(t)) table_q[t] <= tag_alloc_entry;
      else if (beat && r_tag == MemTagW'(t)) table_q[t].addr <= entry.addr + 1'b1;
    end
  end

  // Ring write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en_q <= '0;
    end else begin
      for (int c = 0; c < NumComponents; c++) begin
        write_en_q[c] <= beat && entry.component == ComponentW'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      write_addr_q <= entry.addr;
      write_data_q <= r_data;
    end
  end

  assign write_en   = write_en_q;
  assign write_addr = write_addr_q;
  assign write_data = write_data_q;

  // Poison, once per tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poisoned_q     <= '0;
      poison_valid_q <= 1'b0;
    end else begin
      poison_valid_q <= beat && r_error && !poisoned_q[entry.seq];
      for (int s = 0; s < MaxTilesInFlight; s++) begin
        if (beat && r_error && entry.seq == TileSeqW'(s)) poisoned_q[s] <= 1'b1;
        else if (tile_start && tile_start_seq == TileSeqW'(s)) poisoned_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat && r_error) poison_data_q <= entry.frame;
  end

  assign poison_valid = poison_valid_q;
  assign poison_data  = poison_data_q;

endmodule
