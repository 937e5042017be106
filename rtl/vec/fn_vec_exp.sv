// Exponential of one FP32 value per cycle in fixed point, the exp of "Table functions" in the
// vector numerics. The exact product M x INV_LN2, shifted by the exponent, gives n and the
// remainder U, and U feeds a cubic whose terms take one stage each before they are summed.
// Y = EXP[n mod 64] (1 + P) is rounded once, and NaN and inputs beyond EXP_HIGH bypass the
// datapath through a code.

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

  localparam int unsigned SigW = FP32_SIGNIFICAND_WIDTH;
  localparam int unsigned SplitW = 18;  // INV_LN2 is multiplied in two halves
  localparam int unsigned HalfW = SigW + SplitW;
  localparam int unsigned ProductW = SigW + 36;
  localparam int unsigned AW = 38;  // |x| 64 / ln 2 < 8218.5, 24 fraction bits
  localparam int unsigned NW = 15;  // |n| <= 8218
  localparam int unsigned UW = 24;  // -2^23 <= U < 2^23
  localparam int unsigned T1W = 25;  // (U C1) >> 26
  localparam int unsigned PW = 25;  // |P| < 2^22
  localparam int unsigned TW = EXP_WIDTH;  // table entries, 30 fraction bits
  localparam int unsigned YF = 30;
  localparam int unsigned IndexW = $clog2(EXP_ENTRIES);
  localparam int unsigned UsW = UW - 8;  // U >> 8
  localparam int unsigned UcW = UW - 14;  // U >> 14
  localparam int unsigned UcC3W = UcW + 5;  // (U >> 14) C3
  localparam int unsigned C1W = 25;
  localparam int unsigned C1ProductW = UW + 26;
  localparam int unsigned TjW = TW - 9;  // Tj >> 9
  localparam int unsigned SumW = YF + 21;

  typedef enum logic [1:0] {
    SpecialNone     = 2'd0,
    SpecialNan      = 2'd1,
    SpecialInfinity = 2'd2,
    SpecialZero     = 2'd3
  } special_e;

  typedef logic [C1ProductW-1:0] c1_row_t;
  typedef logic [SumW-1:0] y_row_t;

  // Rows of U C1, one for each set bit of C1
  function automatic int unsigned c1_rows();
    int unsigned rows;
    rows = 0;
    for (int unsigned position = 0; position < C1W; position++) begin
      rows += int'(EXP_C1[position]);
    end
    return rows;
  endfunction

  function automatic int unsigned c1_row_shift(int unsigned row);
    int unsigned seen, found;
    seen  = 0;
    found = 0;
    for (int unsigned position = 0; position < C1W; position++) begin
      if (EXP_C1[position]) begin
        if (seen == row) begin
          found = position;
        end
        seen++;
      end
    end
    return found;
  endfunction

  // Rows left after each level of a carry-save tree: every full group of three becomes two
  function automatic int unsigned tree_rows(int unsigned rows, int unsigned level);
    int unsigned left;
    left = rows;
    for (int unsigned step = 0; step < level; step++) begin
      left = 2 * (left / 3) + left % 3;
    end
    return left;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (tree_rows(
        rows, levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned C1Rows = c1_rows();
  localparam int unsigned C1Levels = tree_levels(C1Rows);
  localparam int unsigned TpRows = PW + 2;
  localparam int unsigned TpLevels = tree_levels(TpRows);

  logic [ExpLatency-1:0] valid_q;
  special_e special_d;
  special_e [ExpLatency-2:0] special_q;

  always_comb begin
    special_d = SpecialNone;
    if (fp32_is_nan(value_i)) begin
      special_d = SpecialNan;
    end else if (value_i[30:0] >= ExpLimit[30:0]) begin
      special_d = value_i.sign ? SpecialZero : SpecialInfinity;
    end
  end

  // Stage 1: input
  logic sign_q[4];
  fp32_exponent_t exponent_q[3];
  logic [SigW-1:0] m_q;

  // Stage 2: the two halves of M x INV_LN2
  logic [HalfW-1:0] high_d, high_q, low_d, low_q;

  assign high_d = HalfW'(m_q) * HalfW'(EXP_INV_LN2[35:SplitW]);
  assign low_d  = HalfW'(m_q) * HalfW'(EXP_INV_LN2[SplitW-1:0]);

  // Stage 3: the whole product, of which the shift below drops at least 22 bits
  logic [ ProductW-1:0] product_d;
  logic [ProductW-23:0] product_q;

  assign product_d = (ProductW'(high_q) << SplitW) + ProductW'(low_q);

  // Stage 4: A = product >> (28 - E) = product >> (155 - f), at least 22 because |x| < 89.
  // Shifts of 60 and more leave nothing.
  logic [7:0] shift;
  logic [AW-1:0] a_d, a_q;

  assign shift = 8'(155) - exponent_q[2];

  always_comb begin
    if (shift >= 8'(ProductW)) begin
      a_d = '0;
    end else begin
      a_d = AW'(product_q >> (shift - 8'(22)));
    end
  end

  // Stage 5: T = +-A, V = T + 2^23, n = V >> 24 and U = (V mod 2^24) - 2^23
  logic signed [AW:0] v;
  logic signed [NW-1:0] n_d, n_q;
  logic signed [UW-1:0] u_d, u_q;

  assign v   = sign_q[3] ? ((AW + 1)'(1 << 23) - (AW + 1)'(a_q)) : ((AW + 1)'(1 << 23) + (AW + 1)'(a_q));
  assign n_d = NW'(v >>> 24);
  assign u_d = {~v[23], v[22:0]};

  // Stage 6: U C1 as a sum and a carry word, the squares of U >> 8 and U >> 14, and
  // (U >> 14) C3. The rows of U C1 are only compressed here, and the carries are left to the
  // add of stage 7, which keeps the long carry chain out of this stage.
  c1_row_t [C1Levels:0][C1Rows-1:0] c1_tree;
  c1_row_t c1_sum_q, c1_carry_q;
  logic signed [UsW-1:0] us;
  logic signed [UcW-1:0] uc;
  logic [2*UsW-1:0] us2_d, us2_q;
  logic [2*UcW-1:0] uc2_d, uc2_q;
  logic signed [2*UsW-1:0] us_square;
  logic signed [2*UcW-1:0] uc_square;
  logic signed [UcC3W-1:0] uc_c3_d, uc_c3_q;
  logic signed [9:0] k_q[5];

  for (genvar row = 0; row < C1Rows; row++) begin : g_c1_row
    assign c1_tree[0][row] = {{(C1ProductW - UW) {u_q[UW-1]}}, u_q} << c1_row_shift(row);
  end

  for (genvar level = 0; level < C1Levels; level++) begin : g_c1_level
    localparam int unsigned Count = tree_rows(C1Rows, level);
    localparam int unsigned Groups = Count / 3;
    localparam int unsigned Next = tree_rows(C1Rows, level + 1);

    for (genvar group = 0; group < Groups; group++) begin : g_group
      c1_row_t x, y, z;
      assign x = c1_tree[level][3*group];
      assign y = c1_tree[level][3*group+1];
      assign z = c1_tree[level][3*group+2];
      assign c1_tree[level+1][2*group] = x ^ y ^ z;
      assign c1_tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar row = 3 * Groups; row < Count; row++) begin : g_pass
      assign c1_tree[level+1][row-Groups] = c1_tree[level][row];
    end
    for (genvar row = Next; row < C1Rows; row++) begin : g_unused
      assign c1_tree[level+1][row] = '0;
    end
  end

  assign us = u_q[UW-1:8];
  assign uc = u_q[UW-1:14];
  assign us_square = us * us;
  assign uc_square = uc * uc;
  assign us2_d = us_square;
  assign uc2_d = uc_square;
  assign uc_c3_d = uc * signed'({1'b0, EXP_C3});

  // Stage 7: the three terms of P, (U C1) >> 26, (us^2 C2) >> 31 and (uc^2 uc C3) >> 28
  logic signed [UW+25:0] u_c1;
  logic signed [T1W-1:0] t1_d, t1_q;
  logic [2*UsW+13:0] us2_c2;
  logic signed [3*UcW+5:0] uc3_c3;
  logic [PW-1:0] c2_term_d, c2_term_q;
  logic signed [PW-1:0] c3_term_d, c3_term_q;

  assign u_c1 = signed'(c1_sum_q + c1_carry_q);
  assign t1_d = T1W'(u_c1 >>> 26);
  assign us2_c2 = us2_q * EXP_C2;
  assign uc3_c3 = signed'({1'b0, uc2_q}) * uc_c3_q;
  assign c2_term_d = PW'(us2_c2 >> 31);
  assign c3_term_d = PW'(uc3_c3 >>> 28);

  // Stage 8: P = t1 + c2 + c3, and the table entry
  logic signed [PW-1:0] p_d, p_q;
  logic [IndexW-1:0] index_q[2];
  logic [TW-1:0] tj_q;

  assign p_d = PW'(t1_q) + c2_term_q + c3_term_q;

  // Stage 9: Tj 2^20 + (Tj >> 9) P as a sum and a carry word, from a carry-save tree over one
  // row of Tj >> 9 for each bit of P and a row of Tj. The sign bit of P weighs -2^24, so its row
  // holds the complement of Tj >> 9 and the row after it the +1 of the negation.
  logic [TjW-1:0] tj_top;
  y_row_t [TpLevels:0][TpRows-1:0] tp_tree;
  y_row_t tp_sum_q, tp_carry_q;

  assign tj_top = tj_q[TW-1:9];

  for (genvar row = 0; row < PW - 1; row++) begin : g_tp_row
    assign tp_tree[0][row] = p_q[row] ? y_row_t'(tj_top) << row : '0;
  end
  assign tp_tree[0][PW-1] = p_q[PW-1] ? ~y_row_t'(tj_top) << (PW - 1) : '0;
  assign tp_tree[0][PW]   = y_row_t'(p_q[PW-1]) << (PW - 1);
  assign tp_tree[0][PW+1] = y_row_t'(tj_q) << 20;

  for (genvar level = 0; level < TpLevels; level++) begin : g_tp_level
    localparam int unsigned Count = tree_rows(TpRows, level);
    localparam int unsigned Groups = Count / 3;
    localparam int unsigned Next = tree_rows(TpRows, level + 1);

    for (genvar group = 0; group < Groups; group++) begin : g_group
      y_row_t x, y, z;
      assign x = tp_tree[level][3*group];
      assign y = tp_tree[level][3*group+1];
      assign z = tp_tree[level][3*group+2];
      assign tp_tree[level+1][2*group] = x ^ y ^ z;
      assign tp_tree[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar row = 3 * Groups; row < Count; row++) begin : g_pass
      assign tp_tree[level+1][row-Groups] = tp_tree[level][row];
    end
    for (genvar row = Next; row < TpRows; row++) begin : g_unused
      assign tp_tree[level+1][row] = '0;
    end
  end

  // Stage 10: Y = (sum + carry) >> 20. The words are added at full width, since their low bits
  // carry into Y.
  y_row_t y_sum;
  logic [YF:0] y_d, y_q;

  assign y_sum = tp_sum_q + tp_carry_q;
  assign y_d   = (YF + 1)'(y_sum >> 20);

  // Stage 11: round
  fp32_t special_value, result_d, result_q;

  always_comb begin
    case (special_q[ExpLatency-2])
      SpecialNan: special_value = FP32_CANONICAL_NAN;
      SpecialInfinity: special_value = FpPosInf;
      default: special_value = FpPosZero;
    endcase
  end

  fn_vec_round #(
      .YF(YF)
  ) u_round (
      .y_i(y_q),
      .k_i(k_q[4]),
      .sign_i(1'b0),
      .special_i(special_q[ExpLatency-2] != SpecialNone),
      .special_value_i(special_value),
      .result_o(result_d)
  );

  always_ff @(posedge clk_i) begin
    sign_q[0] <= value_i.sign;
    exponent_q[0] <= value_i.exponent;
    m_q <= fp32_significand(value_i);
    for (int stage = 1; stage < 4; stage++) begin
      sign_q[stage] <= sign_q[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      exponent_q[stage] <= exponent_q[stage-1];
    end
    high_q <= high_d;
    low_q <= low_d;
    product_q <= (ProductW - 22)'(product_d >> 22);
    a_q <= a_d;
    n_q <= n_d;
    u_q <= u_d;
    c1_sum_q <= c1_tree[C1Levels][0];
    c1_carry_q <= c1_tree[C1Levels][1];
    t1_q <= t1_d;
    us2_q <= us2_d;
    uc2_q <= uc2_d;
    uc_c3_q <= uc_c3_d;
    c2_term_q <= c2_term_d;
    c3_term_q <= c3_term_d;
    p_q <= p_d;
    index_q[0] <= n_q[IndexW-1:0];
    index_q[1] <= index_q[0];
    tj_q <= EXP_TABLE[index_q[1]];
    k_q[0] <= 10'(n_q >>> 6);
    for (int stage = 1; stage < 5; stage++) begin
      k_q[stage] <= k_q[stage-1];
    end
    tp_sum_q <= tp_tree[TpLevels][0];
    tp_carry_q <= tp_tree[TpLevels][1];
    y_q <= y_d;
    result_q <= result_d;
    special_q <= {special_q[ExpLatency-3:0], special_d};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ExpLatency-2:0], valid_i};
    end
  end

  assign valid_o  = valid_q[ExpLatency-1];
  assign result_o = result_q;

  `FN_ASSERT_KNOWN(valid_known_a, valid_i)
  `FN_ASSERT_KNOWN(result_known_a, valid_o ? result_o : '0)

endmodule
