// Write-side checker of fj_mem: AXI rules, W order and data, limits, and a
// per-ID scoreboard from each client burst to its one merged response.
module fj_mem_write_chk
  import fj_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic  [NumWriteClients-1:0]               client_aw_valid,
    input logic  [NumWriteClients-1:0]               client_aw_ready,
    input addr_t [NumWriteClients-1:0]               client_aw_addr,
    input logic  [NumWriteClients-1:0][ MemLenW-1:0] client_aw_len,
    input logic  [NumWriteClients-1:0][ MemTagW-1:0] client_aw_tag,
    input logic  [NumWriteClients-1:0]               client_w_valid,
    input logic  [NumWriteClients-1:0]               client_w_ready,
    input logic  [NumWriteClients-1:0][AxiDataW-1:0] client_w_data,
    input logic  [NumWriteClients-1:0][AxiStrbW-1:0] client_w_strb,
    input logic  [NumWriteClients-1:0]               client_w_last,
    input logic  [NumWriteClients-1:0]               client_b_valid,
    input logic  [NumWriteClients-1:0]               client_b_ready,
    input logic  [NumWriteClients-1:0]               client_b_error,
    input logic  [NumWriteClients-1:0][ MemTagW-1:0] client_b_tag,
    input logic                                      m_axi_awvalid,
    input logic                                      m_axi_awready,
    input logic  [         AxiIdW-1:0]               m_axi_awid,
    input logic  [       AxiAddrW-1:0]               m_axi_awaddr,
    input logic  [                7:0]               m_axi_awlen,
    input logic  [                2:0]               m_axi_awsize,
    input logic  [                1:0]               m_axi_awburst,
    input logic                                      m_axi_wvalid,
    input logic                                      m_axi_wready,
    input logic  [       AxiDataW-1:0]               m_axi_wdata,
    input logic  [       AxiStrbW-1:0]               m_axi_wstrb,
    input logic                                      m_axi_wlast,
    input logic                                      m_axi_bvalid,
    input logic                                      m_axi_bready,
    input logic  [         AxiIdW-1:0]               m_axi_bid,
    input logic  [                1:0]               m_axi_bresp,
    input logic                                      command_in_ready,
    input logic                                      command_valid,
    input logic                                      beat_room,
    input logic                                      beat_push
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;
  localparam int unsigned PageBeatW = 8;
  localparam int unsigned IdSpace = 1 << AxiIdW;
  localparam int unsigned Depth = 64;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam int unsigned DataDepth = 16;
  localparam int unsigned DataPtrW = $clog2(DataDepth);
  localparam int unsigned OutstandingW = 8;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    logic [MemLenW-1:0]   len;
  } burst_t;

  typedef struct packed {
    logic [MemClientW-1:0] client;
    logic [MemLenW-1:0]    len;
  } order_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } data_t;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [NumWriteClients-1:0] client_aw_fire;
  logic [NumWriteClients-1:0] client_w_fire;
  logic [NumWriteClients-1:0] client_b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign client_aw_fire = client_aw_valid & client_aw_ready;
  assign client_w_fire = client_w_valid & client_w_ready;
  assign client_b_fire = client_b_valid & client_b_ready;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=>
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && client_aw_ready == '0 &&
      client_w_ready == '0 && client_b_valid == '0)
  else $error("%m: valid or ready high after a reset cycle");

  // Handshakes
  fj_handshake_chk #(
      .WIDTH(AxiIdW + AxiAddrW + 8 + 3 + 2)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  fj_handshake_chk #(
      .WIDTH(AxiDataW + AxiStrbW + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  for (genvar client = 0; client < NumWriteClients; client++) begin : g_client_chk
    fj_handshake_chk #(
        .WIDTH(AxiAddrW + MemLenW + MemTagW)
    ) u_request_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(client_aw_valid[client]),
        .ready(client_aw_ready[client]),
        .data ({client_aw_addr[client], client_aw_len[client], client_aw_tag[client]})
    );

    fj_handshake_chk #(
        .WIDTH(AxiDataW + AxiStrbW + 1)
    ) u_data_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(client_w_valid[client]),
        .ready(client_w_ready[client]),
        .data ({client_w_data[client], client_w_strb[client], client_w_last[client]})
    );

    fj_handshake_chk #(
        .WIDTH(1 + MemTagW)
    ) u_response_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(client_b_valid[client]),
        .ready(client_b_ready[client]),
        .data ({client_b_error[client], client_b_tag[client]})
    );

    a_client_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_aw_valid[client] |-> client_aw_addr[client][BeatShift-1:0] == '0)
    else $error("%m: write client %0d request not 16-byte aligned", client);

    // Client contract: every response is taken in the cycle it is offered
    a_response_taken :
    assert property (@(posedge clk) disable iff (!rst_n) client_b_valid[client] |-> client_b_ready[client])
    else $error("%m: write client %0d refused a response", client);
  end

  // Burst rules
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == 3'(BeatShift) && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[BeatShift-1:0] == '0 && m_axi_awlen < 8'(AxiMaxBeats))
  else $error("%m: illegal AW size, burst, alignment or length");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      {1'b0, m_axi_awaddr[BeatShift+PageBeatW-1:BeatShift]} + {1'b0, m_axi_awlen} < 9'(1 << PageBeatW))
  else $error("%m: AW burst crosses 4 KiB at 0x%08x len %0d", m_axi_awaddr, m_axi_awlen);

  a_aw_client :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid[AxiIdW-1-:MemClientW] < MemClientW'(NumWriteClients))
  else $error("%m: AW ID of a client that does not exist");

  a_command_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> command_in_ready)
  else $error("%m: W order queue pushed while full");

  // Client write data
  // A client issues a burst's address only once it holds the whole burst, so
  // from the cycle after the address handshake until its last beat is taken
  // it offers a beat in every cycle. Beats offered ahead of the address count
  // as held. The W stage then never waits on the client at its head, and no
  // client can hold the shared W channel for the others.
  int beats_owed_q[NumWriteClients];

  for (genvar client = 0; client < NumWriteClients; client++) begin : g_client_owed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats_owed_q[client] <= 0;
      end else begin
        beats_owed_q[client] <= beats_owed_q[client] +
            (client_aw_fire[client] ? int'(client_aw_len[client]) + 1 : 0) -
            (client_w_fire[client] ? 1 : 0);
      end
    end

    a_client_data_held :
    assert property (@(posedge clk) disable iff (!rst_n) beats_owed_q[client] > 0 |-> client_w_valid[client])
    else
      $error(
          "%m: write client %0d holds back %0d beats of an accepted address",
          client,
          beats_owed_q[client]
      );
  end

  a_w_stage_fed :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid && beat_room |-> beat_push)
  else $error("%m: W stage waits on the data of the client at its head");

  // At the master port, WVALID is high from the second cycle after a write
  // address is accepted until the last beat of its burst is taken
  logic [AxiLenW:0] aw_beats_q;
  int               axi_beats_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats_q       <= '0;
      axi_beats_owed_q <= 0;
    end else begin
      aw_beats_q       <= aw_fire ? {1'b0, m_axi_awlen} + 1'b1 : '0;
      axi_beats_owed_q <= axi_beats_owed_q + int'(aw_beats_q) - (w_fire ? 1 : 0);
    end
  end

  a_w_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) axi_beats_owed_q > 0 |-> m_axi_wvalid)
  else $error("%m: WVALID low with %0d beats of accepted addresses due", axi_beats_owed_q);

  // Outstanding bursts
  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + OutstandingW'(aw_fire) - OutstandingW'(b_fire);
  end

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutstandingW'(MaxWritesOutstanding))
  else $error("%m: %0d write bursts outstanding", outstanding_q);

  // W order and data
  // Pieces queue in AW order and each client's beats in its own order. Every
  // W beat must belong to a piece whose address went out in an earlier
  // cycle, carry the next beat of that piece's client, and end the piece
  // with WLAST.
  order_t                 order         [     OrderDepth];
  logic   [OrderPtrW-1:0] order_head_q;
  logic   [OrderPtrW-1:0] order_tail_q;
  logic   [  OrderPtrW:0] order_count_q;
  logic   [  MemLenW-1:0] w_beat_q;
  order_t                 w_piece;
  data_t                  client_data   [NumWriteClients] [DataDepth];
  logic   [ DataPtrW-1:0] data_head_q   [NumWriteClients];
  logic   [ DataPtrW-1:0] data_tail_q   [NumWriteClients];
  logic   [   DataPtrW:0] data_count_q  [NumWriteClients];
  data_t                  w_expected;
  logic   [  MemLenW-1:0] client_len    [NumWriteClients] [DataDepth];
  logic   [ DataPtrW-1:0] len_head_q    [NumWriteClients];
  logic   [ DataPtrW-1:0] len_tail_q    [NumWriteClients];
  logic   [   DataPtrW:0] len_count_q   [NumWriteClients];
  logic   [  MemLenW-1:0] client_beat_q [NumWriteClients];
  logic                   w_client_ok;
  logic                   w_len_known;
  logic                   w_client_last;

  assign w_piece = order[order_head_q];
  assign w_client_ok = order_count_q != '0 && w_piece.client < MemClientW'(NumWriteClients);
  assign w_expected = client_data[w_piece.client][data_head_q[w_piece.client]];
  assign w_len_known = len_count_q[w_piece.client] != '0;
  assign w_client_last = client_beat_q[w_piece.client] ==
      client_len[w_piece.client][len_head_q[w_piece.client]];

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> order_count_q != '0)
  else $error("%m: W beat before its burst address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> m_axi_wlast == (w_beat_q == w_piece.len))
  else $error("%m: WLAST wrong on beat %0d of %0d", w_beat_q, w_piece.len + 1);

  a_w_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_client_ok |->
      data_count_q[w_piece.client] != '0 && m_axi_wdata == w_expected.data &&
      m_axi_wstrb == w_expected.strb)
  else $error("%m: W beat is not the next beat of client %0d", w_piece.client);

  a_client_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_client_ok |->
      w_len_known && w_expected.last == w_client_last)
  else $error("%m: client %0d w_last disagrees with its burst length", w_piece.client);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> order_count_q < (OrderPtrW + 1)'(OrderDepth))
  else $error("%m: checker order queue full");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
      w_beat_q      <= '0;
    end else begin
      if (aw_fire) begin
        order[order_tail_q] <= '{
            client: m_axi_awid[AxiIdW-1-:MemClientW],
            len: m_axi_awlen[MemLenW-1:0]
        };
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          order_head_q <= order_head_q + 1'b1;
          w_beat_q     <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      order_count_q <= order_count_q + (OrderPtrW + 1)'(aw_fire) -
          (OrderPtrW + 1)'(w_fire && m_axi_wlast);
    end
  end

  for (genvar client = 0; client < NumWriteClients; client++) begin : g_client_data
    logic data_pop;
    logic len_pop;

    assign data_pop = w_fire && w_client_ok && w_piece.client == MemClientW'(client);
    assign len_pop  = data_pop && w_client_last;

    a_data_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_w_fire[client] |-> data_count_q[client] < (DataPtrW + 1)'(DataDepth))
    else $error("%m: checker data queue full");

    a_len_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_aw_fire[client] |-> len_count_q[client] < (DataPtrW + 1)'(DataDepth))
    else $error("%m: checker length queue full");

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        data_head_q[client]   <= '0;
        data_tail_q[client]   <= '0;
        data_count_q[client]  <= '0;
        len_head_q[client]    <= '0;
        len_tail_q[client]    <= '0;
        len_count_q[client]   <= '0;
        client_beat_q[client] <= '0;
      end else begin
        if (client_w_fire[client]) begin
          client_data[client][data_tail_q[client]] <= '{
              data: client_w_data[client],
              strb: client_w_strb[client],
              last: client_w_last[client]
          };
          data_tail_q[client] <= data_tail_q[client] + 1'b1;
        end
        if (data_pop) begin
          data_head_q[client]   <= data_head_q[client] + 1'b1;
          client_beat_q[client] <= len_pop ? '0 : client_beat_q[client] + 1'b1;
        end
        data_count_q[client] <= data_count_q[client] + (DataPtrW + 1)'(client_w_fire[client]) -
            (DataPtrW + 1)'(data_pop);
        if (client_aw_fire[client]) begin
          client_len[client][len_tail_q[client]] <= client_aw_len[client];
          len_tail_q[client] <= len_tail_q[client] + 1'b1;
        end
        if (len_pop) len_head_q[client] <= len_head_q[client] + 1'b1;
        len_count_q[client] <= len_count_q[client] + (DataPtrW + 1)'(client_aw_fire[client]) -
            (DataPtrW + 1)'(len_pop);
      end
    end
  end

  // Per-ID scoreboard
  // Each ID keeps its client bursts in request order with pointers to the
  // next burst to issue on AW, the next to complete on B and the oldest not
  // yet answered to the client. Completed bursts hold their merged error.
  burst_t                       pending              [IdSpace] [Depth];
  logic                         done_error           [IdSpace] [Depth];
  logic   [           PtrW-1:0] tail_q               [IdSpace];
  logic   [           PtrW-1:0] issue_q              [IdSpace];
  logic   [           PtrW-1:0] complete_q           [IdSpace];
  logic   [           PtrW-1:0] head_q               [IdSpace];
  logic   [             PtrW:0] count_q              [IdSpace];
  logic   [             PtrW:0] issued_q             [IdSpace];
  logic   [             PtrW:0] completed_q          [IdSpace];
  logic                         second_q             [IdSpace];
  logic                         b_second_q           [IdSpace];
  logic                         b_error_q            [IdSpace];
  burst_t                       aw_burst;
  logic                         aw_known;
  logic                         aw_match;
  logic                         aw_crosses;
  logic   [      BeatAddrW-1:0] expected_addr;
  logic   [        MemLenW-1:0] expected_len;
  logic                         expected_last_piece;
  burst_t                       b_burst;
  logic                         b_known;
  logic                         b_last_piece;
  logic                         b_error;
  logic   [NumWriteClients-1:0] push_room;
  logic   [NumWriteClients-1:0] response_known;
  logic   [NumWriteClients-1:0] response_error_right;

  function automatic logic crosses(burst_t burst);
    return {1'b0, burst.addr[PageBeatW-1:0]} + {5'b0, burst.len} >= 9'(1 << PageBeatW);
  endfunction

  always_comb begin
    aw_burst   = pending[m_axi_awid][issue_q[m_axi_awid]];
    aw_known   = issued_q[m_axi_awid] + completed_q[m_axi_awid] < count_q[m_axi_awid];
    aw_crosses = crosses(aw_burst);
    if (aw_crosses && !second_q[m_axi_awid]) begin
      expected_addr = aw_burst.addr;
      expected_len = ~aw_burst.addr[MemLenW-1:0];
      expected_last_piece = 1'b0;
    end else if (aw_crosses) begin
      expected_addr = {aw_burst.addr[BeatAddrW-1:PageBeatW] + 1'b1, PageBeatW'(0)};
      expected_len = aw_burst.addr[MemLenW-1:0] + aw_burst.len;
      expected_last_piece = 1'b1;
    end else begin
      expected_addr = aw_burst.addr;
      expected_len = aw_burst.len;
      expected_last_piece = 1'b1;
    end
    aw_match = aw_known && m_axi_awaddr[AxiAddrW-1:BeatShift] == expected_addr &&
        m_axi_awlen == 8'(expected_len);

    b_burst = pending[m_axi_bid][complete_q[m_axi_bid]];
    b_known = issued_q[m_axi_bid] != '0 || (second_q[m_axi_bid] && !b_second_q[m_axi_bid]);
    b_last_piece = !crosses(b_burst) || b_second_q[m_axi_bid];
    b_error = m_axi_bresp[1] || (b_second_q[m_axi_bid] && b_error_q[m_axi_bid]);
  end

  a_aw_is_next_piece :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_match)
  else
    $error(
        "%m: AW id %0d addr 0x%08x len %0d is not the next piece of that ID",
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen
    );

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_known)
  else $error("%m: B for id %0d with no piece outstanding (slave fault)", m_axi_bid);

  for (genvar client = 0; client < NumWriteClients; client++) begin : g_client_score
    logic [AxiIdW-1:0] request_id;
    logic [AxiIdW-1:0] response_id;

    assign request_id = {MemClientW'(client), client_aw_tag[client]};
    assign response_id = {MemClientW'(client), client_b_tag[client]};
    assign push_room[client] = count_q[request_id] < (PtrW + 1)'(Depth);
    assign response_known[client] = completed_q[response_id] != '0;
    assign response_error_right[client] =
        client_b_error[client] == done_error[response_id][head_q[response_id]];

    a_scoreboard_room :
    assert property (@(posedge clk) disable iff (!rst_n) client_aw_fire[client] |-> push_room[client])
    else $error("%m: checker scoreboard full");

    a_response_once :
    assert property (@(posedge clk) disable iff (!rst_n) client_b_fire[client] |-> response_known[client])
    else
      $error(
          "%m: client %0d response for tag %0d before its burst completed",
          client,
          client_b_tag[client]
      );

    a_response_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_b_fire[client] && response_known[client] |-> response_error_right[client])
    else $error("%m: client %0d b_error does not merge the piece responses", client);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IdSpace; id++) begin
        tail_q[id]      <= '0;
        issue_q[id]     <= '0;
        complete_q[id]  <= '0;
        head_q[id]      <= '0;
        count_q[id]     <= '0;
        issued_q[id]    <= '0;
        completed_q[id] <= '0;
        second_q[id]    <= 1'b0;
        b_second_q[id]  <= 1'b0;
        b_error_q[id]   <= 1'b0;
      end
    end else begin
      // Requests
      for (int client = 0; client < NumWriteClients; client++) begin
        if (client_aw_fire[client]) begin
          automatic logic [AxiIdW-1:0] id = {MemClientW'(client), client_aw_tag[client]};
          pending[id][tail_q[id]] <= '{
              addr: client_aw_addr[client][AxiAddrW-1:BeatShift],
              len: client_aw_len[client]
          };
          tail_q[id] <= tail_q[id] + 1'b1;
        end
      end

      // Pieces
      if (aw_fire && aw_known) begin
        if (expected_last_piece) begin
          issue_q[m_axi_awid]  <= issue_q[m_axi_awid] + 1'b1;
          second_q[m_axi_awid] <= 1'b0;
        end else begin
          second_q[m_axi_awid] <= 1'b1;
        end
      end

      // Piece responses
      if (b_fire && b_known) begin
        if (b_last_piece) begin
          done_error[m_axi_bid][complete_q[m_axi_bid]] <= b_error;
          complete_q[m_axi_bid] <= complete_q[m_axi_bid] + 1'b1;
          b_second_q[m_axi_bid] <= 1'b0;
        end else begin
          b_second_q[m_axi_bid] <= 1'b1;
          b_error_q[m_axi_bid]  <= m_axi_bresp[1];
        end
      end

      // Client responses
      for (int client = 0; client < NumWriteClients; client++) begin
        if (client_b_fire[client]) begin
          automatic logic [AxiIdW-1:0] id = {MemClientW'(client), client_b_tag[client]};
          head_q[id] <= head_q[id] + 1'b1;
        end
      end

      // Counts
      for (int id = 0; id < IdSpace; id++) begin
        automatic logic push = 1'b0;
        automatic logic pop = 1'b0;
        automatic
        logic
        issue_done = aw_fire && aw_known && expected_last_piece && m_axi_awid == AxiIdW'(id);
        automatic logic complete = b_fire && b_known && b_last_piece && m_axi_bid == AxiIdW'(id);
        for (int client = 0; client < NumWriteClients; client++) begin
          if (client_aw_fire[client] && {MemClientW'(client), client_aw_tag[client]} == AxiIdW'(id))
            push = 1'b1;
          if (client_b_fire[client] && {MemClientW'(client), client_b_tag[client]} == AxiIdW'(id))
            pop = 1'b1;
        end
        count_q[id]     <= count_q[id] + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
        issued_q[id]    <= issued_q[id] + (PtrW + 1)'(issue_done) - (PtrW + 1)'(complete);
        completed_q[id] <= completed_q[id] + (PtrW + 1)'(complete) - (PtrW + 1)'(pop);
      end
    end
  end

endmodule
