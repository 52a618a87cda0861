// Synchronous FIFO of any depth. Small FIFOs keep their entries in flops,
// optionally with the head entry in its own register so that out_data comes
// straight from a flop. Large ones (or STORAGE "ram") write fj_ram_1r1w and
// prefetch into a two-entry output buffer, which hides the read latency at
// one transfer per cycle but adds two cycles from push to out_valid. RAM
// storage needs a DEPTH of at least 4 to sustain one transfer per cycle.
// Pointers wrap at DEPTH, so a flop array holds exactly DEPTH entries.
module fj_fifo
  import fj_ram_macro_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit OUTPUT_REG = 1'b0,
    parameter string STORAGE = "auto",
    parameter int unsigned ALMOST_FULL_LEVEL = DEPTH - 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count,
    output logic                  full,
    output logic                  empty,
    output logic                  almost_full
);

  localparam bit UseRam = STORAGE == "ram" || (STORAGE == "auto" && DEPTH * WIDTH > FlopMaxBits);
  localparam int unsigned PtrWidth = log2_ceil(DEPTH);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic                  full_q;
  logic                  almost_full_q;
  logic                  almost_full_next;

  // Reset reaches in_ready only. The state below ignores it, because reset
  // overrides every update, so no path runs from the reset input through the
  // occupancy.
  assign push = in_valid && !full_q;
  assign pop  = out_valid && out_ready;

  // Occupancy
  always_comb begin
    count_next = count_q;
    if (push && !pop) count_next = count_q + 1'b1;
    else if (pop && !push) count_next = count_q - 1'b1;
  end

  if (ALMOST_FULL_LEVEL == 0) begin : g_always_almost_full
    assign almost_full_next = 1'b1;
  end else begin : g_almost_full
    assign almost_full_next = count_next >= CountWidth'(ALMOST_FULL_LEVEL);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      full_q        <= 1'b0;
      almost_full_q <= 1'b0;
    end else begin
      count_q       <= count_next;
      full_q        <= count_next == CountWidth'(DEPTH);
      almost_full_q <= almost_full_next;
    end
  end

  // Nothing is taken during reset. out_valid comes from a flop, low from the
  // first edge in reset.
  assign in_ready    = rst_n && !full_q;
  assign count       = count_q;
  assign full        = full_q;
  assign almost_full = almost_full_q;
  assign empty       = !out_valid;

  function automatic logic [PtrWidth-1:0] advance(logic [PtrWidth-1:0] pointer);
    return pointer == PtrWidth'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  if (!UseRam && (!OUTPUT_REG || DEPTH == 1)) begin : g_flops
    logic [   WIDTH-1:0] memory      [DEPTH];
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic                nonempty_q;

    always_ff @(posedge clk) begin
      if (push) memory[write_ptr_q] <= in_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        nonempty_q  <= 1'b0;
      end else begin
        if (push) write_ptr_q <= advance(write_ptr_q);
        if (pop) read_ptr_q <= advance(read_ptr_q);
        nonempty_q <= count_next != '0;
      end
    end

    assign out_valid = nonempty_q;

    // Past the last entry, where no pointer goes, the read gives zero rather
    // than a value that synthesis is free to choose
    if (DEPTH == 2 ** PtrWidth) begin : g_read
      assign out_data = memory[read_ptr_q];
    end else begin : g_read_in_range
      assign out_data = read_ptr_q <= PtrWidth'(DEPTH - 1) ? memory[read_ptr_q] : '0;
    end

  end else if (!UseRam) begin : g_flops_head
    // The head entry lives in its own register and the other DEPTH - 1 in
    // the array. A push goes straight to the head when the array is empty
    // and the head is free or leaving.
    localparam int unsigned ArrayDepth = DEPTH - 1;
    localparam int unsigned ArrayPtrWidth = log2_ceil(ArrayDepth);

    logic [        WIDTH-1:0] memory       [ArrayDepth];
    logic [ArrayPtrWidth-1:0] write_ptr_q;
    logic [ArrayPtrWidth-1:0] read_ptr_q;
    logic [        WIDTH-1:0] head_q;
    logic                     head_valid_q;
    logic [        WIDTH-1:0] array_head;
    logic                     array_empty;
    logic                     push_head;
    logic                     push_array;
    logic                     pop_array;

    function automatic logic [ArrayPtrWidth-1:0] advance_array(logic [ArrayPtrWidth-1:0] pointer);
      return pointer == ArrayPtrWidth'(ArrayDepth - 1) ? '0 : pointer + 1'b1;
    endfunction

    // Past the last entry, where no pointer goes, the read gives zero
    if (ArrayDepth == 2 ** ArrayPtrWidth) begin : g_read
      assign array_head = memory[read_ptr_q];
    end else begin : g_read_in_range
      assign array_head = read_ptr_q <= ArrayPtrWidth'(ArrayDepth - 1) ? memory[read_ptr_q] : '0;
    end

    assign array_empty = count_q <= CountWidth'(1);
    assign push_head   = push && array_empty && (!head_valid_q || pop);
    assign push_array  = push && !push_head;
    assign pop_array   = pop && !array_empty;

    always_ff @(posedge clk) begin
      if (push_array) memory[write_ptr_q] <= in_data;
      if (push_head) head_q <= in_data;
      else if (pop_array) head_q <= array_head;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        head_valid_q <= 1'b0;
      end else begin
        if (push_array) write_ptr_q <= advance_array(write_ptr_q);
        if (pop_array) read_ptr_q <= advance_array(read_ptr_q);
        head_valid_q <= count_next != '0;
      end
    end

    assign out_valid = head_valid_q;
    assign out_data  = head_q;

  end else begin : g_ram
    // Entries wait in the RAM until the output buffer has room for them,
    // counting the read still in flight. A read issued in the cycle of a pop
    // lands in the slot that the pop frees.
    localparam int unsigned BufferDepth = 2;

    logic [  PtrWidth-1:0] write_ptr_q;
    logic [  PtrWidth-1:0] read_ptr_q;
    logic [CountWidth-1:0] stored_q;
    logic                  read_en;
    logic                  in_flight_q;
    logic [     WIDTH-1:0] read_data;
    logic [     WIDTH-1:0] buffer             [BufferDepth];
    logic                  buffer_write_ptr_q;
    logic                  buffer_read_ptr_q;
    logic [           1:0] buffer_count_q;
    logic [           1:0] buffer_count_next;
    logic [           1:0] slots_taken;

    fj_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (read_en),
        .read_addr (read_ptr_q),
        .read_data (read_data),
        .write_en  (push),
        .write_addr(write_ptr_q),
        .write_data(in_data)
    );

    // Prefetch
    assign slots_taken = buffer_count_q + {1'b0, in_flight_q};
    assign read_en = stored_q != '0 &&
        (slots_taken < 2'(BufferDepth) || (slots_taken == 2'(BufferDepth) && pop));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        stored_q    <= '0;
        in_flight_q <= 1'b0;
      end else begin
        if (push) write_ptr_q <= advance(write_ptr_q);
        if (read_en) read_ptr_q <= advance(read_ptr_q);
        if (push && !read_en) stored_q <= stored_q + 1'b1;
        else if (read_en && !push) stored_q <= stored_q - 1'b1;
        in_flight_q <= read_en;
      end
    end

    // Output buffer
    always_comb begin
      buffer_count_next = buffer_count_q;
      if (in_flight_q && !pop) buffer_count_next = buffer_count_q + 1'b1;
      else if (pop && !in_flight_q) buffer_count_next = buffer_count_q - 1'b1;
    end

    always_ff @(posedge clk) begin
      if (in_flight_q) buffer[buffer_write_ptr_q] <= read_data;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buffer_write_ptr_q <= 1'b0;
        buffer_read_ptr_q  <= 1'b0;
        buffer_count_q     <= '0;
      end else begin
        if (in_flight_q) buffer_write_ptr_q <= !buffer_write_ptr_q;
        if (pop) buffer_read_ptr_q <= !buffer_read_ptr_q;
        buffer_count_q <= buffer_count_next;
      end
    end

    assign out_valid = buffer_count_q != '0;
    assign out_data  = buffer[buffer_read_ptr_q];
  end

endmodule
