// Sticky event reports into the register file; always accepted
interface fj_event_if;
  import fj_pkg::*;

  logic   valid;
  event_t data;

  modport src(output valid, output data);
  modport csr(input valid, input data);
  modport mon(input valid, input data);
endinterface
