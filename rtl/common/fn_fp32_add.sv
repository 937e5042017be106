// Pipelined FP32 adder with round to nearest even, where subtract_i negates b. The five stages
// order the operands by magnitude, align the smaller significand with guard, round and sticky
// bits, add, normalize, and round and pack. Subnormal inputs count as zero, results below 2^-126
// flush to a signed zero, and every NaN result is the canonical NaN.

`include "fn_assert.svh"

module fn_fp32_add
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  used_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    input  logic  subtract_i,
    output logic  valid_o,
    output fp32_t result_o
);

  localparam int unsigned LATENCY = FP32_ADD_LATENCY;
  localparam int unsigned EXTRA_BITS = 3;
  localparam int unsigned WORK_WIDTH = FP32_SIGNIFICAND_WIDTH + EXTRA_BITS;
  localparam int unsigned ALIGN_WIDTH = FP32_SIGNIFICAND_WIDTH + WORK_WIDTH - 1;
  localparam int unsigned SHIFT_WIDTH = 5;
  localparam int unsigned LEADING_WIDTH = $clog2(WORK_WIDTH + 1);
  localparam int unsigned EXPONENT_WORK_WIDTH = FP32_EXPONENT_WIDTH + 2;

  typedef logic signed [EXPONENT_WORK_WIDTH-1:0] exponent_work_t;

  // Flags that bypass the datapath
  typedef struct packed {
    logic nan;
    logic infinity;
    logic infinity_sign;
  } special_t;

  typedef struct packed {
    special_t          special;
    logic              big_sign;
    logic              small_sign;
    fp32_exponent_t    big_exponent;
    fp32_exponent_t    exponent_difference;
    fp32_significand_t big_significand;
    fp32_significand_t small_significand;
  } order_t;

  typedef struct packed {
    special_t              special;
    logic                  big_sign;
    logic                  small_sign;
    fp32_exponent_t        big_exponent;
    fp32_significand_t     big_significand;
    logic [WORK_WIDTH-1:0] small_aligned;
  } align_t;

  typedef struct packed {
    special_t            special;
    logic                big_sign;
    logic                small_sign;
    fp32_exponent_t      big_exponent;
    logic [WORK_WIDTH:0] total;
  } sum_t;

  typedef struct packed {
    special_t          special;
    logic              sign;
    logic              zero;
    exponent_work_t    exponent;
    fp32_significand_t significand;
    logic              guard;
    logic              sticky;
  } normal_t;

  order_t order_d, order_q;
  align_t align_d, align_q;
  sum_t sum_d, sum_q;
  normal_t normal_d, normal_q;
  fp32_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: classify and order by magnitude
  logic b_sign;
  logic a_larger;
  fp32_exponent_t a_minus_b, b_minus_a;

  always_comb begin
    b_sign = b_i.sign ^ subtract_i;
    a_larger = {a_i.exponent, a_i.mantissa} >= {b_i.exponent, b_i.mantissa};
    a_minus_b = a_i.exponent - b_i.exponent;
    b_minus_a = b_i.exponent - a_i.exponent;

    order_d.special.nan = fp32_is_nan(a_i) || fp32_is_nan(b_i) ||
        (fp32_is_inf(a_i) && fp32_is_inf(b_i) && a_i.sign != b_sign);
    order_d.special.infinity = fp32_is_inf(a_i) || fp32_is_inf(b_i);
    order_d.special.infinity_sign = fp32_is_inf(a_i) ? a_i.sign : b_sign;

    if (a_larger) begin
      order_d.big_sign = a_i.sign;
      order_d.small_sign = b_sign;
      order_d.big_exponent = a_i.exponent;
      order_d.exponent_difference = fp32_is_zero(b_i) ? '0 : a_minus_b;
      order_d.big_significand = fp32_significand(a_i);
      order_d.small_significand = fp32_significand(b_i);
    end else begin
      order_d.big_sign = b_sign;
      order_d.small_sign = a_i.sign;
      order_d.big_exponent = b_i.exponent;
      order_d.exponent_difference = fp32_is_zero(a_i) ? '0 : b_minus_a;
      order_d.big_significand = fp32_significand(b_i);
      order_d.small_significand = fp32_significand(a_i);
    end
  end

  // Stage 2: align the smaller significand
  logic [ALIGN_WIDTH-1:0] shifted;
  logic [SHIFT_WIDTH-1:0] shift;

  always_comb begin
    shift = (order_q.exponent_difference > fp32_exponent_t'(WORK_WIDTH)) ?
        SHIFT_WIDTH'(WORK_WIDTH) : SHIFT_WIDTH'(order_q.exponent_difference);
    shifted = {order_q.small_significand, {(WORK_WIDTH - 1) {1'b0}}} >> shift;

    align_d.special = order_q.special;
    align_d.big_sign = order_q.big_sign;
    align_d.small_sign = order_q.small_sign;
    align_d.big_exponent = order_q.big_exponent;
    align_d.big_significand = order_q.big_significand;
    align_d.small_aligned = {
      shifted[ALIGN_WIDTH-1-:WORK_WIDTH-1], shifted[ALIGN_WIDTH-WORK_WIDTH:0] != '0
    };
  end

  // Stage 3: add or subtract magnitudes
  always_comb begin
    logic [WORK_WIDTH:0] big_extended, small_extended;
    big_extended = {1'b0, align_q.big_significand, {EXTRA_BITS{1'b0}}};
    small_extended = {1'b0, align_q.small_aligned};

    sum_d.special = align_q.special;
    sum_d.big_sign = align_q.big_sign;
    sum_d.small_sign = align_q.small_sign;
    sum_d.big_exponent = align_q.big_exponent;
    sum_d.total = (align_q.big_sign == align_q.small_sign) ?
        big_extended + small_extended : big_extended - small_extended;
  end

  // Stage 4: normalize
  logic [LEADING_WIDTH-1:0] leading_zeros;
  logic [WORK_WIDTH-1:0] normalized;

  always_comb begin
    leading_zeros = LEADING_WIDTH'(WORK_WIDTH);
    for (int bit_index = 0; bit_index < WORK_WIDTH; bit_index++) begin
      if (sum_q.total[bit_index]) begin
        leading_zeros = LEADING_WIDTH'(WORK_WIDTH - 1 - bit_index);
      end
    end
    normalized = sum_q.total[WORK_WIDTH-1:0] << leading_zeros;

    normal_d.special = sum_q.special;
    normal_d.zero = sum_q.total == '0;
    normal_d.sign = normal_d.zero ? (sum_q.big_sign & sum_q.small_sign) : sum_q.big_sign;

    if (sum_q.total[WORK_WIDTH]) begin
      normal_d.exponent = exponent_work_t'(sum_q.big_exponent) + exponent_work_t'(1);
      normal_d.significand = sum_q.total[WORK_WIDTH-:FP32_SIGNIFICAND_WIDTH];
      normal_d.guard = sum_q.total[EXTRA_BITS];
      normal_d.sticky = sum_q.total[EXTRA_BITS-1:0] != '0;
    end else begin
      normal_d.exponent = exponent_work_t'(sum_q.big_exponent) -
          exponent_work_t'({1'b0, leading_zeros});
      normal_d.significand = normalized[WORK_WIDTH-1-:FP32_SIGNIFICAND_WIDTH];
      normal_d.guard = normalized[EXTRA_BITS-1];
      normal_d.sticky = normalized[EXTRA_BITS-2:0] != '0;
    end
  end

  // Stage 5: round and pack
  logic round_up;
  logic [FP32_SIGNIFICAND_WIDTH:0] rounded;
  exponent_work_t rounded_exponent;

  always_comb begin
    round_up = normal_q.guard && (normal_q.sticky || normal_q.significand[0]);
    rounded = {1'b0, normal_q.significand} + (FP32_SIGNIFICAND_WIDTH + 1)'(round_up);
    rounded_exponent = normal_q.exponent + exponent_work_t'(rounded[FP32_SIGNIFICAND_WIDTH]);

    if (normal_q.special.nan) begin
      result_d = FP32_CANONICAL_NAN;
    end else if (normal_q.special.infinity) begin
      result_d = {normal_q.special.infinity_sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else if (normal_q.zero || normal_q.exponent < 1) begin
      result_d = {normal_q.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else if (rounded_exponent >= exponent_work_t'(FP32_EXPONENT_MAX)) begin
      result_d = {normal_q.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else begin
      result_d.sign = normal_q.sign;
      result_d.exponent = fp32_exponent_t'(rounded_exponent);
      result_d.mantissa = rounded[FP32_SIGNIFICAND_WIDTH] ? '0 : rounded[FP32_MANTISSA_WIDTH-1:0];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    order_q <= order_d;
    align_q <= align_d;
    sum_q <= sum_d;
    normal_q <= normal_d;
    result_q <= result_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o  = valid_q[LATENCY-1];
  assign result_o = result_q;

  // Checks
  // Data is checked only where it reaches a kept result (used_i). A token lane past the step's
  // count may carry TB words that the step never wrote, and used_q carries the flag to the result.
  `FN_CHECK_PIPE(used_q, LATENCY, valid_i && used_i)

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(used_known_a, valid_i ? used_i : '0)
  `FN_ASSERT_KNOWN(subtract_known_a, valid_i ? subtract_i : '0)
  `FN_ASSERT_KNOWN(operands_known_a, valid_i && used_i ? {a_i, b_i} : '0)
  `FN_ASSERT_KNOWN(result_known_a, valid_o && used_q[LATENCY-1] ? result_o : '0)
  `FN_ASSERT(no_subnormal_result_a,
             valid_o && used_q[LATENCY-1] |-> result_o.exponent != '0 || result_o.mantissa == '0)

endmodule
