// Slot grants of dispatch. Read-back requests are granted round robin, a
// free reserved slot of the channel first and otherwise the lowest free
// common slot while the channel holds fewer common slots than its cap.
module fj_sched_grant
  import fj_pkg::*;
  import fj_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   NumSlots-1:0]                   slot_free,
    input logic [NumChannels-1:0][CommonCountW-1:0] common_count,
    input logic [NumChannels-1:0][        CapW-1:0] common_cap,

    // Slot grants to read-back
    input  logic        [NumChannels-1:0] slot_request,
    output logic                          grant_valid,
    input  logic                          grant_ready,
    output slot_grant_t                   grant_data,

    // Slot taken, in the cycle of the pick
    output logic                 pick,
    output channel_t             pick_channel,
    output logic     [SlotW-1:0] pick_slot
);

  logic                          valid_q;
  slot_grant_t                   grant_q;
  logic        [NumChannels-1:0] hold_q;
  logic        [NumChannels-1:0] first_free;
  logic        [NumChannels-1:0] second_free;
  logic        [NumChannels-1:0] grantable;
  logic        [NumChannels-1:0] request;
  // Only the index of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NumChannels-1:0] onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          common_free;
  logic        [      SlotW-1:0] common_slot;
  logic        [      SlotW-1:0] reserved_first;
  logic        [      SlotW-1:0] reserved_second;

  // Lowest free common slot
  always_comb begin
    common_free = 1'b0;
    common_slot = SlotW'(NumReservedSlots);
    for (int s = NumSlots - 1; s >= NumReservedSlots; s--) begin
      if (slot_free[s]) begin
        common_free = 1'b1;
        common_slot = SlotW'(s);
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_grantable
    assign first_free[c] = slot_free[2*c];
    assign second_free[c] = slot_free[2*c+1];
    assign grantable[c]   = first_free[c] || second_free[c] ||
        (common_free && common_count[c] < CommonCountW'(common_cap[c]));
  end

  // A requester sees its grant taken one cycle late, so its request is not
  // looked at in the cycle after its handshake
  assign request = slot_request & grantable & ~hold_q & {NumChannels{!valid_q}};

  fj_rr_arb #(
      .N(NumChannels)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .hold       (1'b0),
      .ready      (1'b1),
      .grant_valid(pick),
      .grant      (onehot),
      .grant_index(pick_channel)
  );

  assign reserved_first  = {1'b0, pick_channel, 1'b0};
  assign reserved_second = {1'b0, pick_channel, 1'b1};

  always_comb begin
    if (first_free[pick_channel]) pick_slot = reserved_first;
    else if (second_free[pick_channel]) pick_slot = reserved_second;
    else pick_slot = common_slot;
  end

  // Grant register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      hold_q  <= '0;
    end else begin
      hold_q <= '0;
      if (pick) begin
        valid_q <= 1'b1;
      end else if (grant_ready) begin
        valid_q <= 1'b0;
        if (valid_q) hold_q <= NumChannels'(1) << grant_q.channel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      grant_q.channel <= pick_channel;
      grant_q.slot    <= pick_slot;
    end
  end

  assign grant_valid = valid_q && rst_n;
  assign grant_data  = grant_q;

endmodule
