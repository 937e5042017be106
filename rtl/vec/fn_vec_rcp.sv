// Reciprocal of one FP32 value per cycle in fixed point, with a fixed latency of RcpLatency
// cycles ("Table functions" of the vector numerics). A 9-bit table entry R0 about 1/m gives the
// exact residual D = 2^32 - M R0, the series S = 1 + d + d^2 + d^3 follows from one 16-bit
// square and one 11 x 10 product, and Y = R0 S is rounded once. Zeros, infinities and NaNs
// bypass the datapath through a flag. R0 is recoded into radix-4 digits a stage before Y, so
// the product of stage five starts from registered digit selects.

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

  localparam int unsigned R0W = RCP_WIDTH;
  localparam int unsigned DW = 26;  // |D| < 2^25
  localparam int unsigned Q2W = 29;  // Q2 < 2^29
  localparam int unsigned DeltaW = 26;  // S - 2^30, |S - 2^30| < 2^24
  localparam int unsigned YF = 39;
  localparam int unsigned Digits = R0W / 2 + 1;  // radix-4 digits of R0, the top one never negative

  // One digit of R0 in -2 to 2
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  typedef logic [YF:0] y_t;

  // Sign, exponent and special case, carried to the rounding
  typedef struct packed {
    logic special;
    fp32_t special_value;
    logic sign;
    logic signed [9:0] k;
  } side_t;

  side_t side_d;
  side_t [RcpLatency-2:0] side_q;
  logic [RcpLatency-1:0] valid_q;

  // Stage 1: specials and table
  logic [FP32_SIGNIFICAND_WIDTH-1:0] m_q;
  logic [R0W-1:0] r0_d, r0_q[4];

  always_comb begin
    side_d.special = fp32_is_nan(value_i) || fp32_is_zero(value_i) || fp32_is_inf(value_i);
    if (fp32_is_nan(value_i)) begin
      side_d.special_value = FP32_CANONICAL_NAN;
    end else if (fp32_is_zero(value_i)) begin
      side_d.special_value = {value_i.sign, FP32_EXPONENT_MAX, 23'd0};
    end else begin
      side_d.special_value = {value_i.sign, 31'd0};
    end
    side_d.sign = value_i.sign;
    side_d.k = 10'(FP32_BIAS) - 10'(value_i.exponent);
    r0_d = RCP_TABLE[value_i.mantissa[22-:7]];
  end

  always_ff @(posedge clk_i) begin
    m_q <= {1'b1, value_i.mantissa};
    r0_q[0] <= r0_d;
  end

  // Stage 2: D = 2^32 - M R0, of which only the low DW bits are not constant
  logic signed [DW-1:0] d_d, d_q[2];

  assign d_d = DW'(-(33'(m_q) * 33'(r0_q[0])));

  // Stage 3: Q2 = (D >> 10)^2, below 2^29 and so formed at that width. Only Q2 >> 14 is used.
  logic signed [DW-11:0] ds;
  logic [Q2W-1:0] q2_d;
  logic [Q2W-15:0] q2_q;

  assign ds   = d_q[0][DW-1:10];
  assign q2_d = Q2W'(ds * ds);

  // Stage 4: Q3 = (Q2 >> 18) (D >> 16) and S - 2^30 = (D >> 2) + (Q2 >> 14) + (Q3 >> 12)
  logic signed [Q2W-18:0] q2_high;
  logic signed [DW-17:0] d_high;
  logic signed [Q2W-18+DW-16:0] q3;
  logic signed [DeltaW-1:0] delta_d, delta_q;

  assign q2_high = {1'b0, q2_q[Q2W-15:4]};
  assign d_high = d_q[1][DW-1:16];
  assign q3 = q2_high * d_high;
  assign delta_d = DeltaW'(d_q[1] >>> 2) + DeltaW'({1'b0, q2_q}) + DeltaW'(q3 >>> 12);

  // Digits of R0 for stage 5, from the bit pairs of {R0, 0}
  digit_t [Digits-1:0] digit_d, digit_q;

  always_comb begin
    logic [2*Digits:0] padded;
    padded = (2 * Digits + 1)'({r0_q[2], 1'b0});
    for (int index = 0; index < Digits; index++) begin
      logic [2:0] bits;
      bits = padded[2*index+:3];
      digit_d[index].negative = bits[2];
      digit_d[index].one = bits[1] ^ bits[0];
      digit_d[index].two = (bits == 3'b011) || (bits == 3'b100);
    end
  end

  // Stage 5: Y = R0 S = R0 2^30 + R0 (S - 2^30), with one row of +-delta or +-2 delta for each
  // digit. A negative row is inverted here and takes its 1 in the low word.
  y_t y_d, y_q;
  y_t delta_wide, low_word;
  y_t [Digits-1:0] row;

  always_comb begin
    delta_wide = y_t'(delta_q);
    low_word   = y_t'(r0_q[3]) << 30;
    for (int index = 0; index < Digits; index++) begin
      y_t magnitude;
      magnitude = '0;
      if (digit_q[index].one) begin
        magnitude = delta_wide;
      end else if (digit_q[index].two) begin
        magnitude = delta_wide << 1;
      end
      row[index] = (digit_q[index].negative ? ~magnitude : magnitude) << (2 * index);
      low_word[2*index] = digit_q[index].negative;
    end
    y_d = low_word;
    for (int index = 0; index < Digits; index++) begin
      y_d = y_d + row[index];
    end
  end

  // Stage 6: round
  fp32_t result_d, result_q;

  fn_vec_round #(
      .YF(YF)
  ) u_round (
      .y_i(y_q),
      .k_i(side_q[RcpLatency-2].k),
      .sign_i(side_q[RcpLatency-2].sign),
      .special_i(side_q[RcpLatency-2].special),
      .special_value_i(side_q[RcpLatency-2].special_value),
      .result_o(result_d)
  );

  always_ff @(posedge clk_i) begin
    d_q[0] <= d_d;
    d_q[1] <= d_q[0];
    r0_q[1] <= r0_q[0];
    r0_q[2] <= r0_q[1];
    r0_q[3] <= r0_q[2];
    digit_q <= digit_d;
    q2_q <= (Q2W - 14)'(q2_d >> 14);
    delta_q <= delta_d;
    y_q <= y_d;
    result_q <= result_d;
    side_q <= {side_q[RcpLatency-3:0], side_d};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RcpLatency-2:0], valid_i};
    end
  end

  assign valid_o  = valid_q[RcpLatency-1];
  assign result_o = result_q;

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(result_known_a, valid_o ? result_o : '0)

endmodule
