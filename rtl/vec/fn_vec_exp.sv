// Exponential of one FP32 lane with a fixed latency of ExpLatency cycles.
// We reduce x to n ln2/64 + r with a shifter add and a two-part ln2/64, evaluate a cubic in r,
// multiply by the table entry 2^((n mod 64)/64) and scale by 2^floor(n/64). Inputs that
// overflow, underflow or are NaN bypass the datapath through a flag.

`include "fn_assert.svh"

module fn_vec_exp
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
  localparam int unsigned IndexW = $clog2(EXP_ENTRIES);

  typedef enum logic [1:0] {
    SpecialNone     = 2'd0,
    SpecialNan      = 2'd1,
    SpecialInfinity = 2'd2,
    SpecialZero     = 2'd3
  } special_e;

  // Input register and specials
  logic  valid_q;
  fp32_t x_q;
  special_e special_d, special_q;

  always_comb begin
    special_d = SpecialNone;
    if (fp32_is_nan(value_i)) begin
      special_d = SpecialNan;
    end else if (value_i[30:0] >= ExpLimit[30:0]) begin
      special_d = value_i.sign ? SpecialZero : SpecialInfinity;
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
    x_q <= value_i;
    special_q <= special_d;
  end

  // Range reduction
  logic t_valid, a_valid, nf_valid, h_valid, r1_valid, r_valid;
  fp32_t t, a, nf, h, l, l_delayed, x_delayed, r1, r;

  fn_fp32_mul u_t (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q),
      .a_i(x_q),
      .b_i(ExpInvLn2),
      .valid_o(t_valid),
      .result_o(t)
  );

  fn_fp32_add u_a (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(t_valid),
      .a_i(t),
      .b_i(ExpShifter),
      .subtract_i(1'b0),
      .valid_o(a_valid),
      .result_o(a)
  );

  fn_fp32_add u_nf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(a_valid),
      .a_i(a),
      .b_i(ExpShifter),
      .subtract_i(1'b1),
      .valid_o(nf_valid),
      .result_o(nf)
  );

  fn_fp32_mul u_h (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(nf_valid),
      .a_i(nf),
      .b_i(ExpLn2High),
      .valid_o(h_valid),
      .result_o(h)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  fn_fp32_mul u_l (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(nf_valid),
      .a_i(nf),
      .b_i(ExpLn2Low),
      .valid_o(),
      .result_o(l)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(2 * M + 2 * A)
  ) u_x_delay (
      .clk_i (clk_i),
      .data_i(x_q),
      .data_o(x_delayed)
  );

  fn_fp32_add u_r1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(h_valid),
      .a_i(x_delayed),
      .b_i(h),
      .subtract_i(1'b1),
      .valid_o(r1_valid),
      .result_o(r1)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(A)
  ) u_l_delay (
      .clk_i (clk_i),
      .data_i(l),
      .data_o(l_delayed)
  );

  fn_fp32_add u_r (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(r1_valid),
      .a_i(r1),
      .b_i(l_delayed),
      .subtract_i(1'b1),
      .valid_o(r_valid),
      .result_o(r)
  );

  // Cubic in r
  logic q1_valid, q2_valid, q3_valid, q4_valid, q5_valid;
  fp32_t q1, q2, q3, q4, q5, r_first, r_second;

  fn_fp32_mul u_q1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(r_valid),
      .a_i(r),
      .b_i(ExpSixth),
      .valid_o(q1_valid),
      .result_o(q1)
  );

  fn_fp32_add u_q2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q1_valid),
      .a_i(q1),
      .b_i(FpHalf),
      .subtract_i(1'b0),
      .valid_o(q2_valid),
      .result_o(q2)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M + A)
  ) u_r_first (
      .clk_i (clk_i),
      .data_i(r),
      .data_o(r_first)
  );

  fn_fp32_mul u_q3 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q2_valid),
      .a_i(q2),
      .b_i(r_first),
      .valid_o(q3_valid),
      .result_o(q3)
  );

  fn_fp32_add u_q4 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q3_valid),
      .a_i(q3),
      .b_i(FpOne),
      .subtract_i(1'b0),
      .valid_o(q4_valid),
      .result_o(q4)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M + A)
  ) u_r_second (
      .clk_i (clk_i),
      .data_i(r_first),
      .data_o(r_second)
  );

  fn_fp32_mul u_q5 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q4_valid),
      .a_i(q4),
      .b_i(r_second),
      .valid_o(q5_valid),
      .result_o(q5)
  );

  // Table entry and reconstruction
  logic signed [15:0] n, n_table, n_scale;
  logic [IndexW-1:0] table_index;
  fp32_t entry, entry_delayed, y1, y2;
  logic y1_valid, y2_valid;

  // The shifter leaves 2^22 + n in the mantissa, and 2^22 vanishes modulo 2^16
  assign n = signed'(a.mantissa[15:0]);

  // The table entry is registered so the ROM does not share a stage with the multiplier
  logic signed [15:0] n_early;
  fp32_t entry_q;

  fn_vec_delay #(
      .WIDTH(16),
      .DEPTH(4 * M + 5 * A - 1)
  ) u_n_table (
      .clk_i (clk_i),
      .data_i(n),
      .data_o(n_early)
  );

  assign table_index = IndexW'(n_early);

  always_ff @(posedge clk_i) begin
    entry_q <= EXP_TABLE[table_index];
    n_table <= n_early;
  end

  assign entry = entry_q;

  fn_fp32_mul u_y1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(q5_valid),
      .a_i(entry),
      .b_i(q5),
      .valid_o(y1_valid),
      .result_o(y1)
  );

  fn_vec_delay #(
      .WIDTH(32),
      .DEPTH(M)
  ) u_entry_delay (
      .clk_i (clk_i),
      .data_i(entry),
      .data_o(entry_delayed)
  );

  fn_fp32_add u_y2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(y1_valid),
      .a_i(entry_delayed),
      .b_i(y1),
      .subtract_i(1'b0),
      .valid_o(y2_valid),
      .result_o(y2)
  );

  fn_vec_delay #(
      .WIDTH(16),
      .DEPTH(M + A)
  ) u_n_scale (
      .clk_i (clk_i),
      .data_i(n_table),
      .data_o(n_scale)
  );

  logic [1:0] special_end_bits;
  special_e special_end;

  fn_vec_delay #(
      .WIDTH(2),
      .DEPTH(6 * M + 7 * A)
  ) u_special_delay (
      .clk_i (clk_i),
      .data_i(special_q),
      .data_o(special_end_bits)
  );

  assign special_end = special_e'(special_end_bits);

  // Scale by 2^floor(n/64)
  logic valid_out_q;
  fp32_t result_d, result_q;

  always_comb begin
    case (special_end)
      SpecialNan: result_d = FP32_CANONICAL_NAN;
      SpecialInfinity: result_d = FpPosInf;
      SpecialZero: result_d = FpPosZero;
      default: result_d = scale_pow2(y2, 10'(n_scale >>> IndexW));
    endcase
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
