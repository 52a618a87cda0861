// Fixed delay of a datapath word, with no reset and no enable
module fj_dwt_delay #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 3
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] stage_q[DEPTH];

  always_ff @(posedge clk) begin
    stage_q[0] <= in_data;
    for (int i = 1; i < DEPTH; i++) stage_q[i] <= stage_q[i-1];
  end

  assign out_data = stage_q[DEPTH-1];

endmodule
