// Keys of the stochastic race, one beat per cycle for both contexts and never stalled. The lanes
// sample entries q0 to q0 + 7, lane i the entry q0 + offset i, so the five Threefry counters
// (channel, q0 / 2 + b) cover every lane, and a lane takes its word by offset i plus the parity of
// q0. Lanes of one position share their word. The noise lanes turn the words into FP32 Gumbel
// noise while the logits wait, and then each key is logit * (1/T) + G. A beat carries its
// context, epoch and channel along and holds no other state, so the argmax drops an old epoch at
// the far end as it does for greedy beats.

`include "fn_assert.svh"

module fn_spec_race
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_regs_pkg::*;
  import fn_spec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sample_cfg_t sample_i,

    input logic                                          beat_valid_i,
    input argmax_upd_t                                   beat_i,
    input pos_t                                          entry_i,
    input logic        [TokenLanes-1:0]                  lanes_i,
    input logic        [TokenLanes-1:0][LaneOffsetW-1:0] offsets_i,

    output logic                     key_valid_o,
    output argmax_upd_t              key_o,
    output logic        [NumCtx-1:0] busy_o
);

  localparam draw_t KeyParity = 32'h1BD1_1BDA;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    size_t channel;
    logic [TokenLanes-1:0] lanes;
  } meta_t;

  typedef logic [TokenLanes-1:0][31:0] lanes_t;
  typedef logic [TokenLanes-1:0][LaneOffsetW:0] selects_t;

  // Key schedule, static during a run
  threefry_key_t key_d, key_q;
  fp32_t inv_temp_q;

  always_comb begin
    key_d.words[0] = sample_i.seed[31:0];
    key_d.words[1] = sample_i.seed[63:32];
    key_d.words[2] = KeyParity ^ sample_i.seed[31:0] ^ sample_i.seed[63:32];
    for (int injection = 1; injection <= ThreefryInjections; injection++) begin
      key_d.tweak[injection] = key_d.words[(injection+1)%3] + draw_t'(injection);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      inv_temp_q <= '0;
    end else begin
      key_q <= key_d;
      inv_temp_q <= sample_i.inv_temp;
    end
  end

  // Beat tracking: stage s of the race is entry s - 1 of these chains
  logic [RaceLatency-1:0] valid_q;
  meta_t meta_q[RaceLatency];
  meta_t meta_in;

  assign meta_in = '{
          ctx: beat_i.ctx,
          epoch: beat_i.epoch,
          channel: beat_i.channel,
          lanes: lanes_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RaceLatency-2:0], beat_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= meta_in;
    for (int stage = 1; stage < RaceLatency; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // Counters, and the word of each lane counted in halves from x0 of the first counter
  draw_pair_t [RaceEvals-1:0] counter_q;
  selects_t select_q[ThreefryStages+1];

  always_ff @(posedge clk_i) begin
    for (int eval = 0; eval < RaceEvals; eval++) begin
      counter_q[eval].x0 <= draw_t'(beat_i.channel);
      counter_q[eval].x1 <= {1'b0, entry_i[PosW-1:1] + (PosW - 1)'(eval)};
    end
    for (int lane = 0; lane < TokenLanes; lane++) begin
      select_q[0][lane] <= {1'b0, offsets_i[lane]} + (LaneOffsetW + 1)'(entry_i[0]);
    end
    for (int stage = 1; stage <= ThreefryStages; stage++) begin
      select_q[stage] <= select_q[stage-1];
    end
  end

  // Generator
  draw_pair_t [RaceEvals-1:0] pairs;

  for (genvar eval = 0; eval < RaceEvals; eval++) begin : g_eval
    fn_spec_threefry u_threefry (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_q[RaceCountStages-1]),
        .counter_i(counter_q[eval]),
        .key_i    (key_q),
        .result_o (pairs[eval])
    );
  end

  // Words of the lanes
  localparam int unsigned WordStage = RaceCountStages + ThreefryStages - 1;

  draw_t [TokenLanes-1:0] words;
  selects_t word_select;

  assign word_select = select_q[ThreefryStages];

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      words[lane] = word_select[lane][0] ? pairs[word_select[lane][LaneOffsetW:1]].x1
          : pairs[word_select[lane][LaneOffsetW:1]].x0;
    end
  end

  // Logits wait for the noise, then the scale by 1/T
  lanes_t logits_q[RaceLogitDelay];

  always_ff @(posedge clk_i) begin
    logits_q[0] <= beat_i.logits;
    for (int stage = 1; stage < RaceLogitDelay; stage++) begin
      logits_q[stage] <= logits_q[stage-1];
    end
  end

  // Lanes
  logic [TokenLanes-1:0] noise_valid, scaled_valid, key_valid;
  fp32_t [TokenLanes-1:0] noise, scaled, keys;

  for (genvar lane = 0; lane < TokenLanes; lane++) begin : g_lane
    fn_spec_noise u_noise (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[WordStage]),
        .word_i (words[lane]),
        .valid_o(noise_valid[lane]),
        .noise_o(noise[lane])
    );

    fn_fp32_mul u_scale (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q[RaceLogitDelay-1]),
        .used_i  (meta_q[RaceLogitDelay-1].lanes[lane]),
        .a_i     (logits_q[RaceLogitDelay-1][lane]),
        .b_i     (inv_temp_q),
        .valid_o (scaled_valid[lane]),
        .result_o(scaled[lane])
    );

    fn_fp32_add u_key (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (noise_valid[lane]),
        .used_i    (meta_q[RaceNoiseDone-1].lanes[lane]),
        .a_i       (scaled[lane]),
        .b_i       (noise[lane]),
        .subtract_i(1'b0),
        .valid_o   (key_valid[lane]),
        .result_o  (keys[lane])
    );
  end

  // Outputs
  assign key_valid_o = valid_q[RaceLatency-1];
  assign key_o.ctx = meta_q[RaceLatency-1].ctx;
  assign key_o.epoch = meta_q[RaceLatency-1].epoch;
  assign key_o.channel = meta_q[RaceLatency-1].channel;
  assign key_o.logits = keys;

  always_comb begin
    busy_o = '0;
    for (int stage = 0; stage < RaceLatency; stage++) begin
      if (valid_q[stage]) busy_o[meta_q[stage].ctx] = 1'b1;
    end
  end

  // Checks
  `FN_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i)
  `FN_ASSERT(beat_known_a, beat_valid_i |-> !$isunknown({beat_i.ctx, beat_i.epoch, beat_i.channel,
                                                         entry_i, lanes_i, offsets_i}))

  for (genvar lane = 0; lane < TokenLanes; lane++) begin : g_logit_check
    `FN_ASSERT(logit_known_a, beat_valid_i && lanes_i[lane] |-> !$isunknown(beat_i.logits[lane]))
    `FN_ASSERT(word_in_beat_a,
               valid_q[WordStage] |-> word_select[lane] <= (LaneOffsetW + 1)'(TokenLanes))
  end
  `FN_ASSERT(noise_in_step_a, noise_valid == {TokenLanes{valid_q[RaceNoiseDone-1]}})
  `FN_ASSERT(scale_in_step_a, scaled_valid == {TokenLanes{valid_q[RaceNoiseDone-1]}})
  `FN_ASSERT(key_in_step_a, key_valid == {TokenLanes{key_valid_o}})
  `FN_ASSERT(settings_static_a, valid_q != '0 |-> $stable(sample_i))

endmodule
