// Checker of the column stage: line lengths, line counts, the RAM ports and
// the overlap of a flush with the next tile
module fj_dwt_vert_chk
  import fj_pkg::*;
  import fj_dwt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         issue,
    input logic                         line_done,
    input logic        [WordIndexW-1:0] word_index,
    input logic        [           1:0] fill,
    input logic                         word_line_first,
    // The checks read only the widths and line counts of the descriptors
    /* verilator lint_off UNUSEDSIGNAL */
    input comp_geom_t                   geom,
    input logic                         tile_end_taken,
    input logic        [ComponentW-1:0] comp,
    input level_desc_t                  desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [LineCountW-1:0] line_count     [2 ** ComponentW],
    input logic        [           1:0] temporal_read,
    input logic        [           1:0] temporal_write,
    input logic        [           1:0] data_read,
    input logic        [           1:0] data_write,
    input logic                         write53,
    input logic                         write97,
    input logic                         desc_valid,
    input logic                         flush_issue,
    input logic                         flush_bank,
    input logic                         data_bank,
    input logic                         flush_active,
    input logic                         data_emit,
    input logic                         issue_phase,
    input logic                         issue_bank,
    input logic                         issue_any
);

  // Beats per line equal the line width
  a_line_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && line_done |-> word_index == geom.last_word &&
                   fill == geom.last_word_fill)
  else $error("%m: line ends at word %0d fill %0d, width %0d", word_index, fill, geom.width);

  a_line_not_short :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && !line_done |-> word_index < geom.last_word && fill == 2'd3)
  else $error("%m: line runs past width %0d", geom.width);

  a_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> word_line_first == (word_index == '0))
  else $error("%m: line_first off the line's first word");

  // Lines of each component by the tile end, counting the word that ends it
  logic counts_match;
  always_comb begin
    counts_match = 1'b1;
    for (int c = 0; c < NumComponents; c++) begin
      automatic
      logic [LineCountW-1:0]
      count = line_count[c] + LineCountW'(issue && line_done && comp == ComponentW'(c));
      automatic
      logic [LineCountW-1:0]
      expected = desc.comp[c].width == '0 ? '0 : desc.comp[c].height;
      if (count != expected) counts_match = 1'b0;
    end
  end

  // Every component got its lines by the tile end
  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n) tile_end_taken |-> counts_match)
  else $error("%m: tile ended with lines missing or extra");

  // Single-port buffers see a read or a write, never both
  a_temporal_port :
  assert property (@(posedge clk) disable iff (!rst_n) (temporal_read & temporal_write) == '0)
  else $error("%m: temporal buffer read and write in one cycle");

  a_data_port :
  assert property (@(posedge clk) disable iff (!rst_n) (data_read & data_write) == '0)
  else $error("%m: data buffer read and write in one cycle");

  // Each bank keeps its own cycle parity, and a flush shares no cycle and no
  // bank with the next tile's words, which emit nothing while it runs
  a_bank_parity :
  assert property (@(posedge clk) disable iff (!rst_n) issue_any |-> issue_bank == issue_phase)
  else $error("%m: word of bank %0d decided on the other parity", issue_bank);

  a_one_context :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && flush_issue))
  else $error("%m: flush and data words started in one cycle");

  a_overlap_bank :
  assert property (@(posedge clk) disable iff (!rst_n) issue && flush_active |-> data_bank != flush_bank)
  else $error("%m: data word on the bank of the running flush");

  a_overlap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active |-> !data_emit)
  else $error("%m: data word emitted while a flush runs");

  a_one_filter_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !(write53 && write97))
  else $error("%m: 5/3 and 9/7 words write back in one cycle");

  a_desc_present :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> desc_valid)
  else $error("%m: word started with no tile descriptor");

endmodule
