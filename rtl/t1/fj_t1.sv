// Context formation of the six block coders
module fj_t1
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    fj_stream_if.dst    job    [NumCoders],
    fj_slot_rd_if.coder slot   [NumCoders],
    fj_sym_if.t1        sym    [NumCoders],
    fj_pulse_if.src     fetched[NumCoders]
);

  for (genvar c = 0; c < NumCoders; c++) begin : g_coder
    fj_t1_coder u_coder (
        .clk    (clk),
        .rst_n  (rst_n),
        .job    (job[c]),
        .slot   (slot[c]),
        .sym    (sym[c]),
        .fetched(fetched[c])
    );
  end

endmodule
