// Burst issue of the fetch. Each line job is cut into bursts of up to 16
// beats, and a burst leaves only when a tag is free and its component's ring
// has room for all its beats, so every beat that returns has a word reserved.
// The ring space comes back one word at a time as the emitter finishes with it.
module fj_ingest_request
  import fj_pkg::*;
  import fj_ingest_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_valid,
    output logic                           job_ready,
    input  line_job_t                      job_data,
    input  logic                           tag_available,
    input  logic       [      MemTagW-1:0] tag_index,
    output logic                           tag_alloc,
    output tag_entry_t                     tag_alloc_entry,
    input  logic       [NumComponents-1:0] release_word,
    output logic                           ar_valid,
    input  logic                           ar_ready,
    output addr_t                          ar_addr,
    output logic       [      MemLenW-1:0] ar_len,
    output logic       [      MemTagW-1:0] ar_tag
);

  localparam int unsigned MaxBurst = AxiMaxBeats;

  typedef struct packed {
    logic [BeatAddrW-1:0] beat_addr;
    logic [MemLenW-1:0]   len;
    logic [MemTagW-1:0]   tag;
  } request_t;

  logic                                          current_valid_q;
  line_job_t                                     current_q;
  logic      [NumComponents-1:0][ RingAddrW-1:0] write_ptr_q;
  logic      [NumComponents-1:0][RingCountW-1:0] free_q;
  logic      [   LineWordsW-1:0]                 burst_words;
  logic                                          last_burst;
  logic                                          room;
  logic                                          issue;
  logic                                          request_ready;
  request_t                                      request_in;
  request_t                                      request_out;

  // Next burst of the current line
  assign last_burst = current_q.words <= LineWordsW'(MaxBurst);
  assign burst_words = last_burst ? current_q.words : LineWordsW'(MaxBurst);
  assign room = free_q[component_slot(current_q.component)] >= RingCountW'(burst_words);
  assign issue = current_valid_q && tag_available && room && request_ready;

  assign job_ready = !current_valid_q || (issue && last_burst);

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      current_q <= job_data;
    end else if (issue) begin
      current_q.beat_addr <= current_q.beat_addr + BeatAddrW'(burst_words);
      current_q.words     <= current_q.words - burst_words;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) current_valid_q <= 1'b0;
    else if (job_ready) current_valid_q <= job_valid;
  end

  // Tag entry
  assign tag_alloc = issue;
  assign tag_alloc_entry = '{
          component: current_q.component,
          addr: write_ptr_q[component_slot(current_q.component)],
          frame: current_q.frame,
          seq: current_q.seq
      };

  // Ring space
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      free_q      <= {NumComponents{RingCountW'(RingWords)}};
    end else begin
      for (int c = 0; c < NumComponents; c++) begin
        logic taken;
        taken = issue && current_q.component == ComponentW'(c);
        if (taken) write_ptr_q[c] <= write_ptr_q[c] + RingAddrW'(burst_words);
        free_q[c] <= free_q[c] - (taken ? RingCountW'(burst_words) : '0) +
            RingCountW'(release_word[c]);
      end
    end
  end

  // Request slice
  assign request_in.beat_addr = current_q.beat_addr;
  assign request_in.len       = MemLenW'(burst_words - 1'b1);
  assign request_in.tag       = tag_index;

  fj_skid #(
      .WIDTH($bits(request_t))
  ) u_request_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (request_ready),
      .in_data  (request_in),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (request_out)
  );

  assign ar_addr = {request_out.beat_addr, BeatShift'(0)};
  assign ar_len  = request_out.len;
  assign ar_tag  = request_out.tag;

endmodule
