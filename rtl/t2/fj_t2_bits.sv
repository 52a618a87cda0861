// Header bit packer. Runs of up to 32 bits are packed MSB first into bytes,
// and a byte that follows 0xFF takes only seven bits. A flush pads the last
// byte with zeros, adds 0x00 after a final 0xFF, and ends the header. Bytes
// leave one per cycle, gathered into entries of up to 16 bytes.
module fj_t2_bits
  import fj_pkg::*;
  import fj_t2_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // bit runs
    input  logic                        run_valid,
    output logic                        run_ready,
    input  logic [  BitCountW-1:0]      run_count,
    input  logic [  BitChunkW-1:0]      run_value,
    input  logic                        run_flush,
    // header bytes
    output logic                        entry_valid,
    input  logic                        entry_ready,
    output logic [  BeatBytes-1:0][7:0] entry_data,
    output logic [ChunkCountW-1:0]      entry_count,
    output logic                        entry_end,
    output logic                        idle
);

  localparam int unsigned AccW = 2 * BitChunkW;
  localparam int unsigned FillW = $clog2(AccW + 1);

  logic [       AccW-1:0]      acc_q;
  logic [      FillW-1:0]      fill_q;
  logic                        after_ff_q;
  logic                        flush_q;
  logic [      FillW-1:0]      capacity;
  logic                        byte_out;
  logic                        pad_out;
  logic                        stuff_out;
  logic [            7:0]      byte_value;
  logic [            7:0]      top_bits;
  logic                        take;
  logic                        gather_room;
  logic [  BeatBytes-1:0][7:0] gather_q;
  logic [ChunkCountW-1:0]      gather_count_q;
  logic                        gather_end_q;
  logic                        gather_full_q;
  logic                        finish;

  assign capacity = after_ff_q ? FillW'(7) : FillW'(8);
  assign run_ready = rst_n && !flush_q && fill_q <= FillW'(BitChunkW);
  assign take = run_valid && run_ready;

  // Byte sources: whole bytes, then the padded last byte, then the stuffing 0x00
  assign gather_room = !gather_full_q;
  assign byte_out = gather_room && fill_q >= capacity;
  assign pad_out = gather_room && flush_q && fill_q < capacity && fill_q != '0;
  assign stuff_out = gather_room && flush_q && fill_q == '0 && after_ff_q;
  assign finish = gather_room && flush_q && fill_q == '0 && !after_ff_q;

  always_comb begin
    top_bits = 8'(acc_q >> (fill_q - capacity));
    if (after_ff_q) top_bits[7] = 1'b0;
    if (pad_out) begin
      byte_value = 8'(acc_q << (capacity - fill_q));
      if (after_ff_q) byte_value[7] = 1'b0;
    end else if (stuff_out) begin
      byte_value = 8'h00;
    end else begin
      byte_value = top_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q     <= '0;
      after_ff_q <= 1'b0;
      flush_q    <= 1'b0;
    end else begin
      if (take) begin
        acc_q  <= (acc_q << run_count) | AccW'(run_value);
        fill_q <= fill_q + FillW'(run_count) - (byte_out ? capacity : '0);
        if (run_flush) flush_q <= 1'b1;
      end else if (byte_out) begin
        fill_q <= fill_q - capacity;
      end else if (pad_out) begin
        fill_q <= '0;
      end
      if (byte_out || pad_out) begin
        after_ff_q <= byte_value == 8'hFF;
      end else if (stuff_out || finish) begin
        after_ff_q <= 1'b0;
      end
      if (finish) flush_q <= 1'b0;
    end
  end

  // Gather into entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_count_q <= '0;
      gather_full_q  <= 1'b0;
      gather_end_q   <= 1'b0;
    end else begin
      if (entry_valid && entry_ready) begin
        gather_count_q <= '0;
        gather_full_q  <= 1'b0;
        gather_end_q   <= 1'b0;
      end else if (byte_out || pad_out || stuff_out) begin
        gather_count_q <= gather_count_q + 1'b1;
        gather_full_q  <= gather_count_q == ChunkCountW'(BeatBytes - 1);
      end else if (finish) begin
        gather_full_q <= 1'b1;
        gather_end_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (byte_out || pad_out || stuff_out) gather_q[gather_count_q[ChunkCountW-2:0]] <= byte_value;
  end

  assign entry_valid = gather_full_q;
  assign entry_data = gather_q;
  assign entry_count = gather_count_q;
  assign entry_end = gather_end_q;
  assign idle = !flush_q && fill_q == '0 && !gather_full_q && gather_count_q == '0;

endmodule
