// Streaming argmax of the LM-head logits, one state per context, and the HANDOFF engine.
// Logits become unsigned order keys one stage ahead of the running maxima, so the update stage
// holds only a key compare, an index compare beside it and a select per lane. In stochastic mode
// the beats leave the input stage for the race pipeline outside, which brings them back with the
// logits replaced by the keys of the Gumbel race. A HANDOFF waits until no beat of its context is left in
// front of the state, then hands the eight channel indices over, clears the state and posts its
// completion.

`include "fn_assert.svh"

module fn_spec_argmax
  import fn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] clear_i,

    // Stochastic race. The defaults leave a greedy argmax, as the unit's own testbench has it.
    input  logic                         sample_enable_i = 1'b0,
    input  pos_t                         launch_position_i = '0,
    input  logic        [           3:0] launch_tokens_i = 4'(TokenLanes),
    /* verilator lint_off UNUSEDSIGNAL */
    input  region_t                      launch_region_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         race_valid_o,
    output argmax_upd_t                  race_beat_o,
    output pos_t                         race_entry_o,
    output logic        [TokenLanes-1:0] race_lanes_o,
    input  logic                         race_valid_i = 1'b0,
    input  argmax_upd_t                  race_key_i = '0,
    input  logic        [    NumCtx-1:0] race_busy_i = '0,

    input logic        argmax_valid_i,
    input argmax_upd_t argmax_i,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,
    output logic cpl_valid_o,
    output cpl_t cpl_o,

    output logic                                         result_valid_o,
    output ctx_t                                         result_ctx_o,
    output token_t [TokenLanes-1:0]                      result_tokens_o,
    output token_t [TokenLanes-1:0][TreeMaxChildren-1:0] result_ranks_o
);

  localparam int unsigned KeyW = 32;
  typedef logic [KeyW-1:0] key_t;

  localparam key_t ZeroKey = {1'b1, {(KeyW - 1) {1'b0}}};

  typedef struct packed {
    ctx_t ctx;
    size_t channel;
    logic [TokenLanes-1:0] nan;
    key_t [TokenLanes-1:0] keys;
  } keyed_t;

  // Order keys, as the FP32 compare unit forms them
  function automatic logic is_nan(logic [30:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  function automatic key_t order_key(logic [31:0] value);
    if (value[30:23] == '0) begin
      return ZeroKey;
    end
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Entry sampled by lane 0 of the running step of each context, and the step's token lanes
  pos_t [NumCtx-1:0] first_entry_q;
  logic [NumCtx-1:0][TokenLanes-1:0] lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_entry_q <= '0;
      lanes_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (clear_i[ctx]) first_entry_q[ctx] <= launch_position_i + pos_t'(1);
        for (int lane = 0; lane < TokenLanes; lane++) begin
          if (clear_i[ctx]) lanes_q[ctx][lane] <= 4'(lane) < launch_tokens_i;
        end
      end
    end
  end

  // Input stage
  logic beat_valid_q;
  argmax_upd_t beat_q;
  pos_t entry_q;
  logic [TokenLanes-1:0] beat_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= argmax_valid_i && argmax_i.epoch == epoch_i[argmax_i.ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (argmax_valid_i) begin
      beat_q <= argmax_i;
      entry_q <= first_entry_q[argmax_i.ctx];
      beat_lanes_q <= lanes_q[argmax_i.ctx];
    end
  end

  // Race
  logic race_valid;
  argmax_upd_t race_beat;
  logic [NumCtx-1:0] race_busy;

  assign race_valid_o = beat_valid_q && sample_enable_i;
  assign race_beat_o = beat_q;
  assign race_entry_o = entry_q;
  assign race_lanes_o = beat_lanes_q;
  assign race_valid = race_valid_i;
  assign race_beat = race_key_i;
  assign race_busy = race_busy_i;

  // Key stage
  logic greedy_valid;
  argmax_upd_t keyed_beat;
  logic keyed_valid_q;
  keyed_t keyed_d, keyed_q;

  assign greedy_valid = beat_valid_q && !sample_enable_i;
  assign keyed_beat   = race_valid ? race_beat : beat_q;

  always_comb begin
    keyed_d.ctx = keyed_beat.ctx;
    keyed_d.channel = keyed_beat.channel;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      keyed_d.nan[lane]  = is_nan(keyed_beat.logits[lane][30:0]);
      keyed_d.keys[lane] = order_key(keyed_beat.logits[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keyed_valid_q <= 1'b0;
    end else begin
      keyed_valid_q <= (greedy_valid || race_valid) && keyed_beat.epoch == epoch_i[keyed_beat.ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (greedy_valid || race_valid) begin
      keyed_q <= keyed_d;
    end
  end

  // HANDOFF
  logic   pending_q;
  ctx_t   handoff_ctx_q;
  epoch_t handoff_epoch_q;
  logic drained, take, take_current;

  assign cmd_ready_o = active_q && !pending_q;

  assign drained = !(beat_valid_q && beat_q.ctx == handoff_ctx_q)
      && !race_busy[handoff_ctx_q] && !(keyed_valid_q && keyed_q.ctx == handoff_ctx_q);
  assign take = pending_q && drained;
  assign take_current = take && handoff_epoch_q == epoch_i[handoff_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      handoff_ctx_q <= '0;
      handoff_epoch_q <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      pending_q <= 1'b1;
      handoff_ctx_q <= cmd_i.ctx;
      handoff_epoch_q <= cmd_i.epoch;
    end else if (take) begin
      pending_q <= 1'b0;
    end
  end

  // Running maxima
  logic [NumCtx-1:0][TokenLanes-1:0] empty_d, empty_q;
  key_t [NumCtx-1:0][TokenLanes-1:0] key_d, key_q;
  size_t [NumCtx-1:0][TokenLanes-1:0] index_d, index_q;
  logic [NumCtx-1:0] clear;
  logic [NumCtx-1:0][TokenLanes-1:0] greater, tie_lower;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      clear[ctx] = clear_i[ctx] || (take_current && handoff_ctx_q == ctx_t'(ctx));
    end
  end

  always_comb begin
    empty_d = empty_q;
    key_d   = key_q;
    index_d = index_q;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      for (int lane = 0; lane < TokenLanes; lane++) begin
        greater[ctx][lane] = keyed_q.keys[lane] > key_q[ctx][lane];
        tie_lower[ctx][lane] = keyed_q.keys[lane] == key_q[ctx][lane]
            && keyed_q.channel < index_q[ctx][lane];
        if (clear[ctx]) begin
          empty_d[ctx][lane] = 1'b1;
        end else if (keyed_valid_q && keyed_q.ctx == ctx_t'(ctx) && !keyed_q.nan[lane]
                     && (empty_q[ctx][lane] || greater[ctx][lane] || tie_lower[ctx][lane])) begin
          empty_d[ctx][lane] = 1'b0;
          key_d[ctx][lane]   = keyed_q.keys[lane];
          index_d[ctx][lane] = keyed_q.channel;
        end
      end
    end
  end

  // Only the empty flags are control state. Keys and indices are read only when not empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '1;
    end else begin
      empty_q <= empty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q   <= key_d;
    index_q <= index_d;
  end

  // Results and completion
  logic result_valid_q;
  ctx_t result_ctx_q;
  token_t [TokenLanes-1:0] result_tokens_q;
  logic cpl_valid_q;
  cpl_t cpl_q;

  // A lane that saw only NaN logits has no maximum and hands over channel 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      result_valid_q <= take_current;
      cpl_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      result_ctx_q <= handoff_ctx_q;
      cpl_q.ctx <= handoff_ctx_q;
      cpl_q.epoch <= handoff_epoch_q;
      for (int lane = 0; lane < TokenLanes; lane++) begin
        result_tokens_q[lane] <= empty_q[handoff_ctx_q][lane] ? '0
            : index_q[handoff_ctx_q][lane][TokenW-1:0];
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_ctx_o = result_ctx_q;
  assign result_tokens_o = result_tokens_q;

  // Only the best entry of each lane is kept so far, so the lower ranks read as token 0
  always_comb begin
    result_ranks_o = '0;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      result_ranks_o[lane][0] = result_tokens_q[lane];
    end
  end
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // Checks
  `FN_ASSERT_KNOWN(argmax_valid_known_a, argmax_valid_i)
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(handoff_opcode_a, cmd_valid_i |-> cmd_i.opcode == OpHandoff)
  `FN_ASSERT(channel_range_a, argmax_valid_i |-> argmax_i.channel < (1 << TokenW))
  `FN_ASSERT(no_beat_into_clear_a, keyed_valid_q |-> !clear_i[keyed_q.ctx])
  `FN_ASSERT(ready_low_in_reset_a, !active_q |-> !cmd_ready_o)
  `FN_ASSERT(sample_known_a, beat_valid_q |-> !$isunknown(sample_enable_i))
  `FN_ASSERT(one_path_a, !(greedy_valid && race_valid))

endmodule
