// Paged coder buffer of one coder. Words from the eight engines are written
// one per cycle into 64-byte pages taken from a linked free list, each pass
// owning its own linked page list. When a page is needed and none is free,
// the highest-numbered pass not yet dropped gives its pages back, whether it
// is still open or already terminated, one pass per cycle until a page is
// free. The dropped passes are therefore always the job's last ones, and the
// kept passes a prefix. A coded job is sealed: its page lists are copied for
// the drain, which reads the kept passes back in pass order and returns each
// page once read, while the next job already writes its own passes.
module fj_mq_buffer
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned BUFFER_PAGES = NumPages
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            job_start,
    input  logic          [      PassW-1:0] pass_count,
    input  logic          [ NumEngines-1:0] engine_valid,
    output logic          [ NumEngines-1:0] engine_ready,
    input  engine_entry_t [ NumEngines-1:0] engine_entry,
    output logic          [  MaxPasses-1:0] pass_done,
    output logic          [  MaxPasses-1:0] pass_kept,
    output logic          [  JobBytesW-1:0] kept_bytes,
    output logic                            dropped_any,
    output logic                            busy,
    input  logic                            seal,
    output logic          [  MaxPasses-1:0] sealed_kept,
    output logic          [PassLengthW-1:0] sealed_length[MaxPasses],
    input  logic                            drain_start,
    input  logic                            drain_credit,
    output logic                            read_valid,
    output logic          [      WordW-1:0] read_word,
    output logic          [            2:0] read_bytes,
    output logic                            read_last
);

  // Sizes of this buffer
  localparam int unsigned PageIndexW = $clog2(BUFFER_PAGES);
  localparam int unsigned FreeCountW = $clog2(BUFFER_PAGES + 1);
  localparam int unsigned BufferDepth = BUFFER_PAGES * WordsPerPage;
  localparam int unsigned WordAddrW = PageIndexW + PageWordW;
  localparam int unsigned PassWordCountW = $clog2(BufferDepth + 1);

  // Page lists
  logic [PageIndexW-1:0] next_page_q[BUFFER_PAGES];
  logic [PageIndexW-1:0] free_head_q;
  logic [FreeCountW-1:0] free_count_q;
  logic [PageIndexW-1:0] head_q[MaxPasses];
  logic [PageIndexW-1:0] tail_q[MaxPasses];
  logic [PassWordCountW-1:0] words_q[MaxPasses];
  logic [MaxPasses-1:0] done_q;
  logic [MaxPasses-1:0] dropped_q;
  logic [PassLengthW-1:0] length_q[MaxPasses];
  logic [JobBytesW-1:0] kept_bytes_q;
  logic dropped_any_q;
  logic [MaxPasses-1:0] in_job;

  always_comb begin
    for (int pass = 0; pass < MaxPasses; pass++) begin
      in_job[pass] = PassW'(pass) < pass_count;
    end
  end

  // Page lists of the sealed job, as the drain reads them
  logic [PageIndexW-1:0] drain_head_q[MaxPasses];
  logic [PassWordCountW-1:0] drain_words_q[MaxPasses];
  logic [PassLengthW-1:0] drain_length_q[MaxPasses];
  logic [MaxPasses-1:0] drain_kept_q;
  logic [FreeCountW-1:0] drain_pages_q;

  // Read views of the pass state, padded to the pass index range
  localparam int unsigned PassSlots = 1 << PassW;

  logic [PassSlots-1:0] dropped_view;
  logic [PassSlots-1:0] done_view;
  logic [PassSlots-1:0] drain_ok_view;
  logic [PassWordCountW-1:0] words_view[PassSlots];
  logic [PageIndexW-1:0] head_view[PassSlots];
  logic [PageIndexW-1:0] tail_view[PassSlots];
  logic [PassLengthW-1:0] length_view[PassSlots];
  logic [PageIndexW-1:0] next_page_view[1 << PageIndexW];

  logic [PassWordCountW-1:0] drain_words_view[PassSlots];
  logic [PageIndexW-1:0] drain_head_view[PassSlots];
  logic [PassLengthW-1:0] drain_length_view[PassSlots];

  assign dropped_view  = PassSlots'(dropped_q);
  assign done_view     = PassSlots'(done_q);
  assign drain_ok_view = PassSlots'(drain_kept_q);

  for (genvar page = 0; page < (1 << PageIndexW); page++) begin : g_page_view
    if (page < BUFFER_PAGES) begin : g_page
      assign next_page_view[page] = next_page_q[page];
    end else begin : g_pad
      assign next_page_view[page] = '0;
    end
  end

  for (genvar pass = 0; pass < PassSlots; pass++) begin : g_view
    if (pass < MaxPasses) begin : g_pass
      assign words_view[pass] = words_q[pass];
      assign head_view[pass] = head_q[pass];
      assign tail_view[pass] = tail_q[pass];
      assign length_view[pass] = length_q[pass];
      assign drain_words_view[pass] = drain_words_q[pass];
      assign drain_head_view[pass] = drain_head_q[pass];
      assign drain_length_view[pass] = drain_length_q[pass];
    end else begin : g_pad
      assign words_view[pass] = '0;
      assign head_view[pass] = '0;
      assign tail_view[pass] = '0;
      assign length_view[pass] = '0;
      assign drain_words_view[pass] = '0;
      assign drain_head_view[pass] = '0;
      assign drain_length_view[pass] = '0;
    end
  end

  // Current entry
  logic entry_valid_q;
  engine_entry_t entry_q;
  logic [EngineW-1:0] entry_engine_q;
  logic entry_second_q;

  logic [PassW-1:0] entry_pass;
  logic [WordW-1:0] entry_word;
  logic entry_final;
  logic entry_dropped;
  logic [PassWordCountW-1:0] entry_words;
  logic need_page;
  logic page_wait;
  logic drop_now;
  logic write_now;
  logic step;
  logic entry_finish;
  logic load;

  assign entry_pass = {entry_q.slot, entry_engine_q};
  assign entry_word = entry_second_q ? entry_q.word1 : entry_q.word0;
  assign entry_final = entry_q.last && (entry_second_q || !entry_q.two_words);
  assign entry_dropped = dropped_view[entry_pass];
  assign entry_words = words_view[entry_pass];
  assign need_page = entry_words[PageWordW-1:0] == '0;
  // While the sealed job still holds pages, a job that finds no free page waits
  // for the drain to return one instead of dropping a pass, so that the passes
  // dropped never depend on the drain's progress.
  assign page_wait = entry_valid_q && !entry_dropped && need_page && free_count_q == '0 &&
      drain_pages_q != '0;
  assign drop_now = entry_valid_q && !entry_dropped && need_page && free_count_q == '0 &&
      drain_pages_q == '0;
  assign write_now = entry_valid_q && !entry_dropped && !drop_now && !page_wait;
  assign step = entry_valid_q && !drop_now && !page_wait;
  assign entry_finish = step && (entry_second_q || !entry_q.two_words);
  assign load = !entry_valid_q || entry_finish;

  // Engine round robin
  logic [EngineW-1:0] engine_pointer_q;
  logic [EngineW-1:0] engine_pick;
  logic engine_any;

  always_comb begin
    logic found_upper;
    logic [EngineW-1:0] pick_upper;
    found_upper = 1'b0;
    pick_upper  = '0;
    engine_pick = '0;
    engine_any  = 1'b0;
    for (int engine = NumEngines - 1; engine >= 0; engine--) begin
      if (engine_valid[engine]) begin
        engine_any  = 1'b1;
        engine_pick = EngineW'(engine);
        if (EngineW'(engine) >= engine_pointer_q) begin
          found_upper = 1'b1;
          pick_upper  = EngineW'(engine);
        end
      end
    end
    if (found_upper) engine_pick = pick_upper;
  end

  always_comb begin
    engine_ready = '0;
    if (load && engine_any) engine_ready[engine_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      entry_second_q <= 1'b0;
      engine_pointer_q <= '0;
    end else begin
      if (load) begin
        entry_valid_q  <= engine_any;
        entry_second_q <= 1'b0;
        if (engine_any) engine_pointer_q <= engine_pick + EngineW'(1);
      end else if (step) begin
        entry_second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && engine_any) begin
      entry_q <= engine_entry[engine_pick];
      entry_engine_q <= engine_pick;
    end
  end

  // Drop victim: the highest-numbered pass still held, open or terminated
  logic [MaxPasses-1:0] held_passes;
  logic [PassW-1:0] victim;
  logic [PassWordCountW-1:0] victim_words;
  logic [FreeCountW-1:0] victim_pages;

  assign held_passes = in_job & ~dropped_q;

  always_comb begin
    victim = '0;
    for (int pass = 0; pass < MaxPasses; pass++) begin
      if (held_passes[pass]) victim = PassW'(pass);
    end
  end

  assign victim_words = words_view[victim];
  assign victim_pages = FreeCountW'(victim_words[PassWordCountW-1:PageWordW]) +
      FreeCountW'(victim_words[PageWordW-1:0] != '0);

  // Drain walk over the kept passes
  logic drain_active_q;
  logic [PassW-1:0] drain_pass_q;
  logic [PageIndexW-1:0] drain_page_q;
  logic [PassWordCountW-1:0] drain_word_q;
  logic drain_kept;
  logic drain_last_word;
  logic [MaxPasses-1:0] later_kept;
  logic drain_read;
  logic drain_end;
  logic [PassW-1:0] drain_next_pass;
  logic [1:0] drain_tail;
  logic [PassW-1:0] drain_load_pass;
  logic drain_pass_kept_q;
  logic [PassWordCountW-1:0] drain_last_index_q;
  logic drain_more_q;

  logic drain_page_done;

  // The kept flag, last word and later kept passes of the pass being drained
  // are loaded with the pass, so that the walk's control reads only registers
  assign drain_kept = drain_pass_kept_q;
  assign drain_last_word = drain_word_q == drain_last_index_q;
  assign drain_next_pass = drain_pass_q + PassW'(1);
  assign drain_tail = drain_length_view[drain_pass_q][1:0];
  assign drain_load_pass = drain_start ? '0 : drain_next_pass;

  always_comb begin
    for (int pass = 0; pass < MaxPasses; pass++) begin
      later_kept[pass] = drain_kept_q[pass] && PassW'(pass) > drain_load_pass;
    end
  end

  assign drain_read = drain_active_q && drain_kept && drain_credit && !write_now;
  assign drain_end = drain_read && drain_last_word && !drain_more_q;
  assign drain_page_done = drain_read && (drain_last_word || drain_word_q[PageWordW-1:0] == '1);

  // Buffer RAM
  logic ram_enable;
  logic ram_write;
  logic [WordAddrW-1:0] ram_address;
  logic [WordAddrW-1:0] write_address;
  logic [WordW-1:0] ram_read_data;
  logic [PageIndexW-1:0] write_page;

  assign write_page = need_page ? free_head_q : tail_view[entry_pass];
  assign write_address = {write_page, entry_words[PageWordW-1:0]};
  assign ram_write = write_now;
  assign ram_enable = write_now || drain_read;
  assign ram_address = write_now ? write_address : {drain_page_q, drain_word_q[PageWordW-1:0]};

  fj_ram_sp #(
      .DEPTH(BufferDepth),
      .WIDTH(WordW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(entry_word),
      .rdata(ram_read_data)
  );

  // Free list. Pages come back from a dropped pass, whose list becomes the
  // free list because that is empty then, and from the drain once read. The
  // drain never reads in a cycle with a write, so a page is never taken and
  // returned at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int page = 0; page < BUFFER_PAGES; page++) begin
        next_page_q[page] <= PageIndexW'(page + 1);
      end
      free_head_q  <= '0;
      free_count_q <= FreeCountW'(BUFFER_PAGES);
    end else begin
      if (write_now && need_page) begin
        if (entry_words != '0) next_page_q[tail_view[entry_pass]] <= free_head_q;
        free_head_q  <= next_page_view[free_head_q];
        free_count_q <= free_count_q - FreeCountW'(1);
      end
      if (drop_now && victim_words != '0) begin
        free_head_q  <= head_view[victim];
        free_count_q <= victim_pages;
      end
      if (drain_page_done) begin
        next_page_q[drain_page_q] <= free_head_q;
        free_head_q <= drain_page_q;
        free_count_q <= free_count_q + FreeCountW'(1);
      end
    end
  end

  // Pages still held by the sealed job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_pages_q <= '0;
    end else if (seal) begin
      drain_pages_q <= FreeCountW'(BUFFER_PAGES) - free_count_q;
    end else if (drain_page_done) begin
      drain_pages_q <= drain_pages_q - FreeCountW'(1);
    end
  end

  // Pass state of the job being coded
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      for (int pass = 0; pass < MaxPasses; pass++) begin
        head_q[pass]   <= '0;
        tail_q[pass]   <= '0;
        words_q[pass]  <= '0;
        length_q[pass] <= '0;
      end
      done_q <= '0;
      dropped_q <= '0;
      kept_bytes_q <= '0;
      dropped_any_q <= 1'b0;
    end else begin
      if (write_now) begin
        words_q[entry_pass] <= entry_words + PassWordCountW'(1);
        if (need_page) begin
          if (entry_words == '0) head_q[entry_pass] <= free_head_q;
          tail_q[entry_pass] <= free_head_q;
        end
      end
      if (step && entry_final) begin
        done_q[entry_pass] <= 1'b1;
        if (!entry_dropped) begin
          length_q[entry_pass] <= entry_q.length;
          kept_bytes_q <= kept_bytes_q + JobBytesW'(entry_q.length);
        end
      end
      if (drop_now) begin
        dropped_q[victim] <= 1'b1;
        dropped_any_q <= 1'b1;
        if (done_view[victim]) kept_bytes_q <= kept_bytes_q - JobBytesW'(length_view[victim]);
      end
    end
  end

  // Copy for the drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_kept_q <= '0;
    end else if (seal) begin
      drain_kept_q <= pass_kept & in_job;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int pass = 0; pass < MaxPasses; pass++) begin
        drain_head_q[pass]   <= '0;
        drain_words_q[pass]  <= '0;
        drain_length_q[pass] <= '0;
      end
    end else if (seal) begin
      for (int pass = 0; pass < MaxPasses; pass++) begin
        drain_head_q[pass]   <= head_q[pass];
        drain_words_q[pass]  <= words_q[pass];
        drain_length_q[pass] <= length_q[pass];
      end
    end
  end

  // Drain walk
  logic drain_pass_load;

  assign drain_pass_load = drain_start ||
      (drain_active_q && (!drain_kept || (drain_read && drain_last_word)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_pass_kept_q  <= 1'b0;
      drain_last_index_q <= '0;
      drain_more_q       <= 1'b0;
    end else if (drain_pass_load) begin
      drain_pass_kept_q  <= drain_ok_view[drain_load_pass];
      drain_last_index_q <= drain_words_view[drain_load_pass] - PassWordCountW'(1);
      drain_more_q       <= later_kept != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_pass_q   <= '0;
      drain_page_q   <= '0;
      drain_word_q   <= '0;
    end else if (drain_start) begin
      drain_active_q <= 1'b1;
      drain_pass_q   <= '0;
      drain_page_q   <= drain_head_q[0];
      drain_word_q   <= '0;
    end else if (drain_active_q) begin
      if (!drain_kept) begin
        drain_pass_q <= drain_next_pass;
        drain_page_q <= drain_head_view[drain_next_pass];
        drain_word_q <= '0;
        if (!drain_more_q) drain_active_q <= 1'b0;
      end else if (drain_read) begin
        if (drain_last_word) begin
          drain_pass_q <= drain_next_pass;
          drain_page_q <= drain_head_view[drain_next_pass];
          drain_word_q <= '0;
          if (drain_end) drain_active_q <= 1'b0;
        end else begin
          drain_word_q <= drain_word_q + PassWordCountW'(1);
          if (drain_word_q[PageWordW-1:0] == '1) drain_page_q <= next_page_view[drain_page_q];
        end
      end
    end
  end

  // Read data follows the read by one cycle
  logic read_valid_q;
  logic [2:0] read_bytes_q;
  logic read_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= drain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      read_last_q <= drain_end;
      if (!drain_last_word || drain_tail == 2'd0) read_bytes_q <= 3'd4;
      else read_bytes_q <= {1'b0, drain_tail};
    end
  end

  assign read_valid    = read_valid_q;
  assign read_word     = ram_read_data;
  assign read_bytes    = read_bytes_q;
  assign read_last     = read_last_q;

  assign pass_done     = done_q;
  assign pass_kept     = ~dropped_q;
  assign kept_bytes    = kept_bytes_q;
  assign dropped_any   = dropped_any_q;
  assign busy          = entry_valid_q;
  assign sealed_kept   = drain_kept_q;
  assign sealed_length = drain_length_q;

endmodule
