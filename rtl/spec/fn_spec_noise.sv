// Gumbel noise G = -ln(-ln u) of one lane, from a 32-bit generator word to FP32, in thirteen
// stages. Both halves of the word become the odd integer m, and a first segment evaluation of
// ln(1 + f) gives L = -ln(m 2^-33). A word below one half then takes the log of L in a second
// evaluation, and a word above it subtracts H(t) = ln(-ln(1 - t) / t) from L instead, which keeps
// the accuracy where u nears one. G is fixed point at 2^-30 until the last stage rounds it.

`include "fn_assert.svh"

module fn_spec_noise
  import fn_spec_pkg::*;
  import fn_spec_noise_table_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  draw_t word_i,
    output logic  valid_o,
    output draw_t noise_o
);

  localparam int unsigned FractionW = 31;
  localparam int unsigned OffsetW = 23;
  localparam int unsigned IndexW = 8;
  localparam int unsigned RowW = 9;
  localparam int unsigned LeadW = 6;
  localparam int unsigned CoarseW = 14;
  localparam int unsigned FineW = 19;
  localparam int unsigned SlopeW = 21;
  localparam int unsigned ProductW = 38;
  localparam int unsigned LogW = 36;
  localparam int unsigned NoiseW = 37;
  localparam int unsigned ScaleW = 4;
  localparam logic [29:0] Ln2 = 30'd744261118;
  localparam int unsigned ExponentOffset = 97;

  typedef logic [FractionW-1:0] fraction_t;
  typedef logic signed [OffsetW-1:0] offset_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [LeadW-1:0] lead_t;
  typedef logic signed [SlopeW-1:0] slope_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic [LogW-1:0] log_t;
  typedef logic signed [NoiseW-1:0] noise_t;
  typedef logic signed [ScaleW-1:0] scale_t;

  function automatic logic [4:0] lead_one_word(draw_t value);
    logic [4:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) index = 5'(bit_index);
    end
    return index;
  endfunction

  function automatic lead_t lead_one(log_t value);
    lead_t index;
    index = '0;
    for (int bit_index = 0; bit_index < LogW; bit_index++) begin
      if (value[bit_index]) index = lead_t'(bit_index);
    end
    return index;
  endfunction

  // Segment evaluation, split over three stages
  function automatic offset_t middle_offset(fraction_t fraction);
    return {~fraction[OffsetW-1], fraction[OffsetW-2:0]};
  endfunction

  function automatic slope_t slope(logic [NoiseC1W-1:0] c1, logic signed [NoiseC2W-1:0] c2,
                                   offset_t offset);
    logic signed [CoarseW-1:0] coarse;
    logic signed [NoiseC2W+CoarseW-1:0] curve;
    coarse = CoarseW'(offset >>> 9);
    curve  = c2 * coarse;
    return slope_t'($signed({1'b0, c1})) + slope_t'(curve >>> 14);
  endfunction

  // The slope is positive and below 2^20, so its bits 19 to 2 are t1 >> 2
  function automatic product_t slope_product(logic [17:0] slope_high, offset_t offset);
    logic signed [FineW-1:0] fine;
    logic signed [18:0] scaled_slope;
    fine = FineW'(offset >>> 4);
    scaled_slope = $signed({1'b0, slope_high});
    return product_t'(scaled_slope) * product_t'(fine);
  endfunction

  function automatic noise_t segment_sum(logic [NoiseC0W-1:0] c0, product_t product);
    return noise_t'($signed({1'b0, c0})) + noise_t'(product >>> 15);
  endfunction

  // Valid chain, for the output and the checks
  logic [NoiseStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NoiseStages-2:0], valid_i};
    end
  end

  // Stage 1: m and its normalization
  logic high_1;
  draw_t m_1;
  logic [4:0] lead_1;
  fraction_t fraction_1;
  draw_t m;
  logic [4:0] m_lead;

  assign m = {(word_i[31] ? ~word_i[30:0] : word_i[30:0]), 1'b1};
  assign m_lead = lead_one_word(m);

  always_ff @(posedge clk_i) begin
    high_1 <= word_i[31];
    m_1 <= m;
    lead_1 <= m_lead;
    fraction_1 <= FractionW'(m << (5'd31 - m_lead));
  end

  // Stage 2: first table read
  logic high_2;
  draw_t m_2;
  logic [4:0] lead_2;
  noise_coef_t coef_2;
  offset_t offset_2;

  always_ff @(posedge clk_i) begin
    high_2 <= high_1;
    m_2 <= m_1;
    lead_2 <= lead_1;
    coef_2 <= NoiseTable[row_t'(fraction_1[FractionW-1-:IndexW])];
    offset_2 <= middle_offset(fraction_1);
  end

  // Stage 3: slope
  logic high_3;
  draw_t m_3;
  logic [4:0] lead_3;
  logic [NoiseC0W-1:0] c0_3;
  slope_t slope_3;
  offset_t offset_3;

  always_ff @(posedge clk_i) begin
    high_3 <= high_2;
    m_3 <= m_2;
    lead_3 <= lead_2;
    c0_3 <= coef_2.c0;
    slope_3 <= slope(coef_2.c1, coef_2.c2, offset_2);
    offset_3 <= offset_2;
  end

  // Stage 4: slope times offset, and the octave term of L
  logic [5:0] octaves;
  logic high_4;
  draw_t m_4;
  logic [NoiseC0W-1:0] c0_4;
  product_t product_4;
  log_t octave_4;

  assign octaves = 6'd33 - 6'(lead_3);

  always_ff @(posedge clk_i) begin
    high_4 <= high_3;
    m_4 <= m_3;
    c0_4 <= c0_3;
    product_4 <= slope_product(slope_3[19:2], offset_3);
    octave_4 <= log_t'(octaves) * log_t'(Ln2);
  end

  // Stage 5: L = -ln(m 2^-33)
  logic  high_5;
  draw_t m_5;
  log_t  log_5;

  always_ff @(posedge clk_i) begin
    high_5 <= high_4;
    m_5 <= m_4;
    log_5 <= log_t'(noise_t'($signed({1'b0, octave_4})) - segment_sum(c0_4, product_4));
  end

  // Stage 6: the second argument, ln of L below one half and H(t) above it
  logic high_6;
  log_t log_6;
  scale_t scale_6;
  row_t row_6;
  offset_t offset_6;
  lead_t log_lead;
  fraction_t log_fraction;

  // The leading one of L moves to bit 35, and the 31 bits below it are the fraction
  assign log_lead = lead_one(log_5);
  assign log_fraction = FractionW'(log_t'(log_5 << (lead_t'(LogW - 1) - log_lead)) >> 4);

  always_ff @(posedge clk_i) begin
    high_6  <= high_5;
    log_6   <= log_5;
    scale_6 <= scale_t'(int'(log_lead) - 30);
    if (high_5) begin
      row_6 <= {2'b10, m_5[31:25]};
      offset_6 <= OffsetW'($signed({~m_5[24], m_5[23:0]}) >>> 2);
    end else begin
      row_6 <= {1'b0, log_fraction[FractionW-1-:IndexW]};
      offset_6 <= middle_offset(log_fraction);
    end
  end

  // Stage 7: second table read
  logic high_7;
  log_t log_7;
  scale_t scale_7;
  noise_coef_t coef_7;
  offset_t offset_7;

  always_ff @(posedge clk_i) begin
    high_7 <= high_6;
    log_7 <= log_6;
    scale_7 <= scale_6;
    coef_7 <= NoiseTable[row_6];
    offset_7 <= offset_6;
  end

  // Stage 8: slope
  logic high_8;
  log_t log_8;
  scale_t scale_8;
  logic [NoiseC0W-1:0] c0_8;
  slope_t slope_8;
  offset_t offset_8;

  always_ff @(posedge clk_i) begin
    high_8 <= high_7;
    log_8 <= log_7;
    scale_8 <= scale_7;
    c0_8 <= coef_7.c0;
    slope_8 <= slope(coef_7.c1, coef_7.c2, offset_7);
    offset_8 <= offset_7;
  end

  // Stage 9: slope times offset, and the base that the segment is taken from
  noise_t base_9;
  logic [NoiseC0W-1:0] c0_9;
  product_t product_9;

  always_ff @(posedge clk_i) begin
    c0_9 <= c0_8;
    product_9 <= slope_product(slope_8[19:2], offset_8);
    if (high_8) begin
      base_9 <= noise_t'($signed({1'b0, log_8}));
    end else begin
      base_9 <= -(noise_t'(scale_8) * noise_t'($signed({1'b0, Ln2})));
    end
  end

  // Stage 10: G at 2^-30
  noise_t noise_10;

  always_ff @(posedge clk_i) begin
    noise_10 <= base_9 - segment_sum(c0_9, product_9);
  end

  // Stage 11: magnitude
  logic sign_11;
  log_t magnitude_11;

  always_ff @(posedge clk_i) begin
    sign_11 <= noise_10[NoiseW-1];
    magnitude_11 <= log_t'(noise_10[NoiseW-1] ? -noise_10 : noise_10);
  end

  // Stage 12: normalization
  logic  sign_12;
  logic  zero_12;
  lead_t lead_12;
  log_t  normalized_12;
  lead_t magnitude_lead;

  assign magnitude_lead = lead_one(magnitude_11);

  always_ff @(posedge clk_i) begin
    sign_12 <= sign_11;
    zero_12 <= magnitude_11 == '0;
    lead_12 <= magnitude_lead;
    normalized_12 <= magnitude_11 << (lead_t'(LogW - 1) - magnitude_lead);
  end

  // Stage 13: round to nearest even and pack
  draw_t noise_13;
  logic [22:0] mantissa, rounded;
  logic guard, sticky, carry;

  assign mantissa = normalized_12[LogW-2-:23];
  assign guard = normalized_12[LogW-25];
  assign sticky = |normalized_12[LogW-26:0];
  assign {carry, rounded} = {1'b0, mantissa} + 24'(guard && (sticky || mantissa[0]));

  always_ff @(posedge clk_i) begin
    if (zero_12) begin
      noise_13 <= '0;
    end else begin
      noise_13 <= {sign_12, 8'(lead_12) + 8'(ExponentOffset) + 8'(carry), rounded};
    end
  end

  assign valid_o = valid_q[NoiseStages-1];
  assign noise_o = noise_13;

  // Checks
  `FN_ASSERT(word_known_a, valid_i |-> !$isunknown(word_i))
  `FN_ASSERT(first_slope_positive_a, valid_q[2] |-> slope_3 > 0 && slope_3 < (1 <<< 20))
  `FN_ASSERT(log_range_a, valid_q[4] |-> log_5 >= (log_t'(1) << 29) && log_5 < (log_t'(1) << 35))
  `FN_ASSERT(second_slope_positive_a, valid_q[7] |-> slope_8 > 0 && slope_8 < (1 <<< 20))
  `FN_ASSERT(noise_range_a,
             valid_q[9] |-> noise_10 < (noise_t'(1) <<< 35) && noise_10 > -(noise_t'(1) <<< 32))
  `FN_ASSERT(noise_known_a, valid_o |-> !$isunknown(noise_o))

endmodule
