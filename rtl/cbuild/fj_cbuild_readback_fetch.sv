// Read requests and prefetch buffer of the block read-back. The buffer is
// one 512 x 128 RAM cut into 64 chunks of eight beats. Each channel holds a
// list of chunks in request order, and a burst is issued only once the
// channel's chunks have room for all of its beats, so read data is always
// taken. The channel number is the read tag, which keeps each channel's data
// in request order, so a channel's beats land one after another in its
// chunks and the fill ports read them back in the same order.
module fj_cbuild_readback_fetch
  import fj_pkg::*;
  import fj_cbuild_readback_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // bursts of the channels
    input  logic               [ NumChannels-1:0]                  burst_pending,
    input  logic               [ NumChannels-1:0][  BeatAddrW-1:0] burst_addr,
    input  logic               [ NumChannels-1:0][BurstBeatsW-1:0] burst_beats,
    output logic               [ NumChannels-1:0]                  burst_issue,
           fj_mem_rd_if.client                                     readback_rd,
    // beat reads of the fill ports
    input  logic               [NumFillPorts-1:0]                  read_request,
    input  channel_t           [NumFillPorts-1:0]                  read_channel,
    output logic               [NumFillPorts-1:0]                  read_grant,
    output logic               [NumFillPorts-1:0]                  beat_valid,
    output logic               [    AxiDataW-1:0]                  beat_data,
    output logic                                                   beat_error
);

  localparam int unsigned ListPtrW = ChannelChunkW + 1;
  localparam int unsigned ReservedW = ChannelChunkW + ChunkBeatW + 1;

  logic                                       enable_q;

  // Chunk lists
  logic     [    NumChunks-1:0]               free_q;
  logic     [   FreeCountW-1:0]               free_count_q;
  logic                                       above_floors;
  logic     [  NumChannels-1:0][ListPtrW-1:0] held;
  logic     [ChannelChunks-1:0][  ChunkW-1:0] list_q        [NumChannels];
  logic     [     ListPtrW-1:0]               alloc_ptr_q   [NumChannels];
  logic     [     ListPtrW-1:0]               write_ptr_q   [NumChannels];
  logic     [     ListPtrW-1:0]               read_ptr_q    [NumChannels];
  logic     [   ChunkBeatW-1:0]               write_offset_q[NumChannels];
  logic     [   ChunkBeatW-1:0]               read_offset_q [NumChannels];
  logic     [    ReservedW-1:0]               reserved_q    [NumChannels];
  logic     [ ChannelBeatW-1:0]               avail_q       [NumChannels];
  logic     [  NumChannels-1:0]               alloc_need;
  logic                                       free_found;
  logic     [       ChunkW-1:0]               free_index;
  logic                                       alloc_valid;
  logic     [  NumChannels-1:0]               alloc_grant;
  logic     [     ChannelW-1:0]               alloc_channel;
  // verilator lint_off UNUSEDSIGNAL
  // Only the grant vector of the allocation arbiter is used
  logic     [     ChannelW-1:0]               alloc_index;
  // verilator lint_on UNUSEDSIGNAL

  // Bursts
  logic     [  NumChannels-1:0]               issue_ok;
  logic                                       issue_valid;
  logic     [  NumChannels-1:0]               issue_grant;
  logic     [     ChannelW-1:0]               issue_channel;
  logic                                       issue_ready;
  logic                                       ar_valid_q;
  logic     [    BeatAddrW-1:0]               ar_beat_q;
  logic     [      MemLenW-1:0]               ar_len_q;
  logic     [      MemTagW-1:0]               ar_tag_q;

  // Read data
  logic                                       r_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // Tags are channel numbers, so the top tag bit stays zero
  logic     [      MemTagW-1:0]               r_tag_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [     AxiDataW-1:0]               r_data_q;
  logic                                       r_error_q;
  channel_t                                   r_channel;
  logic     [PrefetchAddrW-1:0]               write_addr;
  logic     [PrefetchBeats-1:0]               error_q;

  // Beat reads
  logic                                       read_turn_q;
  logic     [ NumFillPorts-1:0]               read_ok;
  logic                                       read_fire;
  channel_t                                   read_ch;
  logic     [PrefetchAddrW-1:0]               read_addr;
  logic     [ NumFillPorts-1:0]               beat_port_q;
  logic                                       chunk_done;

  always_ff @(posedge clk) begin
    if (!rst_n) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Chunk allocation, one per cycle, to a channel whose next burst lacks room
  assign above_floors = free_count_q > FreeCountW'(FloorChunks * NumChannels);

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      held[c] = alloc_ptr_q[c] - read_ptr_q[c];
      alloc_need[c] = burst_pending[c] && reserved_q[c] < ReservedW'(burst_beats[c]) &&
          held[c] < ListPtrW'(ChannelChunks) && (held[c] < ListPtrW'(FloorChunks) || above_floors);
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int i = NumChunks - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        free_found = 1'b1;
        free_index = ChunkW'(i);
      end
    end
  end

  fj_rr_arb #(
      .N(NumChannels)
  ) u_alloc_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (alloc_need),
      .hold       (1'b0),
      .ready      (free_found),
      .grant_valid(alloc_valid),
      .grant      (alloc_grant),
      .grant_index(alloc_index)
  );

  assign alloc_channel = alloc_index;

  // Burst issue, one per cycle, to a channel whose chunks have room for it
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      issue_ok[c] = burst_pending[c] && reserved_q[c] >= ReservedW'(burst_beats[c]);
    end
  end

  assign issue_ready = enable_q && (!ar_valid_q || readback_rd.ar_ready);

  fj_rr_arb #(
      .N(NumChannels)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_ok),
      .hold       (1'b0),
      .ready      (issue_ready),
      .grant_valid(issue_valid),
      .grant      (issue_grant),
      .grant_index(issue_channel)
  );

  assign burst_issue = issue_ready ? issue_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (issue_ready) begin
      ar_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_ready && issue_valid) begin
      ar_beat_q <= burst_addr[issue_channel];
      ar_len_q  <= MemLenW'(burst_beats[issue_channel] - 1'b1);
      ar_tag_q  <= MemTagW'(issue_channel);
    end
  end

  assign readback_rd.ar_valid = ar_valid_q;
  assign readback_rd.ar_addr  = {ar_beat_q, BeatShift'(0)};
  assign readback_rd.ar_len   = ar_len_q;
  assign readback_rd.ar_tag   = ar_tag_q;

  // Read data is always taken; its room was reserved with the burst
  assign readback_rd.r_ready  = enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= readback_rd.r_valid && enable_q;
  end

  always_ff @(posedge clk) begin
    if (readback_rd.r_valid) begin
      r_tag_q   <= readback_rd.r_tag;
      r_data_q  <= readback_rd.r_data;
      r_error_q <= readback_rd.r_error;
    end
  end

  assign r_channel = channel_t'(r_tag_q);
  assign write_addr = {
    list_q[r_channel][write_ptr_q[r_channel][ChannelChunkW-1:0]], write_offset_q[r_channel]
  };

  // Beat reads, one per cycle, alternating between the fill ports
  always_comb begin
    for (int p = 0; p < NumFillPorts; p++) begin
      read_ok[p] = read_request[p] && avail_q[read_channel[p]] != '0;
    end
    read_grant = '0;
    if (read_ok[read_turn_q]) read_grant[read_turn_q] = 1'b1;
    else if (read_ok[!read_turn_q]) read_grant[!read_turn_q] = 1'b1;
  end

  assign read_fire = read_grant != '0;
  assign read_ch = read_grant[1] ? read_channel[1] : read_channel[0];
  assign read_addr = {
    list_q[read_ch][read_ptr_q[read_ch][ChannelChunkW-1:0]], read_offset_q[read_ch]
  };
  assign chunk_done = read_fire && read_offset_q[read_ch] == ChunkBeatW'(ChunkBeats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn_q <= 1'b0;
      beat_port_q <= '0;
    end else begin
      if (read_fire) read_turn_q <= !read_grant[1];
      beat_port_q <= read_grant;
    end
  end

  assign beat_valid = beat_port_q;

  fj_ram_1r1w #(
      .DEPTH(PrefetchBeats),
      .WIDTH(AxiDataW)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (read_fire),
      .read_addr (read_addr),
      .read_data (beat_data),
      .write_en  (r_valid_q),
      .write_addr(write_addr),
      .write_data(r_data_q)
  );

  // Error flag of every buffered beat
  always_ff @(posedge clk) begin
    if (r_valid_q) error_q[write_addr] <= r_error_q;
    if (read_fire) beat_error <= error_q[read_addr];
  end

  // Chunk lists and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
      free_count_q <= FreeCountW'(NumChunks);
      for (int c = 0; c < NumChannels; c++) begin
        alloc_ptr_q[c]    <= '0;
        write_ptr_q[c]    <= '0;
        read_ptr_q[c]     <= '0;
        write_offset_q[c] <= '0;
        read_offset_q[c]  <= '0;
        reserved_q[c]     <= '0;
        avail_q[c]        <= '0;
      end
    end else begin
      free_count_q <= free_count_q + FreeCountW'(chunk_done) -
          FreeCountW'(alloc_valid && free_found);
      for (int i = 0; i < NumChunks; i++) begin
        if (alloc_valid && free_found && free_index == ChunkW'(i)) free_q[i] <= 1'b0;
        if (chunk_done &&
            list_q[read_ch][read_ptr_q[read_ch][ChannelChunkW-1:0]] == ChunkW'(i)) begin
          free_q[i] <= 1'b1;
        end
      end

      for (int c = 0; c < NumChannels; c++) begin
        logic allocated;
        logic issued;
        logic written;
        logic taken;
        allocated = alloc_valid && free_found && alloc_grant[c];
        issued = burst_issue[c];
        written = r_valid_q && r_channel == channel_t'(c);
        taken = read_fire && read_ch == channel_t'(c);

        if (allocated) alloc_ptr_q[c] <= alloc_ptr_q[c] + 1'b1;
        reserved_q[c] <= reserved_q[c] + (allocated ? ReservedW'(ChunkBeats) : '0) -
            (issued ? ReservedW'(burst_beats[c]) : '0);
        avail_q[c] <= avail_q[c] + ChannelBeatW'(written) - ChannelBeatW'(taken);

        if (written) begin
          write_offset_q[c] <= write_offset_q[c] + 1'b1;
          if (write_offset_q[c] == ChunkBeatW'(ChunkBeats - 1))
            write_ptr_q[c] <= write_ptr_q[c] + 1'b1;
        end
        if (taken) begin
          read_offset_q[c] <= read_offset_q[c] + 1'b1;
          if (read_offset_q[c] == ChunkBeatW'(ChunkBeats - 1))
            read_ptr_q[c] <= read_ptr_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && free_found) begin
      list_q[alloc_channel][alloc_ptr_q[alloc_channel][ChannelChunkW-1:0]] <= free_index;
    end
  end

endmodule
