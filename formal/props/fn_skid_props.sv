// Reference queue of two entries for fn_skid and the slice's end-to-end properties

`include "fn_assert.svh"

module fn_skid_props #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o
);

  logic [WIDTH-1:0] head_d, head_q, tail_d, tail_q;
  logic [1:0] size_d, size_q;
  logic push, pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Reference queue
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    size_d = size_q;
    if (pop) begin
      head_d = tail_q;
      size_d = size_d - 1'b1;
    end
    if (push && size_d == 2'd0) begin
      head_d = in_data_i;
      size_d = 2'd1;
    end else if (push && size_d == 2'd1) begin
      tail_d = in_data_i;
      size_d = 2'd2;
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
    head_q <= head_d;
    tail_q <= tail_d;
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
      valid_when_held_i : assert (out_valid_o == (size_q != 2'd0));
      head_in_order_i : assert (!out_valid_o || out_data_o == head_q);
      ready_while_room_i : assert (in_ready_o == (size_q != 2'd2));
      nothing_dropped_i : assert (!(push && size_q == 2'd2 && !pop));
    end
  end
`else
  // Simulation form
  `FN_ASSERT(valid_when_held_a, size_q != 2'd0 |-> out_valid_o)
  `FN_ASSERT(nothing_invented_a, size_q == 2'd0 |-> !out_valid_o)
  `FN_ASSERT(head_in_order_a, out_valid_o |-> out_data_o == head_q)
  `FN_ASSERT(ready_while_room_a, size_q != 2'd2 |-> in_ready_o)
  `FN_ASSERT(nothing_dropped_a, size_q == 2'd2 |-> !in_ready_o)
`endif

endmodule

bind fn_skid fn_skid_props #(.WIDTH(WIDTH)) u_fn_skid_props (.*);
