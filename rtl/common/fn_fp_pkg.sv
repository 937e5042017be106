// Floating-point formats, constants and unit latencies
package fn_fp_pkg;

  // FP32 fields
  localparam int unsigned FP32_WIDTH = 32;
  localparam int unsigned FP32_EXPONENT_WIDTH = 8;
  localparam int unsigned FP32_MANTISSA_WIDTH = 23;
  localparam int unsigned FP32_SIGNIFICAND_WIDTH = FP32_MANTISSA_WIDTH + 1;
  localparam int unsigned FP32_BIAS = 127;

  typedef logic [FP32_EXPONENT_WIDTH-1:0] fp32_exponent_t;
  typedef logic [FP32_MANTISSA_WIDTH-1:0] fp32_mantissa_t;
  typedef logic [FP32_SIGNIFICAND_WIDTH-1:0] fp32_significand_t;

  typedef struct packed {
    logic           sign;
    fp32_exponent_t exponent;
    fp32_mantissa_t mantissa;
  } fp32_t;

  localparam fp32_exponent_t FP32_EXPONENT_MAX = '1;
  localparam fp32_t FP32_CANONICAL_NAN = 32'h7FC0_0000;

  // FP16 fields
  localparam int unsigned FP16_WIDTH = 16;
  localparam int unsigned FP16_EXPONENT_WIDTH = 5;
  localparam int unsigned FP16_MANTISSA_WIDTH = 10;
  localparam int unsigned FP16_BIAS = 15;

  typedef struct packed {
    logic                           sign;
    logic [FP16_EXPONENT_WIDTH-1:0] exponent;
    logic [FP16_MANTISSA_WIDTH-1:0] mantissa;
  } fp16_t;

  localparam fp16_t FP16_CANONICAL_NAN = 16'h7E00;

  // INT8 saturation bound of the requantizer
  localparam int INT8_LIMIT = 127;

  // Pipeline latencies in cycles from valid_i to valid_o
  localparam int unsigned FP32_ADD_LATENCY = 5;
  localparam int unsigned FP32_MUL_LATENCY = 3;
  localparam int unsigned FP32_MAX_LATENCY = 1;
  localparam int unsigned INT32_TO_FP32_LATENCY = 3;
  localparam int unsigned FP16_TO_FP32_LATENCY = 1;
  localparam int unsigned FP32_TO_FP16_LATENCY = 2;
  localparam int unsigned FP32_TO_INT8_LATENCY = 2;

  // Classification, with FP32 subnormals read as zero
  function automatic logic fp32_is_nan(fp32_t value);
    return value.exponent == FP32_EXPONENT_MAX && value.mantissa != '0;
  endfunction

  function automatic logic fp32_is_inf(fp32_t value);
    return value.exponent == FP32_EXPONENT_MAX && value.mantissa == '0;
  endfunction

  function automatic logic fp32_is_zero(fp32_t value);
    return value.exponent == '0;
  endfunction

  function automatic fp32_significand_t fp32_significand(fp32_t value);
    return value.exponent == '0 ? '0 : {1'b1, value.mantissa};
  endfunction

endpackage
