// FP16 to FP32 conversion, exact for every finite value.
// FP16 subnormals become FP32 normals after a leading-zero count on the mantissa, and every
// NaN becomes the canonical FP32 NaN.

`include "fn_assert.svh"

module fn_fp16_to_fp32
  import fn_fp_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  used_i,
    input  fp16_t value_i,
    output logic  valid_o,
    output fp32_t result_o
);

  localparam int unsigned LATENCY = FP16_TO_FP32_LATENCY;
  localparam int unsigned LEADING_WIDTH = $clog2(FP16_MANTISSA_WIDTH + 1);
  localparam int unsigned MANTISSA_PAD = FP32_MANTISSA_WIDTH - FP16_MANTISSA_WIDTH;
  localparam int unsigned EXPONENT_OFFSET = FP32_BIAS - FP16_BIAS;
  localparam logic [FP16_EXPONENT_WIDTH-1:0] FP16_EXPONENT_MAX = '1;

  fp32_t result_d, result_q;
  logic [LATENCY-1:0] valid_q;

  // Subnormal normalization
  logic [LEADING_WIDTH-1:0] leading_zeros;
  logic [FP16_MANTISSA_WIDTH-1:0] shifted;

  always_comb begin
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < FP16_MANTISSA_WIDTH; bit_index++) begin
      if (value_i.mantissa[bit_index]) begin
        leading_zeros = LEADING_WIDTH'(FP16_MANTISSA_WIDTH - 1 - bit_index);
      end
    end
    // Shifting one place past the leading one drops the hidden bit
    shifted = value_i.mantissa << (leading_zeros + 1'b1);

    result_d.sign = value_i.sign;
    if (value_i.exponent == FP16_EXPONENT_MAX) begin
      result_d = (value_i.mantissa != '0) ?
          FP32_CANONICAL_NAN : {value_i.sign, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end else if (value_i.exponent != '0) begin
      result_d.exponent = fp32_exponent_t'(value_i.exponent) + fp32_exponent_t'(EXPONENT_OFFSET);
      result_d.mantissa = {value_i.mantissa, {MANTISSA_PAD{1'b0}}};
    end else if (value_i.mantissa != '0) begin
      result_d.exponent = fp32_exponent_t'(EXPONENT_OFFSET) - fp32_exponent_t'(leading_zeros);
      result_d.mantissa = {shifted, {MANTISSA_PAD{1'b0}}};
    end else begin
      result_d.exponent = '0;
      result_d.mantissa = '0;
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    result_q <= result_d;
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
