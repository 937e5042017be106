// Reciprocal square root of one FP32 lane with a fixed latency of RsqrtLatency cycles.
// The exponent is made even by folding its low bit into the mantissa, a 128-entry table
// gives r0, and with d = 1 - m r0^2 we refine it as r0 + r0 d (1/2 + d (3/8 + d 5/16)).
// Zeros, negative values, infinities and NaNs bypass the datapath.

`include "fn_assert.svh"

module fn_vec_rsqrt
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
  import fn_vec_table_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  fp32_t value_i,
    output logic  valid_o,
    output fp32_t result_o
);

  localparam int unsigned M = FP32_MUL_LATENCY;
  localparam int unsigned A = FP32_ADD_LATENCY;
  localparam int unsigned FractionW = $clog2(RSQRT_ENTRIES) - 1;
  localparam int unsigned SideDelay = 6 * M + 4 * A;

  typedef struct packed {
    logic special;
    logic signed [9:0] shift;
  } side_t;

  // Input register, specials and table
  logic valid_q;
  logic odd;
  logic signed [9:0] unbiased;
  fp32_t m_q, r0_q;
  side_t side_d, side_q;
  fp32_t special_value_d, special_value_q;

  always_comb begin
    unbiased = 10'(value_i.exponent) - 10'(FP32_BIAS);
    odd = unbiased[0];
    side_d.special = fp32_is_nan(value_i) || fp32_is_zero(value_i) || value_i.sign ||
        fp32_is_inf(value_i);
    side_d.shift = -((unbiased - $signed({9'd0, odd})) >>> 1);
    if (fp32_is_zero(value_i)) begin
      special_value_d = FpPosInf;
    end else if (fp32_is_nan(value_i) || value_i.sign) begin
      special_value_d = FP32_CANONICAL_NAN;
    end else begin
      special_value_d = FpPosZero;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    m_q <= {1'b0, 8'(FP32_BIAS) + 8'(odd), value_i.mantissa};
    r0_q <= RSQRT_TABLE[{odd, value_i.mantissa[22-:FractionW]}];
    side_q <= side_d;
    special_value_q <= special_value_d;
  end

  // Refinement
  logic a1_valid, a2_valid, d_valid, q1_valid, q2_valid, q3_valid, q4_valid, q5_valid;
  logic y1_valid, y2_valid;
  fp32_t a1, a2, d, q1, q2, q3, q4, q5, y1, y2;
  fp32_t r0_a2, r0_y1, r0_y2, d_first, d_second;

  fn_fp32_mul u_a1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q),
      .a_i(m_q),
      .b_i(r0_q),
      .valid_o(a1_valid),
      .result_o(a1)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_r0_a2 (
      .clk_i (clk_i),
      .data_i(r0_q),
      .data_o(r0_a2)
  );

  fn_fp32_mul u_a2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(a1_valid),
      .a_i(a1),
      .b_i(r0_a2),
      .valid_o(a2_valid),
      .result_o(a2)
  );

  fn_fp32_add u_d (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(a2_valid),
      .a_i(FpOne),
      .b_i(a2),
      .subtract_i(1'b1),
      .valid_o(d_valid),
      .result_o(d)
  );

  fn_fp32_mul u_q1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(d_valid),
      .a_i(d),
      .b_i(RsqrtC3),
      .valid_o(q1_valid),
      .result_o(q1)
  );

  fn_fp32_add u_q2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q1_valid),
      .a_i(q1),
      .b_i(RsqrtC2),
      .subtract_i(1'b0),
      .valid_o(q2_valid),
      .result_o(q2)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M + A)
  ) u_d_first (
      .clk_i (clk_i),
      .data_i(d),
      .data_o(d_first)
  );

  fn_fp32_mul u_q3 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q2_valid),
      .a_i(q2),
      .b_i(d_first),
      .valid_o(q3_valid),
      .result_o(q3)
  );

  fn_fp32_add u_q4 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q3_valid),
      .a_i(q3),
      .b_i(FpHalf),
      .subtract_i(1'b0),
      .valid_o(q4_valid),
      .result_o(q4)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M + A)
  ) u_d_second (
      .clk_i (clk_i),
      .data_i(d_first),
      .data_o(d_second)
  );

  fn_fp32_mul u_q5 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q4_valid),
      .a_i(q4),
      .b_i(d_second),
      .valid_o(q5_valid),
      .result_o(q5)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(4 * M + 3 * A)
  ) u_r0_y1 (
      .clk_i (clk_i),
      .data_i(r0_a2),
      .data_o(r0_y1)
  );

  fn_fp32_mul u_y1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q5_valid),
      .a_i(r0_y1),
      .b_i(q5),
      .valid_o(y1_valid),
      .result_o(y1)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_r0_y2 (
      .clk_i (clk_i),
      .data_i(r0_y1),
      .data_o(r0_y2)
  );

  fn_fp32_add u_y2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(y1_valid),
      .a_i(r0_y2),
      .b_i(y1),
      .subtract_i(1'b0),
      .valid_o(y2_valid),
      .result_o(y2)
  );

  // Side data to the end
  side_t side_end;
  fp32_t special_value_end;

  fn_vec_delay #(
      .WIDTH(11 + 32),
      .DEPTH(SideDelay)
  ) u_side_delay (
      .clk_i (clk_i),
      .data_i({side_q, special_value_q}),
      .data_o({side_end, special_value_end})
  );

  // Scale by 2^-(E - b)/2
  logic valid_out_q;
  fp32_t result_d, result_q;

  assign result_d = side_end.special ? special_value_end : scale_pow2(y2, side_end.shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= y2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  assign valid_o  = valid_out_q;
  assign result_o = result_q;

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)

endmodule
