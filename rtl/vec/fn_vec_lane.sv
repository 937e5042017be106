// One of the sixteen FP32 lanes of the vector unit.
// A lane is a fixed chain: two multipliers, an adder, exp, a second adder, reciprocal and two
// more multipliers, followed by the FP16 and INT8 output conversions. Each pass taps the chain
// at one point, so every result of a pass has the same latency and results stay in order.

`include "fn_assert.svh"

module fn_vec_lane
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  lane_cfg_t         cfg_i,
    input  logic              valid_i,
    input  fp32_t             a1_i,
    input  fp32_t             b1_i,
    input  fp32_t             a2_i,
    input  fp32_t             b2_i,
    input  fp32_t             side_i,
    input  logic              mask_i,
    input  fp32_t             late_g_i,
    input  fp32_t             late_u_i,
    input  logic              token_rcp_valid_i,
    input  fp32_t             token_rcp_i,
    output logic              rcp_valid_o,
    output fp32_t             rcp_o,
    output logic              tap_valid_o,
    output fp32_t             tap_o,
    output logic              out_valid_o,
    output fp32_t             out_fp32_o,
    output fp16_t             out_fp16_o,
    output logic signed [7:0] out_int8_o
);

  localparam int unsigned M = FP32_MUL_LATENCY;
  localparam int unsigned A = FP32_ADD_LATENCY;

  // Each lane registers its own copy of the settings, which keeps the function decode and its
  // fan-out off the operand muxes. The settings change only while the lanes are empty.
  lane_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // First multipliers
  logic mul_a_valid, mul_b_valid;
  fp32_t mul_a, mul_b;

  fn_fp32_mul u_mul_a (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_i),
      .a_i(a1_i),
      .b_i(b1_i),
      .valid_o(mul_a_valid),
      .result_o(mul_a)
  );

  fn_fp32_mul u_mul_b (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_i && cfg_q.add_uses_mul_b),
      .a_i(a2_i),
      .b_i(b2_i),
      .valid_o(mul_b_valid),
      .result_o(mul_b)
  );

  // First adder, with -0 as the neutral operand
  logic add_valid;
  fp32_t add, add_b;

  assign add_b = cfg_q.add_uses_mul_b ? mul_b : FpNegZero;

  fn_fp32_add u_add (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(mul_a_valid),
      .a_i(mul_a),
      .b_i(add_b),
      .subtract_i(cfg_q.add_subtract),
      .valid_o(add_valid),
      .result_o(add)
  );

  // Exp, masked rows forced to -inf
  logic mask_at_exp, exp_valid;
  fp32_t exp_in, exp_out;

  fn_vec_delay #(
      .WIDTH(1),
      .DEPTH(M + A)
  ) u_mask_delay (
      .clk_i (clk_i),
      .data_i(mask_i),
      .data_o(mask_at_exp)
  );

  assign exp_in = mask_at_exp ? FpNegInf : add;

  fn_vec_exp u_exp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(add_valid && cfg_q.tap inside {TapExp, TapMulE}),
      .value_i(exp_in),
      .valid_o(exp_valid),
      .result_o(exp_out)
  );

  // One plus exp, then reciprocal
  logic one_plus_valid;
  fp32_t one_plus, rcp_in;

  fn_fp32_add u_one_plus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(exp_valid && cfg_q.tap == TapMulE),
      .a_i(FpOne),
      .b_i(exp_out),
      .subtract_i(1'b0),
      .valid_o(one_plus_valid),
      .result_o(one_plus)
  );

  assign rcp_in = token_rcp_valid_i ? token_rcp_i : one_plus;

  fn_vec_rcp u_rcp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(one_plus_valid || token_rcp_valid_i),
      .value_i(rcp_in),
      .valid_o(rcp_valid_o),
      .result_o(rcp_o)
  );

  // Trailing multipliers: (x r) gamma for RMSNORM, (g s) u for SWIGLU
  logic mul_d_valid, mul_e_valid;
  fp32_t side_delayed, u_delayed, mul_d_a, mul_d_b, mul_d, mul_e;

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_side_delay (
      .clk_i (clk_i),
      .data_i(side_i),
      .data_o(side_delayed)
  );

  assign mul_d_a = cfg_q.mul_d_after_rcp ? rcp_o : mul_a;
  assign mul_d_b = cfg_q.mul_d_after_rcp ? late_g_i : side_delayed;

  fn_fp32_mul u_mul_d (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(cfg_q.mul_d_after_rcp ? (rcp_valid_o && cfg_q.tap == TapMulE) :
                                       (mul_a_valid && cfg_q.tap == TapMulD)),
      .a_i(mul_d_a),
      .b_i(mul_d_b),
      .valid_o(mul_d_valid),
      .result_o(mul_d)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_u_delay (
      .clk_i (clk_i),
      .data_i(late_u_i),
      .data_o(u_delayed)
  );

  fn_fp32_mul u_mul_e (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(mul_d_valid && cfg_q.tap == TapMulE),
      .a_i(mul_d),
      .b_i(u_delayed),
      .valid_o(mul_e_valid),
      .result_o(mul_e)
  );

  // Result tap
  always_comb begin
    case (cfg_q.tap)
      TapAdd: begin
        tap_valid_o = add_valid;
        tap_o = add;
      end
      TapExp: begin
        tap_valid_o = exp_valid;
        tap_o = exp_out;
      end
      TapMulD: begin
        tap_valid_o = mul_d_valid;
        tap_o = mul_d;
      end
      TapMulE: begin
        tap_valid_o = mul_e_valid;
        tap_o = mul_e;
      end
      default: begin
        tap_valid_o = mul_a_valid;
        tap_o = mul_a;
      end
    endcase
  end

  // Output formats
  /* verilator lint_off PINCONNECTEMPTY */
  fn_fp32_to_fp16 u_to_fp16 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(tap_valid_o),
      .value_i(tap_o),
      .valid_o(),
      .result_o(out_fp16_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fn_fp32_to_int8 u_to_int8 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(tap_valid_o),
      .value_i(tap_o),
      .valid_o(out_valid_o),
      .result_o(out_int8_o)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(FormatLatency)
  ) u_fp32_delay (
      .clk_i (clk_i),
      .data_i(tap_o),
      .data_o(out_fp32_o)
  );

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT(settings_settled_a, (valid_i || token_rcp_valid_i) |-> cfg_i == cfg_q)
  `FN_ASSERT(token_rcp_idle_a, token_rcp_valid_i |-> !one_plus_valid)
  `FN_ASSERT(mul_pair_a, mul_b_valid |-> mul_a_valid)

endmodule
