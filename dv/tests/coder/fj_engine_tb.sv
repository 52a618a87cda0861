// Test top of one MQ engine with six lanes, on flat ports
module fj_engine_tb
  import fj_pkg::*;
  import fj_mq_pkg::*;
#(
    parameter int unsigned LANES = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic                             job_start,
    input  logic                             lanes_open_next,
    input  logic [                LANES-1:0] lane_valid,
    output logic [                LANES-1:0] lane_ready,
    input  logic [LANES*$bits(symbol_t)-1:0] lane_sym,
    input  logic [                LANES-1:0] lane_last,
    input  logic [                LANES-1:0] lane_none,
    input  logic [                LANES-1:0] lane_drop,
    output logic [                LANES-1:0] lane_finished,
    output logic                             idle,

    output logic                             out_valid,
    input  logic                             out_ready,
    output logic [$bits(engine_entry_t)-1:0] out_entry,

    // Issue stage, observed only
    output logic             mon_issue,
    output logic [      2:0] mon_issue_slot,
    output logic [LANES-1:0] mon_held,
    output logic             mon_credit
);

  symbol_t       [LANES-1:0] symbols;
  engine_entry_t             entry;

  assign symbols   = lane_sym;
  assign out_entry = entry;

  fj_mq_engine #(
      .LANES(LANES)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .lanes_open_next(lanes_open_next),
      .lane_valid     (lane_valid),
      .lane_ready     (lane_ready),
      .lane_sym       (symbols),
      .lane_last      (lane_last),
      .lane_none      (lane_none),
      .lane_drop      (lane_drop),
      .lane_finished  (lane_finished),
      .idle           (idle),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_entry      (entry)
  );

  assign mon_issue = u_engine.issue;
  assign mon_issue_slot = 3'(u_engine.issue_slot);
  assign mon_held = u_engine.held_valid_q;
  assign mon_credit = u_engine.credit_ok;

endmodule
