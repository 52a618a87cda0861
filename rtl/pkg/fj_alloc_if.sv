// Coded-area allocation and job completion between the coders and fj_sched
interface fj_alloc_if;
  import fj_pkg::*;

  // coded-area space for one finished job
  logic                      req_valid;
  logic                      req_ready;
  logic     [    CoderW-1:0] req_coder;
  channel_t                  req_channel;
  context_t                  req_context;
  logic     [TileIndexW-1:0] req_tile;
  logic     [          31:0] req_bytes;

  logic                      rsp_valid;
  addr_t                     rsp_addr;

  // job completion, once every write response of the job has returned
  logic                      done_valid;
  logic                      done_ready;
  logic     [    CoderW-1:0] done_coder;
  job_t                      done_job;
  logic                      done_error;

  modport coder(
      output req_valid,
      output req_coder,
      output req_channel,
      output req_context,
      output req_tile,
      output req_bytes,
      input req_ready,
      input rsp_valid,
      input rsp_addr,
      output done_valid,
      output done_coder,
      output done_job,
      output done_error,
      input done_ready
  );
  modport sched(
      input req_valid,
      input req_coder,
      input req_channel,
      input req_context,
      input req_tile,
      input req_bytes,
      output req_ready,
      output rsp_valid,
      output rsp_addr,
      input done_valid,
      input done_coder,
      input done_job,
      input done_error,
      output done_ready
  );
endinterface
