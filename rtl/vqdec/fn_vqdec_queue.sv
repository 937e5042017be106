// Small FIFO in flops that can be emptied in one cycle.
// It works like the library FIFO, but a flush drops every entry, and in_ready_o comes from
// the count alone, so it never depends on out_ready_i.

`include "fn_assert.svh"

module fn_vqdec_queue #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic [      WIDTH-1:0] in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic [      WIDTH-1:0] out_data_o,
    output logic [COUNT_WIDTH-1:0] count_o
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("fn_vqdec_queue: DEPTH must be a power of two and at least 2");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q, read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic push, pop;

  assign in_ready_o = count_q != COUNT_WIDTH'(DEPTH);
  assign out_valid_o = count_q != '0;
  assign out_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + POINTER_WIDTH'(push);
      read_pointer_q <= read_pointer_q + POINTER_WIDTH'(pop);
      count_q <= count_q + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data_i;
    end
  end

  // Checks
  `FN_ASSERT(count_in_range_a, count_q <= COUNT_WIDTH'(DEPTH))
  `FN_ASSERT(pointers_agree_a, write_pointer_q == POINTER_WIDTH'(read_pointer_q + count_q))
  `FN_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `FN_ASSERT_KNOWN(flush_known_a, flush_i)

endmodule
