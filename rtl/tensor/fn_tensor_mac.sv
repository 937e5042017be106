// One MAC cell of the tensor array: product, accumulator and hold word of a weight lane and token

`include "fn_assert.svh"

module fn_tensor_mac
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input operand_t weight_i,
    input operand_t act_i,
    input logic     clear_i,
    input logic     add_i,

    input  logic capture_i,
    input  logic shift_i,
    input  acc_t hold_next_i,
    output acc_t hold_o
);

  product_t product_q;
  acc_t acc_q, sum;
  acc_t hold_q;

  // Multiply
  always_ff @(posedge clk_i) begin
    product_q <= weight_i * act_i;
  end

  // Accumulate
  assign sum = acc_q + acc_t'(product_q);

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      acc_q <= '0;
    end else if (add_i) begin
      acc_q <= sum;
    end
  end

  // Hold word
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      hold_q <= sum;
    end else if (shift_i) begin
      hold_q <= hold_next_i;
    end
  end

  assign hold_o = hold_q;

  // Checks
  `FN_ASSERT(capture_has_add_a, capture_i |-> add_i)

endmodule
