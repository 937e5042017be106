// One Threefry-2x32 evaluation with 20 rounds, two rounds a stage over ten stages. The first
// stage also adds the key to the counter, and the stages that end on a round of four inject the
// key schedule, so no stage chains more than three 32-bit adds. The key is static during a run
// and is not carried along the stages, and its injection sums come precomputed.

`include "fn_assert.svh"

module fn_spec_threefry
  import fn_spec_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  draw_pair_t    counter_i,
    input  threefry_key_t key_i,
    output draw_pair_t    result_o
);

  localparam int unsigned Rotations[8] = '{13, 15, 26, 6, 17, 29, 16, 24};

  function automatic draw_t rotl(draw_t value, int unsigned amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  function automatic draw_pair_t mix(draw_pair_t value, int unsigned rotation);
    draw_pair_t mixed;
    mixed.x0 = value.x0 + value.x1;
    mixed.x1 = rotl(value.x1, rotation) ^ mixed.x0;
    return mixed;
  endfunction

  draw_pair_t stage_q[ThreefryStages];

  for (genvar stage = 0; stage < ThreefryStages; stage++) begin : g_stage
    localparam int unsigned FirstRound = 2 * stage;
    localparam logic Inject = (FirstRound + 1) % 4 == 3;
    localparam int unsigned Schedule = Inject ? (FirstRound + 2) / 4 : 1;

    draw_pair_t state_in, state_d;

    if (stage == 0) begin : g_first
      assign state_in.x0 = counter_i.x0 + key_i.words[0];
      assign state_in.x1 = counter_i.x1 + key_i.words[1];
    end else begin : g_next
      assign state_in = stage_q[stage-1];
    end

    always_comb begin
      state_d = state_in;
      state_d = mix(state_d, Rotations[FirstRound%8]);
      state_d = mix(state_d, Rotations[(FirstRound+1)%8]);
      if (Inject) begin
        state_d.x0 = state_d.x0 + key_i.words[Schedule%3];
        state_d.x1 = state_d.x1 + key_i.tweak[Schedule];
      end
    end

    always_ff @(posedge clk_i) begin
      stage_q[stage] <= state_d;
    end
  end

  assign result_o = stage_q[ThreefryStages-1];

  // Checks
  `FN_ASSERT(counter_known_a, valid_i |-> !$isunknown(counter_i))
  `FN_ASSERT(key_known_a, valid_i |-> !$isunknown(key_i))

endmodule
