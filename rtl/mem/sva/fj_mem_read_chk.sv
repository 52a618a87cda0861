// Read-side checker of fj_mem: AXI rules, limits and a per-ID scoreboard
// that follows every client burst from its request to its last beat.
module fj_mem_read_chk
  import fj_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic  [NumReadClients-1:0]               client_ar_valid,
    input logic  [NumReadClients-1:0]               client_ar_ready,
    input addr_t [NumReadClients-1:0]               client_ar_addr,
    input logic  [NumReadClients-1:0][ MemLenW-1:0] client_ar_len,
    input logic  [NumReadClients-1:0][ MemTagW-1:0] client_ar_tag,
    input logic  [NumReadClients-1:0]               client_r_valid,
    input logic  [NumReadClients-1:0]               client_r_ready,
    input logic  [NumReadClients-1:0][AxiDataW-1:0] client_r_data,
    input logic  [NumReadClients-1:0]               client_r_last,
    input logic  [NumReadClients-1:0]               client_r_error,
    input logic  [NumReadClients-1:0][ MemTagW-1:0] client_r_tag,
    input logic                                     m_axi_arvalid,
    input logic                                     m_axi_arready,
    input logic  [        AxiIdW-1:0]               m_axi_arid,
    input logic  [      AxiAddrW-1:0]               m_axi_araddr,
    input logic  [               7:0]               m_axi_arlen,
    input logic  [               2:0]               m_axi_arsize,
    input logic  [               1:0]               m_axi_arburst,
    input logic                                     m_axi_rvalid,
    input logic                                     m_axi_rready,
    input logic  [        AxiIdW-1:0]               m_axi_rid,
    input logic                                     m_axi_rlast
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;
  localparam int unsigned PageBeatW = 8;
  localparam int unsigned IdSpace = 1 << AxiIdW;
  localparam int unsigned Depth = 64;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OutstandingW = 8;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    logic [MemLenW-1:0]   len;
  } burst_t;

  logic ar_fire;
  logic r_fire;
  logic [NumReadClients-1:0] client_ar_fire;
  logic [NumReadClients-1:0] client_r_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign client_ar_fire = client_ar_valid & client_ar_ready;
  assign client_r_fire = client_r_valid & client_r_ready;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=>
      !m_axi_arvalid && !m_axi_rready && client_ar_ready == '0 && client_r_valid == '0)
  else $error("%m: valid or ready high after a reset cycle");

  // Handshakes
  fj_handshake_chk #(
      .WIDTH(AxiIdW + AxiAddrW + 8 + 3 + 2)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  );

  for (genvar client = 0; client < NumReadClients; client++) begin : g_client_chk
    fj_handshake_chk #(
        .WIDTH(AxiAddrW + MemLenW + MemTagW)
    ) u_request_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(client_ar_valid[client]),
        .ready(client_ar_ready[client]),
        .data ({client_ar_addr[client], client_ar_len[client], client_ar_tag[client]})
    );

    fj_handshake_chk #(
        .WIDTH(AxiDataW + 2 + MemTagW)
    ) u_beat_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_r_valid[client]),
        .ready(client_r_ready[client]),
        .data({
          client_r_data[client], client_r_last[client], client_r_error[client], client_r_tag[client]
        })
    );

    a_client_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_ar_valid[client] |-> client_ar_addr[client][BeatShift-1:0] == '0)
    else $error("%m: read client %0d request not 16-byte aligned", client);

    // Client contract: room for the whole burst is reserved before its
    // request, so every beat is taken in the cycle it is offered
    a_beat_taken :
    assert property (@(posedge clk) disable iff (!rst_n) client_r_valid[client] |-> client_r_ready[client])
    else $error("%m: read client %0d refused a beat", client);
  end

  // Burst rules
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'(BeatShift) && m_axi_arburst == 2'b01 &&
      m_axi_araddr[BeatShift-1:0] == '0 && m_axi_arlen < 8'(AxiMaxBeats))
  else $error("%m: illegal AR size, burst, alignment or length");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      {1'b0, m_axi_araddr[BeatShift+PageBeatW-1:BeatShift]} + {1'b0, m_axi_arlen} < 9'(1 << PageBeatW))
  else $error("%m: AR burst crosses 4 KiB at 0x%08x len %0d", m_axi_araddr, m_axi_arlen);

  // Outstanding bursts
  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding_q <= '0;
    else
      outstanding_q <= outstanding_q + OutstandingW'(ar_fire) - OutstandingW'(r_fire && m_axi_rlast);
  end

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutstandingW'(MaxReadsOutstanding))
  else $error("%m: %0d read bursts outstanding", outstanding_q);

  // Per-ID bursts at the AXI port
  logic [OutstandingW-1:0] id_outstanding_q[IdSpace];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IdSpace; id++) id_outstanding_q[id] <= '0;
    end else begin
      for (int id = 0; id < IdSpace; id++) begin
        id_outstanding_q[id] <= id_outstanding_q[id] +
            OutstandingW'(ar_fire && m_axi_arid == AxiIdW'(id)) -
            OutstandingW'(r_fire && m_axi_rlast && m_axi_rid == AxiIdW'(id));
      end
    end
  end

  a_r_id_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> id_outstanding_q[m_axi_rid] != '0)
  else $error("%m: R beat for ID %0d with no read of that ID outstanding (slave fault)", m_axi_rid);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> outstanding_q != '0)
  else $error("%m: R beat with no read outstanding (slave fault)");

  // Per-ID scoreboard
  // Each ID keeps its client bursts in request order with three pointers:
  // the next burst to issue on AR, and the oldest burst still being answered.
  burst_t                      pending             [IdSpace] [Depth];
  logic   [          PtrW-1:0] tail_q              [IdSpace];
  logic   [          PtrW-1:0] issue_q             [IdSpace];
  logic   [          PtrW-1:0] head_q              [IdSpace];
  logic   [            PtrW:0] count_q             [IdSpace];
  logic   [            PtrW:0] issued_q            [IdSpace];
  logic                        second_q            [IdSpace];
  logic   [       MemLenW-1:0] beat_q              [IdSpace];
  logic                        ar_known;
  logic                        ar_match;
  burst_t                      ar_burst;
  logic                        ar_crosses;
  logic   [     BeatAddrW-1:0] expected_addr;
  logic   [       MemLenW-1:0] expected_len;
  logic                        expected_last_piece;
  logic   [NumReadClients-1:0] push_room;
  logic   [NumReadClients-1:0] r_known;
  logic   [NumReadClients-1:0] r_last_right;

  function automatic logic crosses(burst_t burst);
    return {1'b0, burst.addr[PageBeatW-1:0]} + {5'b0, burst.len} >= 9'(1 << PageBeatW);
  endfunction

  always_comb begin
    ar_burst   = pending[m_axi_arid][issue_q[m_axi_arid]];
    ar_known   = issued_q[m_axi_arid] < count_q[m_axi_arid];
    ar_crosses = crosses(ar_burst);
    if (ar_crosses && !second_q[m_axi_arid]) begin
      expected_addr = ar_burst.addr;
      expected_len = ~ar_burst.addr[MemLenW-1:0];
      expected_last_piece = 1'b0;
    end else if (ar_crosses) begin
      expected_addr = {ar_burst.addr[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};
      expected_len = ar_burst.addr[MemLenW-1:0] + ar_burst.len;
      expected_last_piece = 1'b1;
    end else begin
      expected_addr = ar_burst.addr;
      expected_len = ar_burst.len;
      expected_last_piece = 1'b1;
    end
    ar_match = ar_known && m_axi_araddr[AxiAddrW-1:BeatShift] == expected_addr &&
        m_axi_arlen == 8'(expected_len);
  end

  for (genvar client = 0; client < NumReadClients; client++) begin : g_client_score
    logic   [AxiIdW-1:0] request_id;
    logic   [AxiIdW-1:0] beat_id;
    burst_t              head_burst;

    assign request_id = {MemClientW'(client), client_ar_tag[client]};
    assign beat_id = {MemClientW'(client), client_r_tag[client]};
    assign head_burst = pending[beat_id][head_q[beat_id]];
    assign push_room[client] = count_q[request_id] < (PtrW + 1)'(Depth);
    assign r_known[client] = count_q[beat_id] != '0 && (issued_q[beat_id] != '0 || second_q[beat_id]);
    assign r_last_right[client] = client_r_last[client] == (beat_q[beat_id] == head_burst.len);

    a_scoreboard_room :
    assert property (@(posedge clk) disable iff (!rst_n) client_ar_fire[client] |-> push_room[client])
    else $error("%m: checker scoreboard full");

    a_beat_requested :
    assert property (@(posedge clk) disable iff (!rst_n) client_r_fire[client] |-> r_known[client])
    else
      $error(
          "%m: client %0d beat for tag %0d with no issued request", client, client_r_tag[client]
      );

    a_last_on_right_beat :
    assert property (@(posedge clk) disable iff (!rst_n) client_r_fire[client] |-> r_last_right[client])
    else $error("%m: client %0d r_last wrong on beat %0d", client, beat_q[beat_id]);
  end

  a_ar_is_next_piece :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_match)
  else
    $error(
        "%m: AR id %0d addr 0x%08x len %0d is not the next piece of that ID",
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen
    );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IdSpace; id++) begin
        tail_q[id]   <= '0;
        issue_q[id]  <= '0;
        head_q[id]   <= '0;
        count_q[id]  <= '0;
        issued_q[id] <= '0;
        second_q[id] <= 1'b0;
        beat_q[id]   <= '0;
      end
    end else begin
      // Requests
      for (int client = 0; client < NumReadClients; client++) begin
        if (client_ar_fire[client]) begin
          automatic logic [AxiIdW-1:0] id = {MemClientW'(client), client_ar_tag[client]};
          pending[id][tail_q[id]] <= '{
              addr: client_ar_addr[client][AxiAddrW-1:BeatShift],
              len: client_ar_len[client]
          };
          tail_q[id] <= tail_q[id] + 1'b1;
        end
      end

      // Pieces
      if (ar_fire && ar_known) begin
        if (expected_last_piece) begin
          issue_q[m_axi_arid]  <= issue_q[m_axi_arid] + 1'b1;
          second_q[m_axi_arid] <= 1'b0;
        end else begin
          second_q[m_axi_arid] <= 1'b1;
        end
      end

      // Client beats
      for (int client = 0; client < NumReadClients; client++) begin
        if (client_r_fire[client]) begin
          automatic logic [AxiIdW-1:0] id = {MemClientW'(client), client_r_tag[client]};
          if (client_r_last[client]) begin
            head_q[id] <= head_q[id] + 1'b1;
            beat_q[id] <= '0;
          end else begin
            beat_q[id] <= beat_q[id] + 1'b1;
          end
        end
      end

      // Counts
      for (int id = 0; id < IdSpace; id++) begin
        automatic logic push = 1'b0;
        automatic logic pop = 1'b0;
        automatic
        logic
        issue_done = ar_fire && ar_known && expected_last_piece && m_axi_arid == AxiIdW'(id);
        for (int client = 0; client < NumReadClients; client++) begin
          if (client_ar_fire[client] && {MemClientW'(client), client_ar_tag[client]} == AxiIdW'(id))
            push = 1'b1;
          if (client_r_fire[client] && client_r_last[client] &&
              {MemClientW'(client), client_r_tag[client]} == AxiIdW'(id))
            pop = 1'b1;
        end
        count_q[id]  <= count_q[id] + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
        issued_q[id] <= issued_q[id] + (PtrW + 1)'(issue_done) - (PtrW + 1)'(pop);
      end
    end
  end

endmodule
