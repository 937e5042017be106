// Pipelined FP32 multiplier with round to nearest even.
// Stage one forms two 24 x 12 partial products of the significands, stage two adds them, and
// stage three normalizes, rounds and packs. Subnormal inputs count as zero, products below
// 2^-126 flush to a signed zero, and every NaN result is the canonical NaN.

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
  localparam int unsigned PARTIAL_WIDTH = FP32_SIGNIFICAND_WIDTH + HALF_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = 2 * FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned EXPONENT_WORK_WIDTH = FP32_EXPONENT_WIDTH + 2;

  typedef logic signed [EXPONENT_WORK_WIDTH-1:0] exponent_work_t;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic zero;
  } special_t;

  typedef struct packed {
    special_t                 special;
    logic                     sign;
    exponent_work_t           exponent;
    logic [PARTIAL_WIDTH-1:0] partial_low;
    logic [PARTIAL_WIDTH-1:0] partial_high;
  } partial_t;

  typedef struct packed {
    special_t                 special;
    logic                     sign;
    exponent_work_t           exponent;
    logic [PRODUCT_WIDTH-1:0] significand_product;
  } product_t;

  partial_t partial_d, partial_q;
  product_t product_d, product_q;
  fp32_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: classify and form partial products
  fp32_significand_t a_significand, b_significand;

  always_comb begin
    a_significand = fp32_significand(a_i);
    b_significand = fp32_significand(b_i);

    partial_d.special.nan = fp32_is_nan(a_i) || fp32_is_nan(b_i) ||
        (fp32_is_inf(a_i) && fp32_is_zero(b_i)) || (fp32_is_zero(a_i) && fp32_is_inf(b_i));
    partial_d.special.infinity = fp32_is_inf(a_i) || fp32_is_inf(b_i);
    partial_d.special.zero = fp32_is_zero(a_i) || fp32_is_zero(b_i);
    partial_d.sign = a_i.sign ^ b_i.sign;

    // Exponent of the product when its significand lies in [1, 2)
    partial_d.exponent = exponent_work_t'(a_i.exponent) + exponent_work_t'(b_i.exponent) -
        exponent_work_t'(FP32_BIAS);

    partial_d.partial_low = a_significand * b_significand[HALF_WIDTH-1:0];
    partial_d.partial_high = a_significand * b_significand[FP32_SIGNIFICAND_WIDTH-1:HALF_WIDTH];
  end

  // Stage 2: sum the partial products
  always_comb begin
    product_d.special = partial_q.special;
    product_d.sign = partial_q.sign;
    product_d.exponent = partial_q.exponent;
    product_d.significand_product = (PRODUCT_WIDTH'(partial_q.partial_high) << HALF_WIDTH) +
        PRODUCT_WIDTH'(partial_q.partial_low);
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
    partial_q <= partial_d;
    product_q <= product_d;
    result_q  <= result_d;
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
