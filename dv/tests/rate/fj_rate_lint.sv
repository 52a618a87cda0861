// Flat-port shell of fj_rate for linting the unit alone
module fj_rate_lint
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frames whose blocks are coded
    input  logic         coded_valid,
    output logic         coded_ready,
    input  frame_coded_t coded_data,

    // Frame-context reads
    output logic                        ctx_req_valid,
    input  logic                        ctx_req_ready,
    output channel_t                    ctx_req_channel,
    output context_t                    ctx_req_context,
    output logic     [ContextWordW-1:0] ctx_req_word,
    input  logic                        ctx_rsp_valid,
    input  logic     [ContextDataW-1:0] ctx_rsp_data,

    // Record reads
    output logic                 ar_valid,
    input  logic                 ar_ready,
    output addr_t                ar_addr,
    output logic  [ MemLenW-1:0] ar_len,
    output logic  [ MemTagW-1:0] ar_tag,
    input  logic                 r_valid,
    output logic                 r_ready,
    input  logic  [AxiDataW-1:0] r_data,
    input  logic                 r_last,
    input  logic                 r_error,
    input  logic  [ MemTagW-1:0] r_tag,

    // Decisions, kept passes, feedback and poison
    output logic            decided_valid,
    input  logic            decided_ready,
    output frame_decision_t decided_data,
    output logic            keep_valid,
    input  logic            keep_ready,
    output block_keep_t     keep_data,
    output logic            feedback_valid,
    output rate_feedback_t  feedback_data,
    output logic            poison_valid,
    output frame_ref_t      poison_data,

    // Completions leaving the output unit
    input logic        completion_valid,
    input logic        completion_ready,
    input completion_t completion_data,

    // Sticky events of the units
    input logic   [NumEventSources-1:0] event_valid,
    input event_t [NumEventSources-1:0] event_data
);

  fj_stream_if #(.T(frame_coded_t)) frame_coded ();
  fj_stream_if #(.T(frame_decision_t)) frame_decided ();
  fj_stream_if #(.T(block_keep_t)) block_keep ();
  fj_pulse_if #(.T(rate_feedback_t)) feedback ();
  fj_pulse_if #(.T(frame_ref_t)) poison ();
  fj_stream_if #(.T(completion_t)) completion ();
  fj_ctx_rd_if ctx_rd ();
  fj_mem_rd_if mem_rd ();
  fj_event_if unit_event[NumEventSources] ();

  for (genvar i = 0; i < NumEventSources; i++) begin : g_event
    assign unit_event[i].valid = event_valid[i];
    assign unit_event[i].data  = event_data[i];
  end

  assign frame_coded.valid   = coded_valid;
  assign frame_coded.data    = coded_data;
  assign coded_ready         = frame_coded.ready;

  assign ctx_req_valid       = ctx_rd.req_valid;
  assign ctx_req_channel     = ctx_rd.req_channel;
  assign ctx_req_context     = ctx_rd.req_context;
  assign ctx_req_word        = ctx_rd.req_word;
  assign ctx_rd.req_ready    = ctx_req_ready;
  assign ctx_rd.rsp_valid    = ctx_rsp_valid;
  assign ctx_rd.rsp_data     = ctx_rsp_data;

  assign ar_valid            = mem_rd.ar_valid;
  assign ar_addr             = mem_rd.ar_addr;
  assign ar_len              = mem_rd.ar_len;
  assign ar_tag              = mem_rd.ar_tag;
  assign mem_rd.ar_ready     = ar_ready;
  assign mem_rd.r_valid      = r_valid;
  assign r_ready             = mem_rd.r_ready;
  assign mem_rd.r_data       = r_data;
  assign mem_rd.r_last       = r_last;
  assign mem_rd.r_error      = r_error;
  assign mem_rd.r_tag        = r_tag;

  assign decided_valid       = frame_decided.valid;
  assign decided_data        = frame_decided.data;
  assign frame_decided.ready = decided_ready;
  assign keep_valid          = block_keep.valid;
  assign keep_data           = block_keep.data;
  assign block_keep.ready    = keep_ready;
  assign feedback_valid      = feedback.valid;
  assign feedback_data       = feedback.data;
  assign poison_valid        = poison.valid;
  assign poison_data         = poison.data;
  assign completion.valid    = completion_valid;
  assign completion.ready    = completion_ready;
  assign completion.data     = completion_data;

  fj_rate u_rate (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_coded  (frame_coded),
      .ctx_rd       (ctx_rd),
      .mem_rd       (mem_rd),
      .frame_decided(frame_decided),
      .block_keep   (block_keep),
      .feedback     (feedback),
      .poison       (poison),
      .completion   (completion),
      .unit_event   (unit_event)
  );

endmodule
