// Checker of the paged coder buffer: page ownership against a shadow map
module fj_mq_buffer_chk
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned BUFFER_PAGES = NumPages,
    localparam int unsigned PageIndexW = $clog2(BUFFER_PAGES),
    localparam int unsigned FreeCountW = $clog2(BUFFER_PAGES + 1),
    localparam int unsigned PassWordCountW = $clog2(BUFFER_PAGES * WordsPerPage + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_start,
    input logic                      seal,
    input logic                      drain_page_done,
    input logic [    PageIndexW-1:0] drain_page_q,
    input logic [    FreeCountW-1:0] drain_pages_q,
    input logic                      page_wait,
    input logic [    NumEngines-1:0] engine_ready,
    input logic                      write_now,
    input logic                      need_page,
    input logic [         PassW-1:0] entry_pass,
    input logic                      drop_now,
    input logic [         PassW-1:0] victim,
    input logic [PassWordCountW-1:0] victim_words,
    input logic [    PageIndexW-1:0] free_head_q,
    input logic [    FreeCountW-1:0] free_count_q,
    input logic [    PageIndexW-1:0] head_q         [MaxPasses],
    input logic [    PageIndexW-1:0] tail_q         [MaxPasses],
    input logic [PassWordCountW-1:0] words_q        [MaxPasses],
    input logic                      drain_read,
    input logic [     MaxPasses-1:0] in_job,
    input logic [     MaxPasses-1:0] dropped_q
);

  localparam logic [PassW-1:0] Free = '1;
  localparam logic [PassW-1:0] Sealed = '1 - 1'b1;

  // Shadow owner of every page: a pass of the job being coded, the sealed job
  // or the free list
  logic [PassW-1:0] owner_q[BUFFER_PAGES];
  logic [FreeCountW:0] free_pages;
  logic [FreeCountW:0] sealed_pages;
  logic [FreeCountW:0] victim_owned;

  always_comb begin
    free_pages   = '0;
    sealed_pages = '0;
    victim_owned = '0;
    for (int page = 0; page < BUFFER_PAGES; page++) begin
      if (owner_q[page] == Free) free_pages++;
      if (owner_q[page] == Sealed) sealed_pages++;
      if (owner_q[page] == victim) victim_owned++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int page = 0; page < BUFFER_PAGES; page++) owner_q[page] <= Free;
    end else begin
      if (write_now && need_page) owner_q[free_head_q] <= entry_pass;
      if (drop_now) begin
        for (int page = 0; page < BUFFER_PAGES; page++) begin
          if (owner_q[page] == victim) owner_q[page] <= Free;
        end
      end
      if (seal) begin
        for (int page = 0; page < BUFFER_PAGES; page++) begin
          if (owner_q[page] != Free) owner_q[page] <= Sealed;
        end
      end
      if (drain_page_done) owner_q[drain_page_q] <= Free;
    end
  end

  // The job being coded owns no page when it starts, and the drain returns
  // only pages of the sealed job
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start |-> (FreeCountW + 1)'(free_count_q) + sealed_pages == (FreeCountW + 1)'(BUFFER_PAGES))
  else $error("%m: a job starts while pages are still owned by passes");

  a_return_sealed :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_page_done |-> owner_q[drain_page_q] == Sealed)
  else $error("%m: drain returned a page the sealed job does not own");

  a_sealed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FreeCountW + 1)'(drain_pages_q) == sealed_pages)
  else $error("%m: sealed page count %0d but %0d pages sealed", drain_pages_q, sealed_pages);

  // A pass is dropped only when no page can come back
  a_drop_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |-> sealed_pages == '0)
  else $error("%m: pass dropped while the drain still holds pages");

  a_wait_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_wait |-> free_count_q == '0 && sealed_pages != '0)
  else $error("%m: page wait with a free page or nothing to drain");

  a_engine_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_ready))
  else $error("%m: two engines popped at once");

  // A page taken from the free list is free and owned by nobody
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now && need_page |-> owner_q[free_head_q] == Free && free_count_q != '0)
  else $error("%m: page allocated while owned");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FreeCountW + 1)'(free_count_q) == free_pages)
  else $error("%m: free count %0d but %0d pages free", free_count_q, free_pages);

  a_free_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count_q != '0 |-> owner_q[free_head_q] == Free)
  else $error("%m: free list head is owned");

  // A dropped pass returns exactly its own pages
  a_drop_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_now |-> free_count_q == '0 && victim_owned ==
      (FreeCountW + 1)'(victim_words[PassWordCountW-1:PageWordW]) +
      (FreeCountW + 1)'(victim_words[PageWordW-1:0] != '0))
  else $error("%m: dropped pass owns a different page count");

  a_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_now && victim_words != '0 |-> owner_q[head_q[victim]] == victim &&
      owner_q[tail_q[victim]] == victim)
  else $error("%m: dropped page list not owned by its pass");

  a_write_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now && !need_page |-> owner_q[tail_q[entry_pass]] == entry_pass &&
      words_q[entry_pass] != '0)
  else $error("%m: word written into a page the pass does not own");

  // The kept passes of a job are always a prefix of its passes
  logic [MaxPasses-1:0] kept;

  assign kept = in_job & ~dropped_q;

  a_kept_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      ((kept + 1'b1) & kept) == '0 && (dropped_q & ~in_job) == '0)
  else $error("%m: kept passes are not a prefix of the job's passes");

  a_port_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_now && drain_read))
  else $error("%m: write and drain read in one cycle");

endmodule
