// Final rounding of the table functions, finish(Y, YF, k, s) of the vector numerics

module fn_vec_round
  import fn_fp_pkg::*;
#(
    parameter int unsigned YF = 39  // fraction bits of Y, which has YF + 1 bits
) (
    input  logic        [YF:0] y_i,
    input  logic signed [ 9:0] k_i,
    input  logic               sign_i,
    input  logic               special_i,
    input  fp32_t              special_value_i,
    output fp32_t              result_o
);

  typedef logic [FP32_SIGNIFICAND_WIDTH:0] rounded_t;

  logic top;
  logic [FP32_SIGNIFICAND_WIDTH:0] high_window, low_window;
  rounded_t rounded;
  logic carry;
  logic signed [10:0] field;

  // Y stands for Y x 2^(k - YF) and lies in [2^(YF-1), 2^(YF+1)). The caller registers the
  // result.
  always_comb begin
    top = y_i[YF];
    // Y >= 2^YF keeps bits YF down to YF - 23 and rounds at bit YF - 24, otherwise bits YF - 1
    // down to YF - 24 with the rounding bit YF - 25. Adding half an ulp and truncating rounds
    // halves up.
    high_window = y_i[YF-:FP32_SIGNIFICAND_WIDTH+1];
    low_window = y_i[YF-1-:FP32_SIGNIFICAND_WIDTH+1];
    rounded = top ? rounded_t'(high_window[FP32_SIGNIFICAND_WIDTH:1]) + rounded_t'(high_window[0]) :
        rounded_t'(low_window[FP32_SIGNIFICAND_WIDTH:1]) + rounded_t'(low_window[0]);
    carry = rounded[FP32_SIGNIFICAND_WIDTH];
    field = 11'(k_i) + 11'(FP32_BIAS) - 11'(!top) + 11'(carry);

    result_o.sign = sign_i;
    result_o.exponent = fp32_exponent_t'(field);
    result_o.mantissa = carry ? '0 : rounded[FP32_MANTISSA_WIDTH-1:0];
    if (special_i) begin
      result_o = special_value_i;
    end else if (field <= 0) begin
      result_o = {sign_i, {(FP32_WIDTH - 1) {1'b0}}};
    end else if (field >= 11'(FP32_EXPONENT_MAX)) begin
      result_o = {sign_i, FP32_EXPONENT_MAX, {FP32_MANTISSA_WIDTH{1'b0}}};
    end
  end

endmodule
