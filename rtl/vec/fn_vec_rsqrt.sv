// Reciprocal square root of one FP32 value per cycle in fixed point, with a fixed latency of
// RsqrtLatency cycles ("Table functions" of the vector numerics). A 10-bit table entry R0 about
// 1/sqrt(2^b m) gives the exact residual D = 2^43 - 2^b M R0^2, the series
// S = 1 + d/2 + 3 d^2/8 + 5 d^3/16 follows from one square and one small product, and
// Y = R0 S is rounded once. R0^2 is read from a table of its own, which frees a stage for Y to
// take two. The unit has one instance, which the eight tokens share.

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

  localparam int unsigned R0W = RSQRT_WIDTH;
  localparam int unsigned M2W = FP32_SIGNIFICAND_WIDTH + 1;
  localparam int unsigned SplitW = R0W;  // R0^2 is multiplied in two halves
  localparam int unsigned HalfW = M2W + SplitW;
  localparam int unsigned DW = 38;  // |D| < 2^37
  localparam int unsigned Q2W = 33;  // Q2 < 2^33
  localparam int unsigned DeltaW = 25;  // |S - 2^30| < 2^23
  localparam int unsigned YF = 40;
  localparam int unsigned R0SplitW = R0W / 2;  // R0 S - R0 2^30 is formed in two halves of R0
  localparam int unsigned YHalfW = R0W - R0SplitW + 1 + DeltaW;
  localparam int unsigned IndexW = $clog2(RSQRT_ENTRIES);

  typedef logic [2*R0W-1:0] r0_square_t;

  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic signed [9:0] k;
  } side_t;

  side_t side_d;
  side_t [RsqrtLatency-2:0] side_q;
  logic [RsqrtLatency-1:0] valid_q;

  // Stage 1: specials, b = E mod 2, the tables and M2 = M << b. E is odd when the exponent
  // field is even.
  logic odd;
  logic [IndexW-1:0] index;
  logic [R0W-1:0] r0_q[6];
  r0_square_t r0_square_table[RSQRT_ENTRIES];
  r0_square_t r0_square_q;
  logic [M2W-1:0] m2_q;

  assign odd   = !value_i.exponent[0];
  assign index = {odd, value_i.mantissa[22-:IndexW-1]};

  for (genvar entry = 0; entry < RSQRT_ENTRIES; entry++) begin : g_square
    assign r0_square_table[entry] =
        r0_square_t'(RSQRT_TABLE[entry]) * r0_square_t'(RSQRT_TABLE[entry]);
  end

  always_comb begin
    side_d.special = fp32_is_nan(value_i) || fp32_is_zero(value_i) || value_i.sign ||
        fp32_is_inf(value_i);
    if (fp32_is_zero(value_i)) begin
      side_d.special_value = FpPosInf;
    end else if (fp32_is_nan(value_i) || value_i.sign) begin
      side_d.special_value = FP32_CANONICAL_NAN;
    end else begin
      side_d.special_value = FpPosZero;
    end
    // k = -(E - b) / 2 with E = f - 127
    side_d.k = 10'(signed'(10'(FP32_BIAS) + 10'(odd) - 10'(value_i.exponent)) >>> 1);
  end

  // Stage 2: the two halves of M2 R0^2
  logic [HalfW-1:0] high_q, low_q;

  // Stage 3: D = 2^43 - M2 R0^2, of which only the low DW bits are not constant
  logic signed [DW-1:0] d_d, d_q[2];

  assign d_d = DW'(-((DW'(high_q) << SplitW) + DW'(low_q)));

  // Stage 4: Q2 = (D >> 21)^2
  logic signed [DW-22:0] ds;
  logic [Q2W-1:0] q2_d, q2_q;

  // The square is below 2^33, so it is formed at that width
  assign ds   = d_q[0][DW-1:21];
  assign q2_d = Q2W'(ds * ds);

  // Stage 5: Q3 = (Q2 >> 18) (D >> 27) and S - 2^30 = (D >> 14) + (3 Q2 >> 17) + (5 Q3 >> 16)
  logic signed [Q2W-18:0] q2_high;
  logic signed [DW-28:0] d_high;
  logic signed [Q2W-18+DW-27:0] q3;
  logic signed [DeltaW-1:0] delta_d, delta_q;
  logic [Q2W+1:0] q2_three;
  logic signed [Q2W-18+DW-27+3:0] q3_five;

  assign q2_high = {1'b0, q2_q[Q2W-1:18]};
  assign d_high = d_q[1][DW-1:27];
  assign q3 = q2_high * d_high;
  assign q2_three = (Q2W + 2)'(q2_q) * (Q2W + 2)'(3);
  assign q3_five = q3 * signed'(4'd5);
  assign delta_d = DeltaW'(d_q[1] >>> 14) + DeltaW'(q2_three >> 17) + DeltaW'(q3_five >>> 16);

  // Stage 6: both halves of R0 (S - 2^30)
  logic signed [YHalfW-1:0] y_high_d, y_high_q, y_low_d, y_low_q;

  assign y_high_d = signed'({1'b0, r0_q[4][R0W-1:R0SplitW]}) * delta_q;
  assign y_low_d  = signed'({1'b0, r0_q[4][R0SplitW-1:0]}) * delta_q;

  // Stage 7: Y = R0 2^30 + R0 (S - 2^30)
  logic [YF:0] y_d, y_q;

  assign y_d = ((YF + 1)'(r0_q[5]) << 30) + ((YF + 1)'(y_high_q) << R0SplitW) + (YF + 1)'(y_low_q);

  // Stage 8: round
  fp32_t result_d, result_q;

  fn_vec_round #(
      .YF(YF)
  ) u_round (
      .y_i(y_q),
      .k_i(side_q[RsqrtLatency-2].k),
      .sign_i(1'b0),
      .special_i(side_q[RsqrtLatency-2].special),
      .special_value_i(side_q[RsqrtLatency-2].special_value),
      .result_o(result_d)
  );

  always_ff @(posedge clk_i) begin
    r0_q[0] <= RSQRT_TABLE[index];
    r0_square_q <= r0_square_table[index];
    m2_q <= odd ? {1'b1, value_i.mantissa, 1'b0} : {2'b01, value_i.mantissa};
    high_q <= m2_q * HalfW'(r0_square_q[2*R0W-1:SplitW]);
    low_q <= m2_q * HalfW'(r0_square_q[SplitW-1:0]);
    d_q[0] <= d_d;
    d_q[1] <= d_q[0];
    q2_q <= q2_d;
    delta_q <= delta_d;
    y_high_q <= y_high_d;
    y_low_q <= y_low_d;
    y_q <= y_d;
    result_q <= result_d;
    for (int stage = 1; stage < 6; stage++) begin
      r0_q[stage] <= r0_q[stage-1];
    end
    side_q <= {side_q[RsqrtLatency-3:0], side_d};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RsqrtLatency-2:0], valid_i};
    end
  end

  assign valid_o  = valid_q[RsqrtLatency-1];
  assign result_o = result_q;

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(result_known_a, valid_o ? result_o : '0)

endmodule
