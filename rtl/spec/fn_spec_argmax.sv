// Streaming argmax of the LM-head logits, one state per context, and the HANDOFF engine. Each lane
// keeps its four best channels in order. Logits become unsigned order keys one stage ahead, the
// next stage compares a beat with the four ranks of its lane, and the last one inserts it, taking
// the beat just ahead into account because its insert lands after the compare. In stochastic mode
// the beats leave the input stage for the race pipeline outside, which brings them back with the
// logits replaced by the race keys. A HANDOFF waits until no beat of its context is left in front
// of the state, then hands the ranks over, clears the state and posts its completion.

`include "fn_assert.svh"

module fn_spec_argmax
  import fn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] clear_i,

    // Stochastic race. The defaults leave a greedy argmax, as the unit's own testbench has it.
    input  logic                                          sample_enable_i = 1'b0,
    input  pos_t                                          launch_position_i = '0,
    input  logic        [           3:0]                  launch_tokens_i = 4'(TokenLanes),
    input  region_t                                       launch_region_i = '0,
    output logic                                          race_valid_o,
    output argmax_upd_t                                   race_beat_o,
    output pos_t                                          race_entry_o,
    output logic        [TokenLanes-1:0]                  race_lanes_o,
    output logic        [TokenLanes-1:0][LaneOffsetW-1:0] race_offsets_o,
    input  logic                                          race_valid_i = 1'b0,
    input  argmax_upd_t                                   race_key_i = '0,
    input  logic        [    NumCtx-1:0]                  race_busy_i = '0,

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
  localparam int unsigned Ranks = TreeMaxChildren;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [LaneOffsetW-1:0] offset_t;

  localparam key_t ZeroKey = {1'b1, {(KeyW - 1) {1'b0}}};

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    size_t channel;
    logic [TokenLanes-1:0] nan;
    key_t [TokenLanes-1:0] keys;
  } keyed_t;

  typedef struct packed {
    key_t  key;
    size_t channel;
  } rank_t;

  typedef struct packed {
    ctx_t ctx;
    size_t channel;
    key_t [TokenLanes-1:0] keys;
    logic [TokenLanes-1:0][Ranks-1:0] wins;
    logic [TokenLanes-1:0] ahead;
  } compared_t;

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

  // The greater key first, and of equal keys the lower channel
  function automatic logic outranks(key_t key, size_t channel, key_t other_key,
                                    size_t other_channel);
    return key > other_key || (key == other_key && channel < other_channel);
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Entry of the region base, lane offsets and token lanes of the running step of each context.
  // Every lane samples one of the eight entries after the base, so the race needs no other
  // position.
  pos_t [NumCtx-1:0] first_entry_q;
  offset_t [NumCtx-1:0][TokenLanes-1:0] offsets_q;
  logic [NumCtx-1:0][TokenLanes-1:0] lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_entry_q <= '0;
      offsets_q <= '0;
      lanes_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (clear_i[ctx]) first_entry_q[ctx] <= launch_region_i.base + pos_t'(1);
        if (clear_i[ctx]) offsets_q[ctx] <= launch_region_i.lane_offset;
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
  offset_t [TokenLanes-1:0] beat_offsets_q;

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
      beat_offsets_q <= offsets_q[argmax_i.ctx];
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
  assign race_offsets_o = beat_offsets_q;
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
    keyed_d.epoch = keyed_beat.epoch;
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
  logic compared_valid_q;
  compared_t compared_q;
  logic pending_q;
  ctx_t handoff_ctx_q;
  epoch_t handoff_epoch_q;
  logic drained, take, take_current;

  assign cmd_ready_o = active_q && !pending_q;

  assign drained = !(beat_valid_q && beat_q.ctx == handoff_ctx_q)
      && !race_busy[handoff_ctx_q] && !(keyed_valid_q && keyed_q.ctx == handoff_ctx_q)
      && !(compared_valid_q && compared_q.ctx == handoff_ctx_q);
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

  // Ranks of each lane, best first. A rank is read only when it is filled, and the filled ranks
  // of a lane are always a prefix.
  logic [NumCtx-1:0][TokenLanes-1:0][Ranks-1:0] filled_d, filled_q;
  rank_t [NumCtx-1:0][TokenLanes-1:0][Ranks-1:0] rank_d, rank_q;

  // Compare stage
  logic [TokenLanes-1:0][Ranks-1:0] filled_now;
  rank_t [TokenLanes-1:0][Ranks-1:0] rank_now;
  compared_t compared_d;

  always_comb begin
    filled_now = filled_q[keyed_q.ctx];
    rank_now = rank_q[keyed_q.ctx];
    compared_d.ctx = keyed_q.ctx;
    compared_d.channel = keyed_q.channel;
    compared_d.keys = keyed_q.keys;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      for (int rank = 0; rank < Ranks; rank++) begin
        compared_d.wins[lane][rank] = !keyed_q.nan[lane] && (!filled_now[lane][rank] || outranks(
          keyed_q.keys[lane],
          keyed_q.channel,
          rank_now[lane][rank].key,
          rank_now[lane][rank].channel
        ));
      end
      compared_d.ahead[lane] = !keyed_q.nan[lane] &&
          outranks(keyed_q.keys[lane], keyed_q.channel, compared_q.keys[lane], compared_q.channel);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_valid_q <= 1'b0;
    end else begin
      compared_valid_q <= keyed_valid_q && keyed_q.epoch == epoch_i[keyed_q.ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (keyed_valid_q) begin
      compared_q <= compared_d;
    end
  end

  // Insert stage. The compare saw the state before the insert of the beat ahead, so where that
  // beat went into the same lane, the wins move down one rank below it and its own rank takes
  // the compare against it.
  logic [NumCtx-1:0] clear;
  logic last_valid_q;
  ctx_t last_ctx_q;
  logic [TokenLanes-1:0][Ranks-1:0] placed_d, placed_q;
  logic [TokenLanes-1:0][Ranks-1:0] wins;
  logic follows;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      clear[ctx] = clear_i[ctx] || (take_current && handoff_ctx_q == ctx_t'(ctx));
    end
  end

  assign follows = last_valid_q && last_ctx_q == compared_q.ctx;

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      logic below;
      logic [Ranks-1:0] wins_before;
      below = 1'b0;
      wins_before = compared_q.wins[lane] << 1;
      for (int rank = 0; rank < Ranks; rank++) begin
        wins[lane][rank] = compared_q.wins[lane][rank];
        if (follows && below) begin
          wins[lane][rank] = wins_before[rank];
        end else if (follows && placed_q[lane][rank]) begin
          wins[lane][rank] = compared_q.ahead[lane];
        end
        below = below | placed_q[lane][rank];
      end
    end
  end

  // A beat that wins rank r takes it, and every rank below it moves down one
  always_comb begin
    filled_d = filled_q;
    rank_d   = rank_q;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      for (int lane = 0; lane < TokenLanes; lane++) begin
        logic [Ranks-1:0] shift, filled_up;
        rank_t [Ranks-1:0] rank_up;
        shift = wins[lane] << 1;
        filled_up = filled_q[ctx][lane] << 1;
        rank_up = rank_q[ctx][lane] << $bits(rank_t);
        for (int rank = 0; rank < Ranks; rank++) begin
          if (clear[ctx]) begin
            filled_d[ctx][lane][rank] = 1'b0;
          end else if (compared_valid_q && compared_q.ctx == ctx_t'(ctx)) begin
            if (shift[rank]) begin
              filled_d[ctx][lane][rank] = filled_up[rank];
              rank_d[ctx][lane][rank]   = rank_up[rank];
            end else if (wins[lane][rank]) begin
              filled_d[ctx][lane][rank] = 1'b1;
              rank_d[ctx][lane][rank]   = {compared_q.keys[lane], compared_q.channel};
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      placed_d[lane] = wins[lane] & ~(wins[lane] << 1);
    end
  end

  // Only the filled flags are control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      filled_q <= filled_d;
      last_valid_q <= compared_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q <= rank_d;
    last_ctx_q <= compared_q.ctx;
    placed_q <= placed_d;
  end

  // Results and completion
  logic result_valid_q;
  ctx_t result_ctx_q;
  token_t [TokenLanes-1:0][Ranks-1:0] result_ranks_q;
  logic cpl_valid_q;
  cpl_t cpl_q;

  // A lane that saw only NaN logits has no maximum and hands over channel 0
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
        for (int rank = 0; rank < Ranks; rank++) begin
          result_ranks_q[lane][rank] <= filled_q[handoff_ctx_q][lane][rank]
              ? rank_q[handoff_ctx_q][lane][rank].channel[TokenW-1:0] : '0;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < TokenLanes; lane++) begin
      result_tokens_o[lane] = result_ranks_q[lane][0];
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_ctx_o = result_ctx_q;
  assign result_ranks_o = result_ranks_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // The launch position is the slot of the first append, and the lanes sample by region
  logic unused_launch;
  assign unused_launch = ^{launch_position_i, launch_region_i.slot_offset, launch_region_i.visible};

  // Checks
  `FN_ASSERT_KNOWN(argmax_valid_known_a, argmax_valid_i)
  `FN_ASSERT_KNOWN(cmd_valid_known_a, cmd_valid_i)
  `FN_ASSERT(handoff_opcode_a, cmd_valid_i |-> cmd_i.opcode == OpHandoff)
  `FN_ASSERT(channel_range_a, argmax_valid_i |-> argmax_i.channel < (1 << TokenW))
  `FN_ASSERT(no_beat_into_clear_a, keyed_valid_q |-> !clear_i[keyed_q.ctx])
  `FN_ASSERT(no_compared_beat_into_clear_a, compared_valid_q |-> !clear[compared_q.ctx])
  `FN_ASSERT(ready_low_in_reset_a, !active_q |-> !cmd_ready_o)
  `FN_ASSERT(sample_known_a, beat_valid_q |-> !$isunknown(sample_enable_i))
  `FN_ASSERT(one_path_a, !(greedy_valid && race_valid))

  for (genvar lane = 0; lane < TokenLanes; lane++) begin : g_insert_check
    `FN_ASSERT(
        wins_down_to_last_rank_a,
        compared_valid_q && !$isunknown(wins[lane]) |-> ((wins[lane] << 1) & ~wins[lane]) == '0)
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_rank_check
    for (genvar lane = 0; lane < TokenLanes; lane++) begin : g_lane
      for (genvar rank = 1; rank < Ranks; rank++) begin : g_rank
        `FN_ASSERT(filled_prefix_a, filled_q[ctx][lane][rank] |-> filled_q[ctx][lane][rank-1])
        `FN_ASSERT(ranks_in_order_a,
                   lanes_q[ctx][lane] && filled_q[ctx][lane][rank] && !$isunknown(
                       rank_q[ctx][lane][rank-1:0]
                   ) |-> outranks(
                       rank_q[ctx][lane][rank-1].key,
                       rank_q[ctx][lane][rank-1].channel,
                       rank_q[ctx][lane][rank].key,
                       rank_q[ctx][lane][rank].channel
                   ))
      end
    end
  end

endmodule
