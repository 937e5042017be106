// Pipelined FP32 multiplier with round to nearest even.
// Stage one forms four 12 x 12 partial products of the significands and reduces them to a sum
// and a carry word, stage two adds the two words, and stage three normalizes, rounds and packs.
// Subnormal inputs count as zero, products below 2^-126 flush to a signed zero, and every NaN
// result is the canonical NaN.

`include "fn_assert.svh"

module fn_fp32_mul
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output fp32_t result_o
);

  localparam int unsigned LATENCY = FP32_MUL_LATENCY;
  localparam int unsigned HALF_WIDTH = FP32_SIGNIFICAND_WIDTH / 2;
  localparam int unsigned PARTIAL_WIDTH = 2 * HALF_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = 2 * FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned EXPONENT_WORK_WIDTH = FP32_EXPONENT_WIDTH + 2;

  typedef logic signed [EXPONENT_WORK_WIDTH-1:0] exponent_work_t;
  typedef logic [HALF_WIDTH-1:0] half_t;
  typedef logic [PARTIAL_WIDTH-1:0] partial_t;
  typedef logic [PRODUCT_WIDTH-1:0] product_bits_t;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic zero;
  } special_t;

  typedef struct packed {
    special_t       special;
    logic           sign;
    exponent_work_t exponent;
    product_bits_t  sum;
    product_bits_t  carry;
  } carry_save_t;

  typedef struct packed {
    special_t       special;
    logic           sign;
    exponent_work_t exponent;
    product_bits_t  significand_product;
  } product_t;

  carry_save_t carry_save_d, carry_save_q;
  product_t product_d, product_q;
  fp32_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: classify, multiply the halves and compress
  half_t a_high, a_low, b_high, b_low;
  partial_t low_low, low_high, high_low, high_high;
  product_bits_t outer, middle_first, middle_second;

  always_comb begin
    carry_save_d.special.nan = fp32_is_nan(a_i) || fp32_is_nan(b_i) ||
        (fp32_is_inf(a_i) && fp32_is_zero(b_i)) || (fp32_is_zero(a_i) && fp32_is_inf(b_i));
    carry_save_d.special.infinity = fp32_is_inf(a_i) || fp32_is_inf(b_i);
    carry_save_d.special.zero = fp32_is_zero(a_i) || fp32_is_zero(b_i);
    carry_save_d.sign = a_i.sign ^ b_i.sign;

    // Exponent of the product when its significand lies in [1, 2)
    carry_save_d.exponent = exponent_work_t'(a_i.exponent) + exponent_work_t'(b_i.exponent) -
        exponent_work_t'(FP32_BIAS);

    // The hidden bit is set even for a zero operand. Stage three ignores the product whenever an
    // operand is zero, infinite or NaN, and this keeps the exponent test off the multiplier inputs.
    {a_high, a_low} = {1'b1, a_i.mantissa};
    {b_high, b_low} = {1'b1, b_i.mantissa};

    low_low = a_low * b_low;
    low_high = a_low * b_high;
    high_low = a_high * b_low;
    high_high = a_high * b_high;

    // Carry-save sum of the partial products
    outer = {high_high, low_low};
    middle_first = product_bits_t'(low_high) << HALF_WIDTH;
    middle_second = product_bits_t'(high_low) << HALF_WIDTH;
    carry_save_d.sum = outer ^ middle_first ^ middle_second;
    carry_save_d.carry = ((outer & middle_first) | (outer & middle_second) |
        (middle_first & middle_second)) << 1;
  end

  // Stage 2: add the sum and carry words
  always_comb begin
    product_d.special = carry_save_q.special;
    product_d.sign = carry_save_q.sign;
    product_d.exponent = carry_save_q.exponent;
    product_d.significand_product = carry_save_q.sum + carry_save_q.carry;
  end

  // Stage 3: normalize, round and pack
  exponent_work_t exponent, rounded_exponent;
  fp32_significand_t significand;
  logic guard, sticky, round_up;
  logic [FP32_SIGNIFICAND_WIDTH:0] rounded;

  always_comb begin
    if (product_q.significand_product[PRODUCT_WIDTH-1]) begin
      exponent = product_q.exponent + exponent_work_t'(1);
      significand = product_q.significand_product[PRODUCT_WIDTH-1-:FP32_SIGNIFICAND_WIDTH];
      guard = product_q.significand_product[FP32_SIGNIFICAND_WIDTH-1];
      sticky = product_q.significand_product[FP32_SIGNIFICAND_WIDTH-2:0] != '0;
    end else begin
      exponent = product_q.exponent;
      significand = product_q.significand_product[PRODUCT_WIDTH-2-:FP32_SIGNIFICAND_WIDTH];
      guard = product_q.significand_product[FP32_SIGNIFICAND_WIDTH-2];
      sticky = product_q.significand_product[FP32_SIGNIFICAND_WIDTH-3:0] != '0;
    end

    round_up = guard && (sticky || significand[0]);
    rounded = {1'b0, significand} + (FP32_SIGNIFICAND_WIDTH + 1)'(round_up);
    rounded_exponent = exponent + exponent_work_t'(rounded[FP32_SIGNIFICAND_WIDTH]);

    if (product_q.special.nan) begin
      result_d = FP32_CANONICAL_NAN;
    end else if (product_q.special.infinity) begin
      result_d = {product_q.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else if (product_q.special.zero || exponent < 1) begin
      result_d = {product_q.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else if (rounded_exponent >= exponent_work_t'(FP32_EXPONENT_MAX)) begin
      result_d = {product_q.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else begin
      result_d.sign = product_q.sign;
      result_d.exponent = fp32_exponent_t'(rounded_exponent);
      result_d.mantissa = rounded[FP32_SIGNIFICAND_WIDTH] ? '0 : rounded[FP32_MANTISSA_WIDTH-1:0];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    carry_save_q <= carry_save_d;
    product_q <= product_d;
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
  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(operands_known_a, valid_i ? {a_i, b_i} : '0)
  `FN_ASSERT_KNOWN(result_known_a, valid_o ? result_o : '0)
  `FN_ASSERT(no_subnormal_result_a, valid_o |-> result_o.exponent != '0 || result_o.mantissa == '0)

endmodule
