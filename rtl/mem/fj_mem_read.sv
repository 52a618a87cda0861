// Read side of the DRAM port. Client requests wait in skid buffers, a
// round-robin arbiter feeds the request stage, and pieces leave through a
// registered AR slice. R beats pass through two registers, the second one
// shared by the clients with a valid per client, and are never held back,
// because every client reserves room for a burst before its request. The
// last beat of the first piece of a split burst reaches its client without
// r_last.
module fj_mem_read
  import fj_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     enable,
    input  logic  [NumReadClients-1:0]               client_ar_valid,
    output logic  [NumReadClients-1:0]               client_ar_ready,
    input  addr_t [NumReadClients-1:0]               client_ar_addr,
    input  logic  [NumReadClients-1:0][ MemLenW-1:0] client_ar_len,
    input  logic  [NumReadClients-1:0][ MemTagW-1:0] client_ar_tag,
    output logic  [NumReadClients-1:0]               client_r_valid,
    output logic  [NumReadClients-1:0][AxiDataW-1:0] client_r_data,
    output logic  [NumReadClients-1:0]               client_r_last,
    output logic  [NumReadClients-1:0]               client_r_error,
    output logic  [NumReadClients-1:0][ MemTagW-1:0] client_r_tag,
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    output logic  [        AxiIdW-1:0]               m_axi_arid,
    output logic  [      AxiAddrW-1:0]               m_axi_araddr,
    output logic  [       AxiLenW-1:0]               m_axi_arlen,
    output logic  [               2:0]               m_axi_arsize,
    output logic  [               1:0]               m_axi_arburst,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready,
    input  logic  [        AxiIdW-1:0]               m_axi_rid,
    input  logic  [      AxiDataW-1:0]               m_axi_rdata,
    input  logic  [               1:0]               m_axi_rresp,
    input  logic                                     m_axi_rlast
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;
  localparam int unsigned IdSpace = 1 << AxiIdW;
  localparam int unsigned NumIds = NumReadClients << MemTagW;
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
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } beat_t;

  typedef struct packed {
    logic [MemTagW-1:0]  tag;
    logic [AxiDataW-1:0] data;
    logic                error;
    logic                last;
  } client_beat_t;

  logic         [NumReadClients-1:0] request_valid;
  logic         [NumReadClients-1:0] request_ready;
  request_t                          request          [NumReadClients];
  logic         [NumReadClients-1:0] request_in_ready;
  logic                              grant_valid;
  logic         [NumReadClients-1:0] grant;
  logic         [    MemClientW-1:0] grant_index;
  request_t                          granted;
  logic                              issue_ready;
  logic                              piece_valid;
  logic                              piece_ready;
  piece_t                            piece;
  piece_t                            ar_out;
  logic                              response_valid_q;
  beat_t                             response_q;
  logic         [    MemClientW-1:0] response_client;
  logic         [       IdSpace-1:0] hidden;
  logic                              response_pop;
  logic         [NumReadClients-1:0] beat_valid_q;
  client_beat_t                      beat_q;

  // Client requests
  for (genvar client = 0; client < NumReadClients; client++) begin : g_request
    fj_skid #(
        .WIDTH($bits(request_t))
    ) u_request_skid (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(client_ar_valid[client] && enable),
        .in_ready(request_in_ready[client]),
        .in_data({
          client_ar_addr[client][AxiAddrW-1:BeatShift], client_ar_len[client], client_ar_tag[client]
        }),
        .out_valid(request_valid[client]),
        .out_ready(request_ready[client]),
        .out_data(request[client])
    );

    assign client_ar_ready[client] = request_in_ready[client] && enable;
    assign request_ready[client]   = grant[client] && issue_ready;
  end

  // Arbitration
  fj_rr_arb #(
      .N(NumReadClients)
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

  assign granted = request[grant_index];

  // Request stage and split
  fj_mem_issue #(
      .NUM_IDS        (NumIds),
      .MAX_OUTSTANDING(MaxReadsOutstanding)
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
      .done_valid(response_pop && response_q.last),
      .done_id   (response_q.id),
      .hidden    (hidden)
  );

  // AR slice
  fj_skid #(
      .WIDTH          ($bits(piece_t)),
      .VALID_FROM_FLOP(1'b1)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (piece_valid),
      .in_ready (piece_ready),
      .in_data  (piece),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = {ar_out.addr, BeatShift'(0)};
  assign m_axi_arlen   = AxiLenW'(ar_out.len);
  assign m_axi_arsize  = 3'(BeatShift);
  assign m_axi_arburst = BurstIncr;

  // R entry
  // RREADY stays high out of reset. No client may refuse a beat, so the
  // response path never stalls.
  assign m_axi_rready = enable;

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= m_axi_rvalid && m_axi_rready;
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready)
      response_q <= {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
  end

  // R steering
  // The split record is read one cycle after the beat entered, so the last
  // beat of a first piece has already updated it when the next piece of the
  // same ID arrives.
  assign response_client = response_q.id[AxiIdW-1-:MemClientW];
  assign response_pop    = response_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
    end else begin
      for (int client = 0; client < NumReadClients; client++) begin
        beat_valid_q[client] <= response_valid_q && response_client == MemClientW'(client);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid_q) begin
      beat_q.tag   <= response_q.id[MemTagW-1:0];
      beat_q.data  <= response_q.data;
      beat_q.error <= response_q.resp[1];
      beat_q.last  <= response_q.last && !hidden[response_q.id];
    end
  end

  assign client_r_valid = beat_valid_q;

  // r_last is gated with valid, so it is known from reset on
  for (genvar client = 0; client < NumReadClients; client++) begin : g_beat
    assign client_r_data[client]  = beat_q.data;
    assign client_r_last[client]  = beat_valid_q[client] && beat_q.last;
    assign client_r_error[client] = beat_q.error;
    assign client_r_tag[client]   = beat_q.tag;
  end

endmodule
