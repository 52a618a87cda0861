// Request stage of one AXI address channel. It holds one client burst and
// sends it on as one piece, or as two pieces with the same ID when the burst
// crosses a 4 KiB boundary. It also keeps the count of outstanding pieces and
// the per-ID split record that the response side reads.
module fj_mem_issue
  import fj_pkg::*;
#(
    parameter int unsigned NUM_IDS = 64,
    parameter int unsigned MAX_OUTSTANDING = 32,
    parameter int unsigned SPLIT_DEPTH = 2,
    localparam int unsigned BeatAddrW = AxiAddrW - $clog2(BeatBytes),
    localparam int unsigned IdSpace = 1 << AxiIdW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [   AxiIdW-1:0] in_id,
    input  logic [BeatAddrW-1:0] in_addr,
    input  logic [  MemLenW-1:0] in_len,
    output logic                 out_valid,
    input  logic                 out_ready,
    output logic [   AxiIdW-1:0] out_id,
    output logic [BeatAddrW-1:0] out_addr,
    output logic [  MemLenW-1:0] out_len,
    input  logic                 done_valid,
    input  logic [   AxiIdW-1:0] done_id,
    output logic [  IdSpace-1:0] hidden
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeatW = $clog2(PageBytes / BeatBytes);
  localparam int unsigned CountW = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned PageW = BeatAddrW - PageBeatW;
  localparam int unsigned PageLowW = PageW / 2;

  logic                 req_valid_q;
  logic [   AxiIdW-1:0] req_id_q;
  logic [BeatAddrW-1:0] req_addr_q;
  logic [  MemLenW-1:0] req_len_q;
  logic                 req_split_q;
  logic [ PageLowW-1:0] next_page_low_q;
  logic                 page_low_wraps_q;
  logic [  MemLenW-1:0] in_low_beat;
  logic [    MemLenW:0] in_low_end;
  logic                 in_crosses;
  logic [   CountW-1:0] outstanding_q;
  logic                 at_limit;
  logic [  NUM_IDS-1:0] split_full;
  logic [  IdSpace-1:0] split_full_any;
  logic [  NUM_IDS-1:0] hidden_track;
  logic                 issue;
  logic                 load;

  // 4 KiB crossing
  // A burst of at most 16 beats crosses only when the beat index within the
  // page has all its upper bits set and the low nibble plus the length
  // carries, so a 4-bit add replaces the full page compare.
  assign in_low_beat = in_addr[MemLenW-1:0];
  assign in_low_end = {1'b0, in_low_beat} + {1'b0, in_len};
  assign in_crosses = &in_addr[PageBeatW-1:MemLenW] && in_low_end[MemLenW];

  // Issue
  assign split_full_any = IdSpace'(split_full);
  assign at_limit = outstanding_q >= CountW'(MAX_OUTSTANDING);
  assign issue = req_valid_q && out_ready && !at_limit && !(req_split_q && split_full_any[req_id_q]);
  assign load = in_valid && in_ready;
  assign in_ready = !req_valid_q || (issue && !req_split_q);

  assign out_valid = issue;
  assign out_id = req_id_q;
  assign out_addr = req_addr_q;
  assign out_len = req_split_q ? ~req_addr_q[MemLenW-1:0] : req_len_q;

  // Request register
  // After the first piece of a split the register becomes the second piece,
  // which starts the next page and carries the remaining beats. The page
  // number's low half is incremented at load and the carry into the high
  // half applied at the split, so no stage holds the whole page increment.
  always_ff @(posedge clk) begin
    if (load) begin
      req_id_q         <= in_id;
      req_addr_q       <= in_addr;
      req_len_q        <= in_len;
      next_page_low_q  <= in_addr[PageBeatW+:PageLowW] + 1'b1;
      page_low_wraps_q <= &in_addr[PageBeatW+:PageLowW];
    end else if (issue && req_split_q) begin
      req_addr_q <= {
        req_addr_q[BeatAddrW-1:PageBeatW+PageLowW] + (PageW - PageLowW)'(page_low_wraps_q),
        next_page_low_q,
        PageBeatW'(0)
      };
      req_len_q <= req_addr_q[MemLenW-1:0] + req_len_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_split_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_split_q <= in_crosses;
    end else if (issue) begin
      req_valid_q <= req_split_q;
      req_split_q <= 1'b0;
    end
  end

  // Outstanding pieces
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue && !done_valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (done_valid && !issue) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  fj_mem_split_track #(
      .NUM_IDS        (NUM_IDS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .SPLIT_DEPTH    (SPLIT_DEPTH)
  ) u_split_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_valid(issue),
      .issue_id   (req_id_q),
      .issue_split(req_split_q),
      .done_valid (done_valid),
      .done_id    (done_id),
      .split_full (split_full),
      .hidden     (hidden_track)
  );

  assign hidden = IdSpace'(hidden_track);

endmodule
