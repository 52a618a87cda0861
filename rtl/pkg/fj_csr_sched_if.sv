// Channel state and frame start between fj_csr and fj_sched
interface fj_csr_sched_if;
  import fj_pkg::*;

  // channel state, live
  logic     [NumChannels-1:0]                  enable;
  logic     [NumChannels-1:0][QueueCountW-1:0] desc_count;
  logic     [NumChannels-1:0][QueueCountW-1:0] compl_count;
  logic     [NumChannels-1:0][QueueCountW-1:0] frames_in_flight;
  logic     [NumChannels-1:0][           31:0] write_pointer;

  // frame start: pop the head descriptor and snapshot into a frame context
  logic                                        start_valid;
  logic                                        start_ready;
  channel_t                                    start_channel;
  context_t                                    start_context;

  modport csr(
      output enable,
      output desc_count,
      output compl_count,
      output write_pointer,
      input frames_in_flight,
      input start_valid,
      input start_channel,
      input start_context,
      output start_ready
  );
  modport sched(
      input enable,
      input desc_count,
      input compl_count,
      input write_pointer,
      output frames_in_flight,
      output start_valid,
      output start_channel,
      output start_context,
      input start_ready
  );
endinterface
