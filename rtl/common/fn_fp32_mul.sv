// Pipelined FP32 multiplier with round to nearest even. Stage one reduces the 24 partial product
// rows with a tree of carry-save adders and adds the low halves, stage two adds the high halves,
// and stage three normalizes, rounds and packs. Subnormal inputs count as zero, products below
// 2^-126 flush to a signed zero, and every NaN result is the canonical NaN.

`include "fn_assert.svh"

module fn_fp32_mul
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  used_i,
    input  fp32_t a_i,
    input  fp32_t b_i,
    output logic  valid_o,
    output fp32_t result_o
);

  localparam int unsigned LATENCY = FP32_MUL_LATENCY;
  localparam int unsigned ROWS = FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = 2 * FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned HALF_WIDTH = FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned EXPONENT_WORK_WIDTH = FP32_EXPONENT_WIDTH + 2;

  typedef logic signed [EXPONENT_WORK_WIDTH-1:0] exponent_work_t;
  typedef logic [PRODUCT_WIDTH-1:0] product_bits_t;
  typedef logic [HALF_WIDTH-1:0] half_t;

  // Rows left after each level of the tree: every full group of three becomes two
  function automatic int unsigned tree_rows(int unsigned level);
    int unsigned rows;
    rows = ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels;
    levels = 0;
    while (tree_rows(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  typedef struct packed {
    logic nan;
    logic infinity;
    logic zero;
  } special_t;

  typedef struct packed {
    special_t       special;
    logic           sign;
    exponent_work_t exponent;
    half_t          high_sum;
    half_t          high_carry;
    logic           low_carry;
    half_t          low;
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

  // Stage 1: classify, form the rows and compress
  fp32_significand_t a_significand, b_significand;
  product_bits_t [LEVELS:0][ROWS-1:0] tree;

  // The hidden bit is set even for a zero operand. Stage three ignores the product whenever an
  // operand is zero, infinite or NaN, and this keeps the exponent test off the multiplier inputs.
  assign a_significand = {1'b1, a_i.mantissa};
  assign b_significand = {1'b1, b_i.mantissa};

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    fp32_significand_t partial;
    assign partial = a_significand & {ROWS{b_significand[row]}};
    assign tree[0][row] = product_bits_t'(partial) << row;
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = tree_rows(level);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned NEXT = tree_rows(level + 1);

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      product_bits_t x, y, z;
      assign x = tree[level][3*group];
      assign y = tree[level][3*group+1];
      assign z = tree[level][3*group+2];
      assign tree[level+1][2*group] = x ^ y ^ z;
      assign tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar row = 3 * GROUPS; row < COUNT; row++) begin : g_pass
      assign tree[level+1][row-GROUPS] = tree[level][row];
    end
    for (genvar row = NEXT; row < ROWS; row++) begin : g_unused
      assign tree[level+1][row] = '0;
    end
  end

  always_comb begin
    carry_save_d.special.nan = fp32_is_nan(a_i) || fp32_is_nan(b_i) ||
        (fp32_is_inf(a_i) && fp32_is_zero(b_i)) || (fp32_is_zero(a_i) && fp32_is_inf(b_i));
    carry_save_d.special.infinity = fp32_is_inf(a_i) || fp32_is_inf(b_i);
    carry_save_d.special.zero = fp32_is_zero(a_i) || fp32_is_zero(b_i);
    carry_save_d.sign = a_i.sign ^ b_i.sign;

    // Exponent of the product when its significand lies in [1, 2)
    carry_save_d.exponent = exponent_work_t'(a_i.exponent) + exponent_work_t'(b_i.exponent) -
        exponent_work_t'(FP32_BIAS);

    carry_save_d.high_sum = tree[LEVELS][0][PRODUCT_WIDTH-1:HALF_WIDTH];
    carry_save_d.high_carry = tree[LEVELS][1][PRODUCT_WIDTH-1:HALF_WIDTH];
    {carry_save_d.low_carry, carry_save_d.low} = (HALF_WIDTH + 1)'(tree[LEVELS][0][HALF_WIDTH-1:0]) +
        (HALF_WIDTH + 1)'(tree[LEVELS][1][HALF_WIDTH-1:0]);
  end

  // Stage 2: add the high halves
  always_comb begin
    product_d.special = carry_save_q.special;
    product_d.sign = carry_save_q.sign;
    product_d.exponent = carry_save_q.exponent;
    product_d.significand_product = {
      carry_save_q.high_sum + carry_save_q.high_carry + half_t'(carry_save_q.low_carry),
      carry_save_q.low
    };
  end

  // Stage 3: normalize, round and pack. Both normalizations are rounded side by side and the top
  // product bit picks one at the end, with the exponent tests done ahead on each candidate.
  localparam int unsigned HIGH_GUARD = FP32_SIGNIFICAND_WIDTH - 1;
  localparam int unsigned LOW_GUARD = FP32_SIGNIFICAND_WIDTH - 2;

  typedef logic [FP32_SIGNIFICAND_WIDTH:0] rounded_t;

  logic top;
  fp32_significand_t significand_high, significand_low;
  logic guard_high, guard_low, sticky_high, sticky_low;
  rounded_t rounded_high, rounded_low, rounded;
  exponent_work_t exponent_plus_one, exponent_plus_two;
  logic small_even, small_high, carry;
  logic huge_even, huge_plus_one, huge_plus_two, huge;

  always_comb begin
    top = product_q.significand_product[PRODUCT_WIDTH-1];

    // Candidates for a product in [2, 4) and in [1, 2)
    significand_high = product_q.significand_product[PRODUCT_WIDTH-1-:FP32_SIGNIFICAND_WIDTH];
    guard_high = product_q.significand_product[HIGH_GUARD];
    sticky_high = product_q.significand_product[HIGH_GUARD-1:0] != '0;
    significand_low = product_q.significand_product[PRODUCT_WIDTH-2-:FP32_SIGNIFICAND_WIDTH];
    guard_low = product_q.significand_product[LOW_GUARD];
    sticky_low = product_q.significand_product[LOW_GUARD-1:0] != '0;
    rounded_high = {1'b0, significand_high} +
        rounded_t'(guard_high && (sticky_high || significand_high[0]));
    rounded_low = {1'b0, significand_low} +
        rounded_t'(guard_low && (sticky_low || significand_low[0]));
    rounded = top ? rounded_high : rounded_low;

    // Exponent tests on every exponent the result can take
    exponent_plus_one = product_q.exponent + exponent_work_t'(1);
    exponent_plus_two = product_q.exponent + exponent_work_t'(2);
    small_even = product_q.exponent < 1;
    small_high = exponent_plus_one < 1;
    huge_even = product_q.exponent >= exponent_work_t'(FP32_EXPONENT_MAX);
    huge_plus_one = exponent_plus_one >= exponent_work_t'(FP32_EXPONENT_MAX);
    huge_plus_two = exponent_plus_two >= exponent_work_t'(FP32_EXPONENT_MAX);
    carry = rounded[FP32_SIGNIFICAND_WIDTH];
    huge = top ? (carry ? huge_plus_two : huge_plus_one) : (carry ? huge_plus_one : huge_even);

    result_d.sign = product_q.sign;
    if (top) begin
      result_d.exponent = fp32_exponent_t'(carry ? exponent_plus_two : exponent_plus_one);
    end else begin
      result_d.exponent = fp32_exponent_t'(carry ? exponent_plus_one : product_q.exponent);
    end
    result_d.mantissa = carry ? '0 : rounded[FP32_MANTISSA_WIDTH-1:0];

    if (product_q.special.nan) begin
      result_d = FP32_CANONICAL_NAN;
    end else if (product_q.special.infinity) begin
      result_d = {product_q.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else if (product_q.special.zero || (top ? small_high : small_even)) begin
      result_d = {product_q.sign, {(FP32_WIDTH - 1) {1'b0}}};
    end else if (huge) begin
      result_d = {product_q.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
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
  // Data is checked only where it reaches a kept result (used_i). A token lane past the step's
  // count may carry TB words that the step never wrote, and used_q carries the flag to the result.
  `FN_CHECK_PIPE(used_q, LATENCY, valid_i && used_i)

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(used_known_a, valid_i ? used_i : '0)
  `FN_ASSERT_KNOWN(operands_known_a, valid_i && used_i ? {a_i, b_i} : '0)
  `FN_ASSERT_KNOWN(result_known_a, valid_o && used_q[LATENCY-1] ? result_o : '0)
  `FN_ASSERT(no_subnormal_result_a,
             valid_o && used_q[LATENCY-1] |-> result_o.exponent != '0 || result_o.mantissa == '0)

endmodule
