// Reference queue for fn_fifo and the FIFO's end-to-end properties

`include "fn_assert.svh"

module fn_fifo_props #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   in_valid_i,
    input logic                   in_ready_o,
    input logic [      WIDTH-1:0] in_data_i,
    input logic                   out_valid_o,
    input logic                   out_ready_i,
    input logic [      WIDTH-1:0] out_data_o,
    input logic [COUNT_WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] queue_d[DEPTH], queue_q[DEPTH];
  logic [COUNT_WIDTH-1:0] size_d, size_q;
  logic push, pop, full;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;
  assign full = size_q == COUNT_WIDTH'(DEPTH);

  // Reference queue, head in entry 0
  always_comb begin
    queue_d = queue_q;
    size_d  = size_q;
    if (pop) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        queue_d[index] = queue_q[index+1];
      end
      size_d = size_d - 1'b1;
    end
    if (push && size_d < COUNT_WIDTH'(DEPTH)) begin
      queue_d[size_d[COUNT_WIDTH-2:0]] = in_data_i;
      size_d = size_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= '0;
    end else begin
      size_q <= size_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      valid_when_held_i : assert (out_valid_o == (size_q != '0));
      head_in_order_i : assert (!out_valid_o || out_data_o == queue_q[0]);
      count_matches_i : assert (count_o == size_q);
      ready_while_room_i : assert (in_ready_o == (!full || out_ready_i));
      nothing_dropped_i : assert (!(push && full && !pop));
    end
  end
`else
  // Simulation form
  `FN_ASSERT(valid_when_held_a, size_q != '0 |-> out_valid_o)
  `FN_ASSERT(nothing_invented_a, size_q == '0 |-> !out_valid_o)
  `FN_ASSERT(head_in_order_a, out_valid_o |-> out_data_o == queue_q[0])
  `FN_ASSERT(count_matches_a, push && !pop |=> count_o == $past(count_o) + 1'b1)
  `FN_ASSERT(count_tracks_a, 1'b1 |-> count_o == size_q)
  `FN_ASSERT(ready_while_room_a, !full || out_ready_i |-> in_ready_o)
  `FN_ASSERT(nothing_dropped_a, full && !out_ready_i |-> !in_ready_o)
`endif

endmodule

bind fn_fifo fn_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fn_fifo_props (.*);
