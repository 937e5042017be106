// Pipelined FP32 to FP16 conversion with round to nearest even. Stage one selects the FP16 normal
// field or shifts a small value into the subnormal position with guard and sticky bits, and stage
// two adds the rounding increment to the packed exponent and mantissa, so a carry can move a value
// up to the next binade or to infinity. Subnormal FP32 inputs count as zero.

`include "fn_assert.svh"

module fn_fp32_to_fp16
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  used_i,
    input  fp32_t value_i,
    output logic  valid_o,
    output fp16_t result_o
);

  localparam int unsigned LATENCY = FP32_TO_FP16_LATENCY;
  localparam int unsigned FIELD_WIDTH = FP16_EXPONENT_WIDTH + FP16_MANTISSA_WIDTH;
  localparam int unsigned DROPPED_WIDTH = FP32_MANTISSA_WIDTH - FP16_MANTISSA_WIDTH;
  localparam int unsigned EXPONENT_OFFSET = FP32_BIAS - FP16_BIAS;
  localparam int unsigned SUBNORMAL_MIN_SHIFT = FP32_SIGNIFICAND_WIDTH - FP16_MANTISSA_WIDTH;
  localparam int unsigned SUBNORMAL_MAX_SHIFT = FP32_SIGNIFICAND_WIDTH + 2;
  localparam int unsigned SHIFT_WIDTH = $clog2(SUBNORMAL_MAX_SHIFT - SUBNORMAL_MIN_SHIFT + 1);
  localparam int unsigned SHIFTED_WIDTH = FP32_SIGNIFICAND_WIDTH + SUBNORMAL_MAX_SHIFT -
      SUBNORMAL_MIN_SHIFT;
  localparam logic [FP16_EXPONENT_WIDTH-1:0] FP16_EXPONENT_MAX = '1;

  typedef struct packed {
    logic                   nan;
    logic                   overflow;
    logic                   sign;
    logic [FIELD_WIDTH-1:0] field;
    logic                   guard;
    logic                   sticky;
  } select_t;

  select_t select_d, select_q;
  fp16_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: normal field or subnormal shift
  logic [FP16_EXPONENT_WIDTH-1:0] biased;
  logic [SHIFT_WIDTH-1:0] shift;
  logic [SHIFTED_WIDTH-1:0] shifted;

  always_comb begin
    // FP16 biased exponent, valid where the value is an FP16 normal
    biased = FP16_EXPONENT_WIDTH'(value_i.exponent - fp32_exponent_t'(EXPONENT_OFFSET));

    // Shift of the significand onto the FP16 subnormal grid, past which only sticky remains
    if (value_i.exponent <= fp32_exponent_t'(EXPONENT_OFFSET + SUBNORMAL_MIN_SHIFT -
                                              SUBNORMAL_MAX_SHIFT)) begin
      shift = SHIFT_WIDTH'(SUBNORMAL_MAX_SHIFT - SUBNORMAL_MIN_SHIFT);
    end else begin
      shift = SHIFT_WIDTH'(fp32_exponent_t'(EXPONENT_OFFSET) - value_i.exponent);
    end
    shifted = {fp32_significand(value_i), {(SUBNORMAL_MAX_SHIFT - SUBNORMAL_MIN_SHIFT) {1'b0}}} >>
        shift;

    select_d.nan = fp32_is_nan(value_i);
    select_d.sign = value_i.sign;
    select_d.overflow = fp32_is_inf(value_i) ||
        value_i.exponent >= fp32_exponent_t'(EXPONENT_OFFSET + 2 ** FP16_EXPONENT_WIDTH - 1);

    if (fp32_is_zero(value_i)) begin
      select_d.field  = '0;
      select_d.guard  = 1'b0;
      select_d.sticky = 1'b0;
    end else if (value_i.exponent > fp32_exponent_t'(EXPONENT_OFFSET)) begin
      select_d.field = {
        biased[FP16_EXPONENT_WIDTH-1:0],
        value_i.mantissa[FP32_MANTISSA_WIDTH-1-:FP16_MANTISSA_WIDTH]
      };
      select_d.guard = value_i.mantissa[DROPPED_WIDTH-1];
      select_d.sticky = value_i.mantissa[DROPPED_WIDTH-2:0] != '0;
    end else begin
      select_d.field = {{FP16_EXPONENT_WIDTH{1'b0}}, shifted[SHIFTED_WIDTH-1-:FP16_MANTISSA_WIDTH]};
      select_d.guard = shifted[SHIFTED_WIDTH-1-FP16_MANTISSA_WIDTH];
      select_d.sticky = shifted[SHIFTED_WIDTH-2-FP16_MANTISSA_WIDTH:0] != '0;
    end
  end

  // Stage 2: round and pack
  logic round_up;
  logic [FIELD_WIDTH-1:0] rounded;

  always_comb begin
    round_up = select_q.guard && (select_q.sticky || select_q.field[0]);
    rounded  = select_q.field + FIELD_WIDTH'(round_up);

    if (select_q.nan) begin
      result_d = FP16_CANONICAL_NAN;
    end else if (select_q.overflow) begin
      result_d = {select_q.sign, FP16_EXPONENT_MAX, {FP16_MANTISSA_WIDTH{1'b0}}};
    end else begin
      result_d = {select_q.sign, rounded};
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    select_q <= select_d;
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
  `FN_ASSERT_KNOWN(operand_known_a, valid_i && used_i ? value_i : '0)
  `FN_ASSERT_KNOWN(result_known_a, valid_o && used_q[LATENCY-1] ? result_o : '0)

endmodule
