// Reciprocal of one FP32 lane with a fixed latency of RcpLatency cycles.
// A 128-entry table indexed by the top seven mantissa bits gives r0, and with d = 1 - m r0
// we refine it as r0 + r0 (d + d^2 + d^3). The result is scaled by 2^-E exactly, and zeros,
// infinities and NaNs bypass the datapath.

`include "fn_assert.svh"

module fn_vec_rcp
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
  localparam int unsigned IndexW = $clog2(RCP_ENTRIES);
  localparam int unsigned SideW = 1 + 1 + 10;
  localparam int unsigned SideDelay = 4 * M + 4 * A;

  typedef struct packed {
    logic special;
    logic sign;
    logic signed [9:0] shift;
  } side_t;

  // Input register, specials and table
  logic valid_q;
  fp32_t m_q, r0_q;
  side_t side_d, side_q;
  fp32_t special_value_d, special_value_q;

  always_comb begin
    side_d.special = fp32_is_nan(value_i) || fp32_is_zero(value_i) || fp32_is_inf(value_i);
    side_d.sign = value_i.sign;
    side_d.shift = 10'(FP32_BIAS) - 10'(value_i.exponent);
    if (fp32_is_nan(value_i)) begin
      special_value_d = FP32_CANONICAL_NAN;
    end else if (fp32_is_zero(value_i)) begin
      special_value_d = {value_i.sign, 8'hFF, 23'd0};
    end else begin
      special_value_d = {value_i.sign, 31'd0};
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
    m_q <= {1'b0, 8'(FP32_BIAS), value_i.mantissa};
    r0_q <= RCP_TABLE[value_i.mantissa[22-:IndexW]];
    side_q <= side_d;
    special_value_q <= special_value_d;
  end

  // Refinement
  logic e_valid, d_valid, q1_valid, q2_valid, q3_valid, q4_valid, y1_valid, y2_valid;
  fp32_t e, d, q1, q2, q3, q4, y1, y2, d_first, d_second, r0_y1, r0_y2;

  fn_fp32_mul u_e (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q),
      .a_i(m_q),
      .b_i(r0_q),
      .valid_o(e_valid),
      .result_o(e)
  );

  fn_fp32_add u_d (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(e_valid),
      .a_i(FpOne),
      .b_i(e),
      .subtract_i(1'b1),
      .valid_o(d_valid),
      .result_o(d)
  );

  fn_fp32_add u_q1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(d_valid),
      .a_i(d),
      .b_i(FpOne),
      .subtract_i(1'b0),
      .valid_o(q1_valid),
      .result_o(q1)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(A)
  ) u_d_first (
      .clk_i (clk_i),
      .data_i(d),
      .data_o(d_first)
  );

  fn_fp32_mul u_q2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q1_valid),
      .a_i(q1),
      .b_i(d_first),
      .valid_o(q2_valid),
      .result_o(q2)
  );

  fn_fp32_add u_q3 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q2_valid),
      .a_i(q2),
      .b_i(FpOne),
      .subtract_i(1'b0),
      .valid_o(q3_valid),
      .result_o(q3)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M + A)
  ) u_d_second (
      .clk_i (clk_i),
      .data_i(d_first),
      .data_o(d_second)
  );

  fn_fp32_mul u_q4 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q3_valid),
      .a_i(q3),
      .b_i(d_second),
      .valid_o(q4_valid),
      .result_o(q4)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(3 * M + 3 * A)
  ) u_r0_y1 (
      .clk_i (clk_i),
      .data_i(r0_q),
      .data_o(r0_y1)
  );

  fn_fp32_mul u_y1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q4_valid),
      .a_i(r0_y1),
      .b_i(q4),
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
      .WIDTH(SideW + 32),
      .DEPTH(SideDelay)
  ) u_side_delay (
      .clk_i (clk_i),
      .data_i({side_q, special_value_q}),
      .data_o({side_end, special_value_end})
  );

  // Scale by 2^-E
  logic valid_out_q;
  fp32_t result_d, result_q;

  always_comb begin
    if (side_end.special) begin
      result_d = special_value_end;
    end else begin
      result_d = scale_pow2(y2, side_end.shift);
      result_d.sign = side_end.sign;
    end
  end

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
