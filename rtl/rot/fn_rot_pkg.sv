// Constants and types of the rotation unit
package fn_rot_pkg;

  import fn_fp_pkg::*;

  // Geometry
  localparam int unsigned Tokens = 8;
  localparam int unsigned StepRows = 2;
  localparam int unsigned StepValues = StepRows * Tokens;
  localparam int unsigned WordRows = 16;
  localparam int unsigned WordSteps = WordRows / StepRows;
  localparam int unsigned OrderMax = 32;
  localparam int unsigned RunLog2Max = 6;
  localparam int unsigned BlockRowsMax = OrderMax << RunLog2Max;
  localparam int unsigned BlockWords = BlockRowsMax / WordRows;
  localparam int unsigned ChannelW = 15;
  localparam int unsigned SpanW = 20;
  localparam int unsigned BlockRowW = $clog2(BlockRowsMax + 1);
  localparam int unsigned BlockWordW = $clog2(BlockWords);

  // Integer widths: block floating point, after the FWHT, after the order-m stage
  localparam int unsigned FractionBits = 20;
  localparam int unsigned IntW = FractionBits + 3;
  localparam int unsigned FwhtW = IntW + RunLog2Max;
  localparam int unsigned AccW = FwhtW + 5;

  typedef logic signed [IntW-1:0] int_value_t;
  typedef logic signed [FwhtW-1:0] fwht_value_t;
  typedef logic signed [AccW-1:0] acc_value_t;

  typedef int_value_t [StepRows-1:0][Tokens-1:0] int_step_t;
  typedef fwht_value_t [StepRows-1:0][Tokens-1:0] fwht_step_t;
  typedef acc_value_t [StepRows-1:0][Tokens-1:0] acc_step_t;
  typedef fwht_value_t [WordRows-1:0][Tokens-1:0] block_word_t;

  // Kinds of work that share the read lanes and the output lanes
  typedef enum logic [1:0] {
    KindCopy   = 2'd0,
    KindLoad   = 2'd1,
    KindRotate = 2'd2,
    KindQuant  = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic [ChannelW-1:0] channel;
    logic last;
  } read_desc_t;

  typedef struct packed {
    kind_e kind;
    logic [ChannelW-1:0] channel;
  } post_tag_t;

  // Operand source of the output lanes
  typedef enum logic [1:0] {
    SourceInt  = 2'd0,
    SourceFp16 = 2'd1,
    SourceFp32 = 2'd2
  } source_e;

  // Output lanes: sign and magnitude, pre-shift, integer conversion, multiply, scale
  localparam int unsigned PostConvertLatency = 2 + INT32_TO_FP32_LATENCY;
  localparam int unsigned PostLatency = PostConvertLatency + FP32_MUL_LATENCY + FP32_TO_INT8_LATENCY;

  localparam fp32_t FpOne = 32'h3F80_0000;

  // Block floating point: round_half_even(|v| x 2^(20 - e)) for a normal or zero v, in two steps
  typedef struct packed {
    logic sign;
    logic zero;
    logic [4:0] amount;
    logic [FP32_MANTISSA_WIDTH-1:0] mantissa;
  } block_shift_t;

  typedef struct packed {
    logic sign;
    logic [IntW-2:0] magnitude;
  } block_int_t;

  // Right shift of the significand, 31 and more giving zero
  function automatic block_shift_t block_shift(fp32_t value, logic [7:0] block_exponent);
    logic [8:0] shift;
    block_shift_t result;
    shift = {1'b0, block_exponent} - {1'b0, value.exponent} + 9'd3;
    result.sign = value.sign;
    result.zero = value.exponent == '0;
    result.amount = shift > 9'd31 ? 5'd31 : shift[4:0];
    result.mantissa = value.mantissa;
    return result;
  endfunction

  function automatic block_int_t block_round(block_shift_t value);
    logic [54:0] shifted;
    logic round, sticky;
    block_int_t result;
    shifted = {1'b1, value.mantissa, 31'd0} >> value.amount;
    round = shifted[30];
    sticky = |shifted[29:0];
    result.sign = value.sign;
    result.magnitude = (IntW - 1)'(shifted[54:31]) + (IntW - 1)'(round && (sticky || shifted[31]));
    if (value.zero) begin
      result.magnitude = '0;
    end
    return result;
  endfunction

endpackage
