// One FP32 lane of the vector unit, with two multipliers, an adder, exp, the reciprocal and the
// output conversions. The settings of a pass chain these units in the order its function needs
// and tap the chain at one point, so every result of a pass has the same latency.

`include "fn_assert.svh"

module fn_vec_lane
  import fn_fp_pkg::*;
  import fn_vec_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  lane_cfg_t         cfg_i,
    input  logic              valid_i,
    input  logic              used_i,
    input  fp32_t             a1_i,
    input  fp32_t             b1_i,
    input  fp32_t             a2_i,
    input  fp32_t             b2_i,
    input  fp32_t             side_i,
    input  logic              mask_i,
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
  // fan-out off the operand muxes. The settings change only while the lanes are empty. The
  // copies hold equal values, so they are kept to stop synthesis merging them into one.
  (* keep *) lane_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // A lane has two multipliers, one adder, exp and reciprocal, and each pass routes them in the
  // order its function needs. SWIGLU runs exp, the adder, the reciprocal and then both
  // multipliers, every other lane pass starts with the multipliers.
  logic swiglu, mul_first_b;

  assign swiglu = cfg_q.tap == TapMulE;
  assign mul_first_b = cfg_q.tap inside {TapAdd, TapExp};

  // Operand selects of the multipliers, decoded as the settings are registered. Each select
  // drives its operand bits straight into the first partial products, so every byte of every
  // operand mux gets its own flop to keep the decode and the fan-out tree out of that stage.
  // SWIGLU's late g and u need no select here, because the feed loads them into b1 and side.
  localparam int unsigned Bytes = FP32_WIDTH / 8;

  (* keep *)logic [Bytes-1:0] rcp_select_q;
  (* keep *)logic [Bytes-1:0] a2_select_q;
  (* keep *)logic [Bytes-1:0] b2_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcp_select_q <= '0;
      a2_select_q  <= '0;
      b2_select_q  <= '0;
    end else begin
      rcp_select_q <= {Bytes{cfg_i.tap == TapMulE}};
      a2_select_q  <= {Bytes{cfg_i.tap inside {TapAdd, TapExp}}};
      b2_select_q  <= {Bytes{cfg_i.tap inside {TapAdd, TapExp}}};
    end
  end

  // First multiplier: x times a factor, or the reciprocal times g in SWIGLU
  logic mul_a_valid;
  fp32_t mul_a, mul_a_in_a;

  for (genvar index = 0; index < Bytes; index++) begin : g_mul_a_byte
    assign mul_a_in_a[8*index+:8] = rcp_select_q[index] ? rcp_o[8*index+:8] : a1_i[8*index+:8];
  end

  fn_fp32_mul u_mul_a (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(swiglu ? rcp_valid_o : valid_i),
      .used_i(used_i),
      .a_i(mul_a_in_a),
      .b_i(b1_i),
      .valid_o(mul_a_valid),
      .result_o(mul_a)
  );

  // Second multiplier: beside the first for the adder, or after it for (x r) gamma and (g s) u
  logic mul_b_valid;
  fp32_t mul_b, mul_b_in_a, mul_b_in_b, side_delayed;

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_side_delay (
      .clk_i (clk_i),
      .data_i(side_i),
      .data_o(side_delayed)
  );

  for (genvar index = 0; index < Bytes; index++) begin : g_mul_b_byte
    assign mul_b_in_a[8*index+:8] = a2_select_q[index] ? a2_i[8*index+:8] : mul_a[8*index+:8];
    assign mul_b_in_b[8*index+:8] =
        b2_select_q[index] ? b2_i[8*index+:8] : side_delayed[8*index+:8];
  end

  fn_fp32_mul u_mul_b (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(mul_first_b ? valid_i && cfg_q.add_uses_mul_b :
                             mul_a_valid && cfg_q.tap inside {TapMulD, TapMulE}),
      .used_i(used_i),
      .a_i(mul_b_in_a),
      .b_i(mul_b_in_b),
      .valid_o(mul_b_valid),
      .result_o(mul_b)
  );

  // Adder: the two products (with -0 as the neutral second operand), or 1 + e in SWIGLU
  logic add_valid, exp_valid;
  fp32_t add, add_a, add_b, exp_out;

  assign add_a = swiglu ? FpOne : mul_a;
  assign add_b = swiglu ? exp_out : (cfg_q.add_uses_mul_b ? mul_b : FpNegZero);

  fn_fp32_add u_add (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(swiglu ? exp_valid : mul_a_valid && mul_first_b),
      .used_i(used_i),
      .a_i(add_a),
      .b_i(add_b),
      .subtract_i(cfg_q.add_subtract && !swiglu),
      .valid_o(add_valid),
      .result_o(add)
  );

  // Exp of the adder output with masked rows forced to -inf, or of -g straight from the operand.
  // The mask arrives a cycle after the operands, so its delay is one short.
  logic  mask_at_exp;
  fp32_t exp_in;

  fn_vec_delay #(
      .WIDTH(1),
      .DEPTH(M + A - 1)
  ) u_mask_delay (
      .clk_i (clk_i),
      .data_i(mask_i),
      .data_o(mask_at_exp)
  );

  always_comb begin
    if (swiglu) begin
      exp_in = {!a1_i.sign, a1_i[30:0]};
    end else begin
      exp_in = mask_at_exp ? FpNegInf : add;
    end
  end

  fn_vec_exp u_exp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(swiglu ? valid_i : add_valid && cfg_q.tap == TapExp),
      .value_i(exp_in),
      .valid_o(exp_valid),
      .result_o(exp_out)
  );

  // Reciprocal of 1 + e, or of a token unit value between passes
  fp32_t rcp_in;

  assign rcp_in = token_rcp_valid_i ? token_rcp_i : add;

  fn_vec_rcp u_rcp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i((add_valid && swiglu) || token_rcp_valid_i),
      .value_i(rcp_in),
      .valid_o(rcp_valid_o),
      .result_o(rcp_o)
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
      TapMulD, TapMulE: begin
        tap_valid_o = mul_b_valid;
        tap_o = mul_b;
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
      .used_i(used_i),
      .value_i(tap_o),
      .valid_o(),
      .result_o(out_fp16_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fn_fp32_to_int8 u_to_int8 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(tap_valid_o),
      .used_i(used_i),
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
  `FN_ASSERT(rcp_select_copies_a, rcp_select_q == {Bytes{swiglu}})
  `FN_ASSERT(mul_b_select_copies_a,
             a2_select_q == {Bytes{mul_first_b}} && b2_select_q == {Bytes{mul_first_b}})
  `FN_ASSERT(token_rcp_idle_a, token_rcp_valid_i |-> !(add_valid && swiglu))
  `FN_ASSERT(mul_pair_a, mul_first_b && mul_b_valid |-> mul_a_valid)

endmodule
