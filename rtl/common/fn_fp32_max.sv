// FP32 compare and maximum without rounding.
// Both operands are mapped to unsigned keys that order like the values, after subnormals are
// read as zero and both zeros share one key, so one magnitude compare gives the flags. On a
// tie max_o returns a, which keeps the first index when a is the running maximum of an argmax.

`include "fn_assert.svh"

module fn_fp32_max
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  used_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output logic  greater_o,
    output logic  equal_o,
    output logic  unordered_o,
    output fp32_t max_o
);

  localparam int unsigned LATENCY = FP32_MAX_LATENCY;

  typedef struct packed {
    logic  greater;
    logic  equal;
    logic  unordered;
    fp32_t max;
  } compare_t;

  compare_t compare_d, compare_q;
  logic [LATENCY-1:0] valid_q;

  // Order-preserving keys
  function automatic fp32_t flush(fp32_t value);
    return fp32_is_zero(value) ? {value.sign, {(FP32_WIDTH - 1) {1'b0}}} : value;
  endfunction

  function automatic logic [FP32_WIDTH-1:0] order_key(fp32_t value);
    if (fp32_is_zero(value)) begin
      return {1'b1, {(FP32_WIDTH - 1) {1'b0}}};
    end
    return value.sign ? ~value : {1'b1, value[FP32_WIDTH-2:0]};
  endfunction

  fp32_t a_flushed, b_flushed;
  logic [FP32_WIDTH-1:0] a_key, b_key;

  always_comb begin
    a_flushed = flush(a_i);
    b_flushed = flush(b_i);
    a_key = order_key(a_i);
    b_key = order_key(b_i);

    compare_d.unordered = fp32_is_nan(a_i) || fp32_is_nan(b_i);
    compare_d.greater = !compare_d.unordered && a_key > b_key;
    compare_d.equal = !compare_d.unordered && a_key == b_key;

    if (compare_d.unordered) begin
      compare_d.max = FP32_CANONICAL_NAN;
    end else if (a_key >= b_key) begin
      compare_d.max = a_flushed;
    end else begin
      compare_d.max = b_flushed;
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    compare_q <= compare_d;
  end

  if (LATENCY == 1) begin : g_valid_one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= valid_i;
      end
    end
  end else begin : g_valid_shift
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[LATENCY-2:0], valid_i};
      end
    end
  end

  assign valid_o = valid_q[LATENCY-1];
  assign greater_o = compare_q.greater;
  assign equal_o = compare_q.equal;
  assign unordered_o = compare_q.unordered;
  assign max_o = compare_q.max;

  // Checks
  // Data is checked only where it reaches a kept result (used_i). A token lane past the step's
  // count may carry TB words that the step never wrote, and used_q carries the flag to the result.
  `FN_CHECK_PIPE(used_q, LATENCY, valid_i && used_i)

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(used_known_a, valid_i ? used_i : '0)
  `FN_ASSERT_KNOWN(operands_known_a, valid_i && used_i ? {a_i, b_i} : '0)
  `FN_ASSERT(flags_exclusive_a, valid_o && used_q[LATENCY-1] |-> $onehot0({greater_o, equal_o,
                                                                           unordered_o}))

endmodule
