// Write side of the DRAM port. Address requests are arbitrated and split as
// on the read side. Each piece that completes its AW handshake queues its
// client and length, and the W stage takes exactly that many beats from that
// client, so W follows AW order and never runs ahead of its address. B
// responses of a split burst are merged into one, with the first piece's
// error held per ID, and every client takes its responses at once, so the B
// path never stalls.
module fj_mem_write
  import fj_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      enable,
    input  logic  [NumWriteClients-1:0]               client_aw_valid,
    output logic  [NumWriteClients-1:0]               client_aw_ready,
    input  addr_t [NumWriteClients-1:0]               client_aw_addr,
    input  logic  [NumWriteClients-1:0][ MemLenW-1:0] client_aw_len,
    input  logic  [NumWriteClients-1:0][ MemTagW-1:0] client_aw_tag,
    input  logic  [NumWriteClients-1:0]               client_w_valid,
    output logic  [NumWriteClients-1:0]               client_w_ready,
    input  logic  [NumWriteClients-1:0][AxiDataW-1:0] client_w_data,
    input  logic  [NumWriteClients-1:0][AxiStrbW-1:0] client_w_strb,
    output logic  [NumWriteClients-1:0]               client_b_valid,
    output logic  [NumWriteClients-1:0]               client_b_error,
    output logic  [NumWriteClients-1:0][ MemTagW-1:0] client_b_tag,
    output logic                                      m_axi_awvalid,
    input  logic                                      m_axi_awready,
    output logic  [         AxiIdW-1:0]               m_axi_awid,
    output logic  [       AxiAddrW-1:0]               m_axi_awaddr,
    output logic  [        AxiLenW-1:0]               m_axi_awlen,
    output logic  [                2:0]               m_axi_awsize,
    output logic  [                1:0]               m_axi_awburst,
    output logic                                      m_axi_wvalid,
    input  logic                                      m_axi_wready,
    output logic  [       AxiDataW-1:0]               m_axi_wdata,
    output logic  [       AxiStrbW-1:0]               m_axi_wstrb,
    output logic                                      m_axi_wlast,
    input  logic                                      m_axi_bvalid,
    output logic                                      m_axi_bready,
    input  logic  [         AxiIdW-1:0]               m_axi_bid,
    input  logic  [                1:0]               m_axi_bresp
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;
  localparam int unsigned IdSpace = 1 << AxiIdW;
  localparam int unsigned ClientSpace = 1 << MemClientW;
  localparam int unsigned NumIds = NumWriteClients << MemTagW;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    logic [MemLenW-1:0]   len;
    logic [MemTagW-1:0]   tag;
  } request_t;

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [BeatAddrW-1:0] addr;
    logic [MemLenW-1:0]   len;
  } piece_t;

  typedef struct packed {
    logic [MemClientW-1:0] client;
    logic [MemLenW-1:0]    len;
  } data_command_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } data_beat_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_beat_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } response_t;

  typedef struct packed {
    logic [MemTagW-1:0] tag;
    logic               error;
  } client_response_t;

  logic             [NumWriteClients-1:0] request_valid;
  logic             [NumWriteClients-1:0] request_ready;
  request_t                               request           [NumWriteClients];
  logic             [NumWriteClients-1:0] request_in_ready;
  logic                                   grant_valid;
  logic             [NumWriteClients-1:0] grant;
  logic             [     MemClientW-1:0] grant_index;
  request_t                               granted;
  logic                                   issue_ready;
  logic                                   piece_valid;
  logic                                   piece_ready;
  piece_t                                 piece;
  piece_t                                 aw_out;
  logic                                   aw_fire;
  logic                                   command_valid;
  logic                                   command_ready;
  data_command_t                          command;
  logic             [NumWriteClients-1:0] data_in_ready;
  logic             [    ClientSpace-1:0] data_valid;
  logic             [NumWriteClients-1:0] data_ready;
  data_beat_t                             data              [    ClientSpace];
  logic             [        MemLenW-1:0] beat_q;
  logic                                   beat_last;
  logic                                   beat_push;
  logic                                   axi_beat_ready;
  axi_beat_t                              axi_beat;
  axi_beat_t                              w_out;
  logic                                   response_valid_q;
  response_t                              response_q;
  logic             [     MemClientW-1:0] response_client;
  logic                                   response_known;
  logic                                   response_error;
  logic                                   response_hidden;
  logic             [        IdSpace-1:0] hidden;
  logic                                   response_pop;
  logic             [        IdSpace-1:0] first_error_q;
  // One response register serves every client, with a valid per client,
  // because a response is never held back
  logic             [NumWriteClients-1:0] client_valid_q;
  client_response_t                       client_response_q;

  // Client requests
  for (genvar client = 0; client < NumWriteClients; client++) begin : g_request
    fj_skid #(
        .WIDTH($bits(request_t))
    ) u_request_skid (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(client_aw_valid[client] && enable),
        .in_ready(request_in_ready[client]),
        .in_data({
          client_aw_addr[client][AxiAddrW-1:BeatShift], client_aw_len[client], client_aw_tag[client]
        }),
        .out_valid(request_valid[client]),
        .out_ready(request_ready[client]),
        .out_data(request[client])
    );

    assign client_aw_ready[client] = request_in_ready[client] && enable;
    assign request_ready[client]   = grant[client] && issue_ready;
  end

  // Arbitration
  fj_rr_arb #(
      .N(NumWriteClients)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request_valid),
      .hold       (1'b0),
      .ready      (issue_ready),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // Only three clients, so the 2-bit index is decoded rather than used to
  // index the array past its end
  always_comb begin
    granted = '0;
    for (int client = 0; client < NumWriteClients; client++) begin
      if (grant_index == MemClientW'(client)) granted = request[client];
    end
  end

  // Request stage and split
  fj_mem_issue #(
      .NUM_IDS        (NumIds),
      .MAX_OUTSTANDING(MaxWritesOutstanding)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (grant_valid),
      .in_ready  (issue_ready),
      .in_id     ({grant_index, granted.tag}),
      .in_addr   (granted.addr),
      .in_len    (granted.len),
      .out_valid (piece_valid),
      .out_ready (piece_ready),
      .out_id    (piece.id),
      .out_addr  (piece.addr),
      .out_len   (piece.len),
      .done_valid(response_pop && response_known),
      .done_id   (response_q.id),
      .hidden    (hidden)
  );

  // AW slice
  fj_skid #(
      .WIDTH          ($bits(piece_t)),
      .VALID_FROM_FLOP(1'b1)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (piece_valid),
      .in_ready (piece_ready),
      .in_data  (piece),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid    = aw_out.id;
  assign m_axi_awaddr  = {aw_out.addr, BeatShift'(0)};
  assign m_axi_awlen   = AxiLenW'(aw_out.len);
  assign m_axi_awsize  = 3'(BeatShift);
  assign m_axi_awburst = BurstIncr;
  assign aw_fire       = m_axi_awvalid && m_axi_awready;

  // W order
  // Every accepted piece is counted in the outstanding limit until its B
  // returns, so the queue cannot overflow and its ready and flags are left
  // open. The bound checker asserts that it is never pushed while full.
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH     ($bits(data_command_t)),
      .DEPTH     (MaxWritesOutstanding),
      .OUTPUT_REG(1'b1)
  ) u_command_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (aw_fire),
      .in_ready   (),
      .in_data    ({aw_out.id[AxiIdW-1-:MemClientW], aw_out.len}),
      .out_valid  (command_valid),
      .out_ready  (command_ready),
      .out_data   (command),
      .count      (),
      .full       (),
      .empty      (),
      .almost_full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Client write data
  for (genvar client = 0; client < ClientSpace; client++) begin : g_data
    if (client < NumWriteClients) begin : g_client
      fj_skid #(
          .WIDTH($bits(data_beat_t))
      ) u_data_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (client_w_valid[client] && enable),
          .in_ready (data_in_ready[client]),
          .in_data  ({client_w_data[client], client_w_strb[client]}),
          .out_valid(data_valid[client]),
          .out_ready(data_ready[client]),
          .out_data (data[client])
      );

      assign client_w_ready[client] = data_in_ready[client] && enable;
      assign data_ready[client]     = beat_push && command.client == MemClientW'(client);
    end else begin : g_none
      assign data_valid[client] = 1'b0;
      assign data[client]       = '0;
    end
  end

  // W beats
  assign beat_last     = beat_q == command.len;
  assign beat_push     = command_valid && data_valid[command.client] && axi_beat_ready;
  assign command_ready = beat_push && beat_last;

  assign axi_beat.data = data[command.client].data;
  assign axi_beat.strb = data[command.client].strb;
  assign axi_beat.last = beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_push) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  fj_skid #(
      .WIDTH          ($bits(axi_beat_t)),
      .VALID_FROM_FLOP(1'b1)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (axi_beat_ready),
      .in_data  (axi_beat),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  // Gated with valid so WLAST is known from reset, when the skid data is not
  assign m_axi_wlast  = m_axi_wvalid && w_out.last;

  // B entry
  // BREADY stays high out of reset, because no client may refuse a response
  assign m_axi_bready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= m_axi_bvalid && m_axi_bready;
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) response_q <= {m_axi_bid, m_axi_bresp};
  end

  // B merge and steering
  // A BID of a client that does not exist is dropped without counting, so a
  // faulty interconnect cannot underflow the outstanding count.
  assign response_client = response_q.id[AxiIdW-1-:MemClientW];
  assign response_known  = response_client < MemClientW'(NumWriteClients);
  assign response_hidden = hidden[response_q.id];
  assign response_error  = response_q.resp[1] || first_error_q[response_q.id];
  assign response_pop    = response_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_error_q <= '0;
    end else if (response_pop && response_known) begin
      first_error_q[response_q.id] <= response_hidden && response_q.resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client_valid_q <= '0;
    end else begin
      for (int client = 0; client < NumWriteClients; client++) begin
        client_valid_q[client] <= response_pop && !response_hidden &&
            response_client == MemClientW'(client);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (response_pop)
      client_response_q <= '{tag: response_q.id[MemTagW-1:0], error: response_error};
  end

  assign client_b_valid = client_valid_q;

  for (genvar client = 0; client < NumWriteClients; client++) begin : g_response
    assign client_b_error[client] = client_response_q.error;
    assign client_b_tag[client]   = client_response_q.tag;
  end

endmodule
