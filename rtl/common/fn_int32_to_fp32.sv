// Pipelined conversion of a signed 32-bit integer to FP32 with round to nearest even.
// Stage one takes the magnitude, stage two normalizes it with a leading-zero count, and stage
// three rounds to 24 bits and packs. Every integer is in range, so there is no overflow.

`include "fn_assert.svh"

module fn_int32_to_fp32
  import fn_fp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               used_i,
    input  logic signed [31:0] value_i,
    output logic               valid_o,
    output fp32_t              result_o
);

  localparam int unsigned LATENCY = INT32_TO_FP32_LATENCY;
  localparam int unsigned INT_WIDTH = 32;
  localparam int unsigned LEADING_WIDTH = $clog2(INT_WIDTH);
  localparam int unsigned DROPPED_WIDTH = INT_WIDTH - FP32_SIGNIFICAND_WIDTH;

  typedef struct packed {
    logic                 sign;
    logic [INT_WIDTH-1:0] magnitude;
  } magnitude_t;

  typedef struct packed {
    logic                 sign;
    logic                 zero;
    fp32_exponent_t       exponent;
    logic [INT_WIDTH-1:0] normalized;
  } normal_t;

  magnitude_t magnitude_d, magnitude_q;
  normal_t normal_d, normal_q;
  fp32_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Stage 1: magnitude
  always_comb begin
    magnitude_d.sign = value_i[INT_WIDTH-1];
    magnitude_d.magnitude = value_i[INT_WIDTH-1] ? INT_WIDTH'(-value_i) : INT_WIDTH'(value_i);
  end

  // Stage 2: normalize
  logic [LEADING_WIDTH-1:0] leading_zeros;

  always_comb begin
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < INT_WIDTH; bit_index++) begin
      if (magnitude_q.magnitude[bit_index]) begin
        leading_zeros = LEADING_WIDTH'(INT_WIDTH - 1 - bit_index);
      end
    end

    normal_d.sign = magnitude_q.sign;
    normal_d.zero = magnitude_q.magnitude == '0;
    normal_d.exponent = fp32_exponent_t'(FP32_BIAS + INT_WIDTH - 1) -
        fp32_exponent_t'(leading_zeros);
    normal_d.normalized = magnitude_q.magnitude << leading_zeros;
  end

  // Stage 3: round and pack
  logic guard, sticky, round_up;
  logic [FP32_SIGNIFICAND_WIDTH:0] rounded;

  always_comb begin
    guard = normal_q.normalized[DROPPED_WIDTH-1];
    sticky = normal_q.normalized[DROPPED_WIDTH-2:0] != '0;
    round_up = guard && (sticky || normal_q.normalized[DROPPED_WIDTH]);
    rounded = {1'b0, normal_q.normalized[INT_WIDTH-1:DROPPED_WIDTH]} +
        (FP32_SIGNIFICAND_WIDTH + 1)'(round_up);

    if (normal_q.zero) begin
      result_d = '0;
    end else begin
      result_d.sign = normal_q.sign;
      result_d.exponent = normal_q.exponent + fp32_exponent_t'(rounded[FP32_SIGNIFICAND_WIDTH]);
      result_d.mantissa = rounded[FP32_SIGNIFICAND_WIDTH] ? '0 : rounded[FP32_MANTISSA_WIDTH-1:0];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude_d;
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
  `FN_ASSERT_KNOWN(operand_known_a, valid_i && used_i ? value_i : '0)
  `FN_ASSERT_KNOWN(result_known_a, valid_o && used_q[LATENCY-1] ? result_o : '0)

endmodule
