// Pipelined FP32 to INT8 conversion with round half to even and saturation to [-127, 127].
// Stage one shifts the significand so that its integer part lands in seven bits with guard
// and sticky bits below. Stage two rounds, saturates and applies the sign. A NaN gives 0 and
// an infinity saturates.

`include "fn_assert.svh"

module fn_fp32_to_int8
  import fn_fp_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic              used_i,
    input  fp32_t             value_i,
    output logic              valid_o,
    output logic signed [7:0] result_o
);

  localparam int unsigned LATENCY = FP32_TO_INT8_LATENCY;
  localparam int unsigned INT_WIDTH = 8;
  localparam int unsigned MAGNITUDE_WIDTH = INT_WIDTH - 1;

  // Values of 2^7 and more saturate, values below 0.5 round to zero
  localparam int unsigned SATURATE_EXPONENT = FP32_BIAS + MAGNITUDE_WIDTH;
  localparam int unsigned HALF_EXPONENT = FP32_BIAS - 1;
  localparam int unsigned SHIFT_RANGE = SATURATE_EXPONENT - HALF_EXPONENT;
  localparam int unsigned SHIFT_WIDTH = $clog2(SHIFT_RANGE);
  localparam int unsigned SHIFTED_WIDTH = FP32_SIGNIFICAND_WIDTH + SHIFT_RANGE - 1;
  localparam int unsigned FRACTION_WIDTH = SHIFTED_WIDTH - MAGNITUDE_WIDTH;

  typedef struct packed {
    logic                       zero;
    logic                       saturate;
    logic                       sign;
    logic [MAGNITUDE_WIDTH-1:0] integer_part;
    logic                       guard;
    logic                       sticky;
  } select_t;

  select_t select_d, select_q;
  logic signed [INT_WIDTH-1:0] result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: integer part, guard and sticky
  logic [SHIFT_WIDTH-1:0] shift;
  logic [SHIFTED_WIDTH-1:0] shifted;

  always_comb begin
    shift = SHIFT_WIDTH'(fp32_exponent_t'(SATURATE_EXPONENT - 1) - value_i.exponent);
    shifted = {fp32_significand(value_i), {(SHIFT_RANGE - 1) {1'b0}}} >> shift;

    select_d.sign = value_i.sign;
    select_d.zero = fp32_is_nan(value_i) || value_i.exponent < fp32_exponent_t'(HALF_EXPONENT);
    select_d.saturate = value_i.exponent >= fp32_exponent_t'(SATURATE_EXPONENT);
    select_d.integer_part = shifted[SHIFTED_WIDTH-1-:MAGNITUDE_WIDTH];
    select_d.guard = shifted[FRACTION_WIDTH-1];
    select_d.sticky = shifted[FRACTION_WIDTH-2:0] != '0;
  end

  // Stage 2: round, saturate and apply the sign
  logic round_up;
  logic [MAGNITUDE_WIDTH:0] rounded;
  logic [MAGNITUDE_WIDTH-1:0] magnitude;

  always_comb begin
    round_up = select_q.guard && (select_q.sticky || select_q.integer_part[0]);
    rounded  = {1'b0, select_q.integer_part} + (MAGNITUDE_WIDTH + 1)'(round_up);

    if (select_q.saturate || rounded[MAGNITUDE_WIDTH]) begin
      magnitude = MAGNITUDE_WIDTH'(INT8_LIMIT);
    end else begin
      magnitude = rounded[MAGNITUDE_WIDTH-1:0];
    end

    if (select_q.zero) begin
      result_d = '0;
    end else if (select_q.sign) begin
      result_d = -$signed({1'b0, magnitude});
    end else begin
      result_d = $signed({1'b0, magnitude});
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
  `FN_ASSERT(result_in_range_a, valid_o && used_q[LATENCY-1] |-> result_o >= -8'sd127)

endmodule
