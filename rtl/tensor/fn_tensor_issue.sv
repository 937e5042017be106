// Issue stage: walks each command's stream tile by tile and group by group and hands the array
// one input channel per cycle, 128 weights and one activation row. The last channel of a group
// also captures the accumulators into the hold bank, so it issues only when the drain will have
// emptied the hold bank by the time the capture lands. An aborted command is flushed from the
// read-ahead FIFOs and closed with a marker that retires its slot through the drain.

`include "fn_assert.svh"

module fn_tensor_issue
  import fn_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  matmul_t   [NumSlots-1:0] slots_i,
    input  slot_ptr_t                alloc_ptr_i,
    input  logic      [NumSlots-1:0] slot_aborted_i,
    input  logic      [NumSlots-1:0] ascale_ready_i,
    input  logic      [NumSlots-1:0] fetch_done_i,
    input  logic      [NumSlots-1:0] rows_done_i,
    input  logic      [NumSlots-1:0] rows_pending_i,
    output slot_ptr_t                issue_ptr_o,

    input  word_t [WeightReadLanes-1:0] lane_head_i,
    input  slot_t [WeightReadLanes-1:0] lane_slot_i,
    input  logic  [WeightReadLanes-1:0] lane_valid_i,
    output logic  [WeightReadLanes-1:0] lane_pop_o,

    input  word_t act_head_i,
    input  slot_t act_slot_i,
    input  logic  act_valid_i,
    output logic  act_pop_o,

    input  logic        draft_valid_i,
    output logic        draft_ready_o,
    input  draft_beat_t draft_i,

    input  logic  [    ScaleCountW-1:0] scale_filled_i,
    input  logic                        scale_complete_i,
    output logic                        stream_write_o,
    output word_t [WeightReadLanes-1:0] stream_words_o,
    output logic                        scale_clear_o,

    input logic [HoldCountW-1:0] hold_remaining_i,
    input logic                  hold_credit_i,
    input logic [   CreditW-1:0] credits_i,

    output mac_ctrl_t                   ctrl_o,
    output operand_t  [WeightLanes-1:0] weights_o,
    output operand_t  [ TokenLanes-1:0] acts_o,

    input  logic      [NumCtx-1:0] ring_reset_i,
    output ring_ptr_t              wb_release_o,
    output ring_ptr_t [NumCtx-1:0] kvb_release_o
);

  // The capture lands two cycles after issue, and the drain empties one lane a cycle
  localparam int unsigned CaptureDelay = 2;
  localparam int unsigned HoldSlack = CaptureDelay + 1;
  localparam int unsigned ByteLanesPerWord = WordW / 8;

  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StScales = 3'd1,
    StRows   = 3'd2,
    StFlush  = 3'd3,
    StMarker = 3'd4
  } state_e;

  state_e state_d, state_q;
  slot_ptr_t slot_ptr_d, slot_ptr_q;
  slot_t slot;

  // Command registers
  size_t k_last_d, k_last_q;
  tile_t tile_last_d, tile_last_q;
  words_per_k_t words_per_k_d, words_per_k_q;
  weight_src_e src_d, src_q;
  logic packed_int4_d, packed_int4_q;
  logic whole_k_d, whole_k_q;
  logic stream_scales_d, stream_scales_q;
  logic scales_to_queue_d, scales_to_queue_q;
  logic uses_queue_d, uses_queue_q;
  ring_t ring_d, ring_q;

  // Walk
  size_t k_d, k_q;
  tile_t tile_d, tile_q;
  logic scale_half_d, scale_half_q;
  ring_ptr_t position_d, position_q;

  ring_ptr_t [NumRings-1:0] consume_d, consume_q;
  ring_ptr_t [NumRings-1:0] release_d, release_q;
  logic [NumRings-1:0] ring_reset;

  mac_ctrl_t ctrl_d, ctrl_q;
  logic capture_late_q;
  operand_t [WeightLanes-1:0] weights_d, weights_q;
  operand_t [TokenLanes-1:0] acts_d, acts_q;

  // The slot record serves every unit, and each reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aborted;
  logic [2*WeightReadLanes-1:0] lane_mask_wide;
  logic [WeightReadLanes-1:0] row_lanes;
  word_t [WeightReadLanes-1:0] rotated;
  logic [WeightReadLanes*WordW-1:0] rotated_flat;
  logic is_last_k, group_end, first_k, rows_ready, capture_pending, hold_ok, scale_ok;
  logic fire_row, fire_scales, fire_marker, flush_done, command_end;
  logic [WeightReadLanes-1:0] flush_lane_pop;
  logic flush_act_pop;
  logic [2:0] words_step;
  ring_ptr_t position_next, half_start;
  logic half_left;
  logic [7:0] int8_lanes;

  assign slot = slot_ptr_q[SlotW-1:0];
  assign job = slots_i[slot];
  assign aborted = slot_aborted_i[slot];
  assign issue_ptr_o = slot_ptr_q;

  always_comb begin
    ring_reset = '0;
    ring_reset[0] = ring_reset_i[0];
    for (int c = 0; c < NumCtx; c++) begin
      ring_reset[1+c] = ring_reset_i[c];
    end
  end

  // Lane heads in stream order
  always_comb begin
    for (int word = 0; word < WeightReadLanes; word++) begin
      rotated[word] = lane_head_i[2'(position_q[1:0]+2'(word))];
    end
    rotated_flat   = rotated;
    lane_mask_wide = {WeightReadLanes'(0), row_lanes} << position_q[1:0];
  end

  always_comb begin
    case (words_per_k_q)
      3'd1: row_lanes = 4'b0001;
      3'd2: row_lanes = 4'b0011;
      3'd3: row_lanes = 4'b0111;
      default: row_lanes = 4'b1111;
    endcase
    if (src_q == WeightFromDraft) begin
      row_lanes = '0;
    end
  end

  logic [WeightReadLanes-1:0] needed_lanes, scale_lanes;
  assign needed_lanes = lane_mask_wide[WeightReadLanes-1:0] |
      lane_mask_wide[2*WeightReadLanes-1:WeightReadLanes];
  assign scale_lanes = '1;

  // Row conditions
  always_comb begin
    is_last_k = k_q == k_last_q;
    group_end = is_last_k || (!whole_k_q && k_q[GroupLog2-1:0] == '1);
    first_k = whole_k_q ? k_q == '0 : k_q[GroupLog2-1:0] == '0;
    rows_ready = src_q == WeightFromDraft ? draft_valid_i :
        (needed_lanes & lane_valid_i) == needed_lanes;
    capture_pending = ctrl_q.capture || capture_late_q;
    hold_ok = !capture_pending && hold_remaining_i <= HoldCountW'(HoldSlack) &&
        (!hold_credit_i || CreditW'(hold_remaining_i) <= credits_i);
    scale_ok = !uses_queue_q || scale_complete_i;
  end

  // Flush of an aborted command
  always_comb begin
    for (int lane = 0; lane < WeightReadLanes; lane++) begin
      flush_lane_pop[lane] = lane_valid_i[lane] && lane_slot_i[lane] == slot;
    end
    flush_act_pop = act_valid_i && act_slot_i == slot;
    flush_done = !capture_pending && fetch_done_i[slot] && rows_done_i[slot] &&
        !rows_pending_i[slot] && flush_lane_pop == '0 && !flush_act_pop;
  end

  // Next ring position, formed before the issue decision because the draft valid arrives late
  always_comb begin
    if (state_q == StScales) begin
      words_step = 3'(WeightReadLanes);
    end else if (src_q == WeightFromDraft) begin
      words_step = '0;
    end else begin
      words_step = words_per_k_q;
    end
    position_next = position_q + ring_ptr_t'(words_step);
    if (ring_q == '0) begin
      half_left  = position_next[WbHalfLog2] != position_q[WbHalfLog2];
      half_start = {position_next[RingPtrW-1:WbHalfLog2], WbHalfLog2'(0)};
    end else begin
      half_left  = position_next[KvbSlotLog2] != position_q[KvbSlotLog2];
      half_start = {position_next[RingPtrW-1:KvbSlotLog2], KvbSlotLog2'(0)};
    end
  end

  // Walk
  always_comb begin
    state_d = state_q;
    slot_ptr_d = slot_ptr_q;
    k_last_d = k_last_q;
    tile_last_d = tile_last_q;
    words_per_k_d = words_per_k_q;
    src_d = src_q;
    packed_int4_d = packed_int4_q;
    whole_k_d = whole_k_q;
    stream_scales_d = stream_scales_q;
    scales_to_queue_d = scales_to_queue_q;
    uses_queue_d = uses_queue_q;
    ring_d = ring_q;
    k_d = k_q;
    tile_d = tile_q;
    scale_half_d = scale_half_q;
    position_d = position_q;
    consume_d = consume_q;
    release_d = release_q;
    fire_row = 1'b0;
    fire_scales = 1'b0;
    fire_marker = 1'b0;
    command_end = 1'b0;
    lane_pop_o = '0;
    act_pop_o = 1'b0;
    draft_ready_o = 1'b0;
    stream_write_o = 1'b0;
    scale_clear_o = 1'b0;

    case (state_q)
      StIdle: begin
        if (slot_ptr_q != alloc_ptr_i) begin
          if (aborted) begin
            state_d = StFlush;
          end else if (ascale_ready_i[slot]) begin
            k_last_d = job.k - 1'b1;
            tile_last_d = job.tiles - 1'b1;
            words_per_k_d = job.words_per_k;
            src_d = job.src;
            packed_int4_d = job.src == WeightFromDraft ||
                (job.src == WeightFromWb && job.fmt == WeightInt4);
            whole_k_d = job.group_mode == GroupAllK;
            stream_scales_d = job.src == WeightFromWb;
            scales_to_queue_d = job.src == WeightFromWb && job.scale_mode == ScaleInStream;
            uses_queue_d = uses_scale_queue(job.scale_mode, job.src);
            ring_d = job.ring;
            k_d = '0;
            tile_d = '0;
            scale_half_d = 1'b0;
            position_d = consume_q[job.ring];
            state_d = job.src == WeightFromWb ? StScales : StRows;
          end
        end
      end

      StScales: begin
        if (aborted) begin
          state_d = StFlush;
        end else if ((lane_valid_i & scale_lanes) == scale_lanes &&
                     (!scales_to_queue_q ||
                      scale_filled_i <= ScaleCountW'(ScaleQueueWords - WeightReadLanes))) begin
          fire_scales = 1'b1;
          lane_pop_o = scale_lanes;
          stream_write_o = scales_to_queue_q;
          scale_half_d = !scale_half_q;
          if (scale_half_q) begin
            state_d = StRows;
          end
        end
      end

      StRows: begin
        if (aborted) begin
          state_d = StFlush;
        end else begin
          draft_ready_o = src_q == WeightFromDraft && act_valid_i &&
              (!group_end || (hold_ok && scale_ok));
          fire_row = rows_ready && act_valid_i && (!group_end || (hold_ok && scale_ok));
        end
        if (fire_row) begin
          lane_pop_o = needed_lanes;
          act_pop_o = k_q[1:0] == 2'(RowsPerActWord - 1) || is_last_k;
          k_d = k_q + 1'b1;
          if (group_end) begin
            state_d = stream_scales_q ? StScales : StRows;
            if (is_last_k) begin
              k_d = '0;
              tile_d = tile_q + 1'b1;
              if (tile_q == tile_last_q) begin
                command_end = 1'b1;
              end
            end
          end
        end
      end

      StFlush: begin
        lane_pop_o = flush_lane_pop;
        act_pop_o  = flush_act_pop;
        if (flush_done) begin
          scale_clear_o = 1'b1;
          state_d = StMarker;
        end
      end

      StMarker: begin
        if (hold_ok) begin
          fire_marker = 1'b1;
          slot_ptr_d = slot_ptr_q + 1'b1;
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // Ring position and release at each half left
    if (fire_scales || fire_row) begin
      position_d = position_next;
      if (half_left) begin
        release_d[ring_q] = half_start;
      end
    end

    if (command_end) begin
      slot_ptr_d = slot_ptr_q + 1'b1;
      state_d = StIdle;
      if (src_q != WeightFromDraft) begin
        consume_d[ring_q] = position_next;
        release_d[ring_q] = position_next;
      end
    end

    for (int ring = 0; ring < NumRings; ring++) begin
      if (ring_reset[ring]) begin
        consume_d[ring] = '0;
        release_d[ring] = '0;
      end
    end
  end

  // Array operands
  always_comb begin
    int8_lanes = 8'(words_per_k_q) * 8'(ByteLanesPerWord);
    for (int lane = 0; lane < WeightLanes; lane++) begin
      if (src_q == WeightFromDraft) begin
        weights_d[lane] = operand_t'(signed'(draft_i.weights[lane]));
      end else if (packed_int4_q) begin
        weights_d[lane] = operand_t'(signed'(rotated_flat[lane*4+:4]));
      end else if (lane < int'(int8_lanes)) begin
        weights_d[lane] = operand_t'(rotated_flat[lane*8+:8]);
      end else begin
        weights_d[lane] = '0;
      end
    end
    for (int token = 0; token < TokenLanes; token++) begin
      acts_d[token] = operand_t'(act_head_i[k_q[1:0]*ActRowW+token*8+:8]);
    end
  end

  always_comb begin
    ctrl_d = '0;
    ctrl_d.meta.slot = slot;
    ctrl_d.meta.tile = tile_q;
    ctrl_d.meta.uses_queue = uses_queue_q;
    if (fire_row) begin
      ctrl_d.add = 1'b1;
      ctrl_d.first = first_k;
      ctrl_d.capture = group_end;
      ctrl_d.meta.first_group = whole_k_q || k_q[SizeW-1:GroupLog2] == '0;
      ctrl_d.meta.last_group = is_last_k;
      ctrl_d.meta.final_group = is_last_k && tile_q == tile_last_q;
    end else if (fire_marker) begin
      ctrl_d.capture = 1'b1;
      ctrl_d.meta.marker = 1'b1;
      ctrl_d.meta.uses_queue = 1'b0;
    end
  end

  assign stream_words_o = rotated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      slot_ptr_q <= '0;
      k_last_q <= '0;
      tile_last_q <= '0;
      words_per_k_q <= '0;
      src_q <= WeightFromWb;
      packed_int4_q <= 1'b0;
      whole_k_q <= 1'b0;
      stream_scales_q <= 1'b0;
      scales_to_queue_q <= 1'b0;
      uses_queue_q <= 1'b0;
      ring_q <= '0;
      k_q <= '0;
      tile_q <= '0;
      scale_half_q <= 1'b0;
      position_q <= '0;
      consume_q <= '0;
      release_q <= '0;
      ctrl_q <= '0;
      capture_late_q <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_ptr_q <= slot_ptr_d;
      k_last_q <= k_last_d;
      tile_last_q <= tile_last_d;
      words_per_k_q <= words_per_k_d;
      src_q <= src_d;
      packed_int4_q <= packed_int4_d;
      whole_k_q <= whole_k_d;
      stream_scales_q <= stream_scales_d;
      scales_to_queue_q <= scales_to_queue_d;
      uses_queue_q <= uses_queue_d;
      ring_q <= ring_d;
      k_q <= k_d;
      tile_q <= tile_d;
      scale_half_q <= scale_half_d;
      position_q <= position_d;
      consume_q <= consume_d;
      release_q <= release_d;
      ctrl_q <= ctrl_d;
      capture_late_q <= ctrl_q.capture;
    end
  end

  // Operands load every cycle, so the late issue decision drives no enables, and ctrl_q says
  // whether they count
  always_ff @(posedge clk_i) begin
    weights_q <= weights_d;
    acts_q <= acts_d;
  end

  assign ctrl_o = ctrl_q;
  assign weights_o = weights_q;
  assign acts_o = acts_q;
  assign wb_release_o = release_q[0];
  for (genvar c = 0; c < NumCtx; c++) begin : g_release
    assign kvb_release_o[c] = release_q[1+c];
  end

  // Checks
  logic own_rows;
  always_comb begin
    own_rows = act_slot_i == slot;
    for (int lane = 0; lane < WeightReadLanes; lane++) begin
      if (needed_lanes[lane] && lane_slot_i[lane] != slot) begin
        own_rows = 1'b0;
      end
    end
  end
  `FN_ASSERT(rows_from_own_slot_a, fire_row |-> own_rows)
  `FN_ASSERT(
      draft_last_matches_a,
      fire_row && src_q == WeightFromDraft |-> draft_i.last == (is_last_k && tile_q == tile_last_q))
  `FN_ASSERT(no_double_capture_a, ctrl_q.capture |-> !capture_late_q)
  `FN_ASSERT(ring_known_a, state_q != StIdle |-> ring_q < RingW'(NumRings))
  `FN_ASSERT(draft_ready_only_for_draft_a, draft_ready_o |-> src_q == WeightFromDraft)
  `FN_COVER(flush_c, state_q == StFlush && flush_done)
  `FN_COVER(capture_waits_c, state_q == StRows && group_end && rows_ready && !hold_ok)

endmodule
