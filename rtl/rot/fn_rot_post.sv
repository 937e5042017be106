// Sixteen output lanes of the rotation unit, two channel rows of eight tokens a beat. A lane
// multiplies an order-m sum, an FP16 value or an FP32 value by its token's FP32 factor, and then
// scales the product by a power of two or converts it to INT8. The latency is fixed and the lanes
// never stall.

`include "fn_assert.svh"

module fn_rot_post
  import fn_fp_pkg::*;
  import fn_vec_pkg::scale_pow2;
  import fn_rot_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input source_e source_i,
    input logic quant_i,
    input fp32_t [Tokens-1:0] factor_i,
    input logic signed [Tokens-1:0][9:0] shift_i,
    input logic [Tokens-1:0] token_used_i,

    input logic                             valid_i,
    input post_tag_t                        tag_i,
    input acc_step_t                        int_i,
    input logic      [StepValues-1:0][15:0] fp16_i,
    input fp32_t     [StepValues-1:0]       fp32_i,

    output logic                              valid_o,
    output post_tag_t                         tag_o,
    output fp32_t       [StepValues-1:0]      fp32_o,
    output logic signed [StepValues-1:0][7:0] int8_o
);

  localparam int unsigned ScaleDelay = FP32_TO_INT8_LATENCY - 1;

  // Valid and tag
  logic [PostLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PostLatency-2:0], valid_i};
    end
  end

  fn_vec_delay #(
      .WIDTH($bits(post_tag_t)),
      .DEPTH(PostLatency)
  ) u_tag_delay (
      .clk_i (clk_i),
      .data_i(tag_i),
      .data_o(tag_o)
  );

  assign valid_o = valid_q[PostLatency-1];

  for (genvar lane = 0; lane < StepValues; lane++) begin : g_lane
    localparam int unsigned Row = lane / Tokens;
    localparam int unsigned Token = lane % Tokens;

    // Sign and magnitude, then the pre-shift
    logic sign_q, shifted_q;
    logic [AccW-1:0] magnitude_q;
    logic signed [31:0] narrow_q;

    always_ff @(posedge clk_i) begin
      sign_q <= int_i[Row][Token] < 0;
      magnitude_q <= int_i[Row][Token] < 0 ? AccW'(-int_i[Row][Token]) : AccW'(int_i[Row][Token]);
    end

    always_ff @(posedge clk_i) begin
      logic [31:0] narrow;
      shifted_q <= magnitude_q[AccW-1:30] != '0;
      if (magnitude_q[AccW-1:30] != '0) begin
        narrow = 32'(magnitude_q[AccW-1:2]) | 32'(magnitude_q[1:0] != '0);
      end else begin
        narrow = magnitude_q[31:0];
      end
      narrow_q <= sign_q ? -signed'(narrow) : signed'(narrow);
    end

    logic  converted_valid;
    fp32_t converted;

    fn_int32_to_fp32 u_convert (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_q[1] && source_i == SourceInt),
        .used_i(token_used_i[Token]),
        .value_i(narrow_q),
        .valid_o(converted_valid),
        .result_o(converted)
    );

    // FP16 and FP32 operands
    logic half_valid;
    fp32_t half_value, float_operand, float_delayed;

    fn_fp16_to_fp32 u_half (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_i && source_i == SourceFp16),
        .used_i(token_used_i[Token]),
        .value_i(fp16_i[lane]),
        .valid_o(half_valid),
        .result_o(half_value)
    );

    fp32_t float_q;

    always_ff @(posedge clk_i) begin
      float_q <= fp32_i[lane];
    end

    assign float_operand = source_i == SourceFp16 ? half_value : float_q;

    fn_vec_delay #(
        .WIDTH($bits(fp32_t)),
        .DEPTH(PostConvertLatency - 1)
    ) u_float_delay (
        .clk_i (clk_i),
        .data_i(float_operand),
        .data_o(float_delayed)
    );

    logic shifted_delayed;

    fn_vec_delay #(
        .WIDTH(1),
        .DEPTH(INT32_TO_FP32_LATENCY + FP32_MUL_LATENCY)
    ) u_shifted_delay (
        .clk_i (clk_i),
        .data_i(shifted_q),
        .data_o(shifted_delayed)
    );

    // Multiply
    logic  product_valid;
    fp32_t product;

    fn_fp32_mul u_mul (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_q[PostConvertLatency-1]),
        .used_i(token_used_i[Token]),
        .a_i(source_i == SourceInt ? converted : float_delayed),
        .b_i(factor_i[Token]),
        .valid_o(product_valid),
        .result_o(product)
    );

    // Power-of-two scale or INT8
    fp32_t scaled_q;
    logic signed [9:0] shift;

    assign shift = shift_i[Token] + ((source_i == SourceInt && shifted_delayed) ? 10'sd2 : 10'sd0);

    always_ff @(posedge clk_i) begin
      scaled_q <= scale_pow2(product, shift);
    end

    fn_vec_delay #(
        .WIDTH($bits(fp32_t)),
        .DEPTH(ScaleDelay)
    ) u_scaled_delay (
        .clk_i (clk_i),
        .data_i(scaled_q),
        .data_o(fp32_o[lane])
    );

    logic int8_valid;

    fn_fp32_to_int8 u_int8 (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(product_valid && quant_i),
        .used_i(token_used_i[Token]),
        .value_i(product),
        .valid_o(int8_valid),
        .result_o(int8_o[lane])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = converted_valid ^ half_valid ^ int8_valid;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)

endmodule
