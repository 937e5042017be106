// Synchronous FIFO in flops with valid/ready on both sides.
// The storage is a circular buffer addressed by read and write pointers, with a separate
// count for full and empty. A push is accepted while full when the head leaves in the same
// cycle, so in_ready_o depends on out_ready_i combinationally.

`include "fn_assert.svh"

module fn_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic [      WIDTH-1:0] in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic [      WIDTH-1:0] out_data_o,
    output logic [COUNT_WIDTH-1:0] count_o
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("fn_fifo: DEPTH must be a power of two and at least 2");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_d, write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_d, read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_d, count_q;
  logic push, pop, full, empty;

  assign full = count_q == COUNT_WIDTH'(DEPTH);
  assign empty = count_q == '0;

  assign out_valid_o = !empty;
  assign out_data_o = storage_q[read_pointer_q];
  assign in_ready_o = !full || out_ready_i;
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Pointers and count
  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d = read_pointer_q;
    count_d = count_q;
    if (push) begin
      write_pointer_d = write_pointer_q + 1'b1;
    end
    if (pop) begin
      read_pointer_d = read_pointer_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q <= read_pointer_d;
      count_q <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data_i;
    end
  end

  // Checks
  `FN_ASSERT(count_in_range_a, count_q <= COUNT_WIDTH'(DEPTH))
  `FN_ASSERT(no_overflow_a, full && in_valid_i && !out_ready_i |-> !in_ready_o)
  `FN_ASSERT(no_underflow_a, empty |-> !out_valid_o)
  `FN_ASSERT(pointers_agree_a, write_pointer_q == POINTER_WIDTH'(read_pointer_q + count_q))
  `FN_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `FN_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `FN_ASSERT_HANDSHAKE(in_handshake_a, in_valid_i, in_ready_o, in_data_i)
  `FN_ASSERT_HANDSHAKE(out_handshake_a, out_valid_o, out_ready_i, out_data_o)
  `FN_COVER(push_pop_full_c, full && push && pop)

endmodule
