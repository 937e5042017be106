// In-order command queue in flops, emptied at once by an abort of its context

`include "fn_assert.svh"

module fn_sched_queue
  import fn_pkg::*;
  import fn_sched_pkg::*;
#(
    parameter int unsigned DEPTH = QueueDepth,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic   push_i,
    output logic   full_o,
    input  entry_t push_entry_i,

    output logic   head_valid_o,
    input  logic   pop_i,
    output entry_t head_o,
    output logic   empty_o
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("fn_sched_queue: DEPTH must be a power of two and at least 2");
  end

  entry_t storage_q[DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q, read_pointer_q;
  logic [COUNT_WIDTH-1:0] count_q;

  assign full_o = count_q == COUNT_WIDTH'(DEPTH);
  assign empty_o = count_q == '0;
  assign head_valid_o = !empty_o;
  assign head_o = storage_q[read_pointer_q];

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
      if (push_i) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_i) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(push_i) - COUNT_WIDTH'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_pointer_q] <= push_entry_i;
    end
  end

  // Checks
  `FN_ASSERT(no_push_when_full_a, push_i |-> !full_o)
  `FN_ASSERT(no_pop_when_empty_a, pop_i |-> !empty_o)
  `FN_ASSERT(count_in_range_a, count_q <= COUNT_WIDTH'(DEPTH))
  `FN_ASSERT(pointers_agree_a, write_pointer_q == POINTER_WIDTH'(read_pointer_q + count_q))
  `FN_ASSERT_KNOWN(push_known_a, push_i)
  `FN_ASSERT_KNOWN(pop_known_a, pop_i)

endmodule
