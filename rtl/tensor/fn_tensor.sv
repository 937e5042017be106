// Tensor engine: MATMUL of 128 output channels by 8 tokens per tile, INT4 or INT8 weights on INT8
// activations. Accepted commands sit in four slots that the weight fetch, the activation fetch,
// the issue stage and the drain each walk in order, so the next command streams while the last
// one drains, and completions leave in acceptance order. An abort marks a context's slots, which
// then stop fetching, are flushed and retire through the drain without a completion.

`include "fn_assert.svh"

module fn_tensor
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MATMUL commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,
    output logic cpl_valid_o,
    output cpl_t cpl_o,

    input  epoch_t [NumCtx-1:0] epoch_i,
    input  logic   [NumCtx-1:0] abort_i,
    output logic   [NumCtx-1:0] busy_o,
    // Only the token counts are read, by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t  [NumCtx-1:0] step_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rings
    input  ring_ptr_t              wb_landed_i,
    output ring_ptr_t              wb_release_o,
    input  ring_ptr_t [NumCtx-1:0] kvb_landed_i,
    output ring_ptr_t [NumCtx-1:0] kvb_release_o,
    input  logic      [NumCtx-1:0] ring_reset_i,

    // Draft weight stream
    input  logic        draft_valid_i,
    output logic        draft_ready_o,
    input  draft_beat_t draft_i,

    // Scratchpad lanes
    output logic            spad_act_valid_o,
    input  logic            spad_act_ready_i,
    output spad_req_t       spad_act_o,
    input  logic            spad_act_rsp_valid_i,
    input  spad_rsp_t       spad_act_rsp_i,
    output logic      [3:0] spad_w_valid_o,
    input  logic      [3:0] spad_w_ready_i,
    output spad_req_t [3:0] spad_w_o,
    input  logic      [3:0] spad_w_rsp_valid_i,
    input  spad_rsp_t [3:0] spad_w_rsp_i,
    output logic            spad_out_valid_o,
    input  logic            spad_out_ready_i,
    output spad_req_t       spad_out_o,
    input  logic            spad_out_done_i,

    // Argmax updates
    output logic        argmax_valid_o,
    output argmax_upd_t argmax_o,

    output logic mac_busy_o
);

  localparam int unsigned IntakeStages = 5;
  localparam int unsigned OccupancyW = $clog2(NumSlots + IntakeStages + 1);
  localparam int unsigned KWordsW = SizeW + 2;
  localparam int unsigned SliceW = 7;
  localparam int unsigned Slices = (KWordsW + SliceW - 1) / SliceW;

  typedef struct packed {
    logic valid;
    logic aborted;
    matmul_t job;
    logic [KWordsW-1:0] k_words;
    logic [KWordsW-1:0] scale_words;
  } intake_t;

  logic alive_q;

  // Intake: decode, words per tile, stream length
  intake_t first_d, first_q, second_d, second_q;
  logic third_valid_d, third_valid_q, third_aborted_d, third_aborted_q;
  matmul_t third_job_q;
  logic [KWordsW-1:0] tile_words_d, tile_words_q;
  logic fourth_valid_q, fourth_aborted_q;
  matmul_t fourth_job_q;
  logic [Slices*SliceW-1:0] tile_words_wide;
  logic [Slices-1:0][TileW+SliceW-1:0] partial_d, partial_q;
  logic fifth_valid_q, fifth_aborted_q;
  matmul_t fifth_job_q;
  ring_ptr_t total_d, total_q;
  // Sizes arrive resolved in size_a and size_b, and decode has checked the reserved bits
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_ops_t ops;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;
  logic [OccupancyW-1:0] occupancy;

  // Slots
  matmul_t [NumSlots-1:0] slots_q;
  logic [NumSlots-1:0] slot_busy_q, slot_aborted_q;
  logic [NumSlots-1:0][TokenLanes-1:0][31:0] ascale_q;
  logic [NumSlots-1:0] ascale_ready_q, fetch_done_q, rows_done_q;
  slot_ptr_t alloc_ptr_q, retire_ptr_q;
  slot_t alloc_slot;

  // Unit wiring
  logic fetch_done_valid, rows_done_valid, ascale_valid, retire_valid;
  slot_t fetch_done_slot, rows_done_slot, ascale_slot, retire_slot;
  logic [TokenLanes-1:0][31:0] ascale_value;
  logic [NumSlots-1:0] rows_pending;
  slot_ptr_t issue_ptr;
  word_t [WeightReadLanes-1:0] lane_head;
  slot_t [WeightReadLanes-1:0] lane_slot;
  logic [WeightReadLanes-1:0] lane_valid, lane_pop;
  word_t act_head;
  slot_t act_slot;
  logic act_valid, act_pop;
  logic [ScaleCountW-1:0] scale_filled;
  logic scale_complete, stream_write, scale_clear, table_write, scale_pop;
  word_t [WeightReadLanes-1:0] stream_words;
  word_t table_word;
  fp16_t [WeightLanes-1:0] scale_head;
  logic [HoldCountW-1:0] hold_remaining;
  logic hold_credit;
  logic [CreditW-1:0] credits;
  mac_ctrl_t mac_ctrl;
  operand_t [WeightLanes-1:0] mac_weights;
  operand_t [TokenLanes-1:0] mac_acts;
  acc_t [TokenLanes-1:0] hold_lane;
  fp16_t hold_scale;
  logic hold_shift, capture;
  capture_t capture_meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Intake
  assign occupancy = OccupancyW'(slot_ptr_t'(alloc_ptr_q - retire_ptr_q)) +
      OccupancyW'(first_q.valid) + OccupancyW'(second_q.valid) + OccupancyW'(third_valid_q) +
      OccupancyW'(fourth_valid_q) + OccupancyW'(fifth_valid_q);
  assign cmd_ready_o = alive_q && occupancy < OccupancyW'(NumSlots);
  assign accept = cmd_valid_i && cmd_ready_o;
  assign ops = matmul_ops_t'(cmd_i.operands);

  always_comb begin
    first_d = '0;
    first_d.valid = accept;
    first_d.aborted = abort_i[cmd_i.ctx] || cmd_i.epoch != epoch_i[cmd_i.ctx];
    first_d.job.ctx = cmd_i.ctx;
    first_d.job.epoch = cmd_i.epoch;
    first_d.job.src = ops.weight_src;
    first_d.job.fmt = ops.weight_fmt;
    first_d.job.group_mode = ops.group_mode;
    first_d.job.scale_mode = ops.scale_mode;
    first_d.job.out_mode = ops.out_mode;
    first_d.job.act_addr = ops.act_addr;
    first_d.job.act_scale_addr = ops.act_scale_addr;
    first_d.job.dest_addr = ops.dest_addr;
    first_d.job.scale = ops.scale;
    first_d.job.k = cmd_i.size_a;
    first_d.job.n = cmd_i.size_b;
    first_d.job.has_ring = ops.weight_src != WeightFromDraft;
    first_d.job.ring = ops.weight_src == WeightFromWb ? ring_t'(0) : ring_t'(cmd_i.ctx) + 1'b1;
  end

  always_comb begin
    second_d = first_q;
    second_d.aborted = first_q.aborted || abort_i[first_q.job.ctx];
    second_d.job.tiles = tile_t'((first_q.job.n + size_t'(GroupChannels - 1)) >> GroupLog2);
    second_d.job.groups = first_q.job.group_mode == GroupAllK ? group_count_t'(1) :
        group_count_t'((first_q.job.k + size_t'(GroupChannels - 1)) >> GroupLog2);
    case (first_q.job.src)
      WeightFromWb: second_d.job.words_per_k = first_q.job.fmt == WeightInt4 ? 3'd2 : 3'd4;
      WeightFromKvKeys: second_d.job.words_per_k = 3'd4;
      WeightFromKvVals: begin
        if (first_q.job.n > size_t'(3 * WordW / 8)) begin
          second_d.job.words_per_k = 3'd4;
        end else if (first_q.job.n > size_t'(2 * WordW / 8)) begin
          second_d.job.words_per_k = 3'd3;
        end else if (first_q.job.n > size_t'(WordW / 8)) begin
          second_d.job.words_per_k = 3'd2;
        end else begin
          second_d.job.words_per_k = 3'd1;
        end
      end
      default: second_d.job.words_per_k = 3'd0;
    endcase
    case (second_d.job.words_per_k)
      3'd1: second_d.k_words = KWordsW'(first_q.job.k);
      3'd2: second_d.k_words = KWordsW'(first_q.job.k) << 1;
      3'd3: second_d.k_words = KWordsW'(first_q.job.k) + (KWordsW'(first_q.job.k) << 1);
      3'd4: second_d.k_words = KWordsW'(first_q.job.k) << 2;
      default: second_d.k_words = '0;
    endcase
    second_d.scale_words = first_q.job.src == WeightFromWb ?
        KWordsW'(second_d.job.groups) * KWordsW'(ScaleWords) : '0;
  end

  assign third_valid_d = second_q.valid;
  assign third_aborted_d = second_q.aborted || abort_i[second_q.job.ctx];
  assign tile_words_d = second_q.k_words + second_q.scale_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      second_q <= '0;
      third_valid_q <= 1'b0;
      third_aborted_q <= 1'b0;
      fourth_valid_q <= 1'b0;
      fourth_aborted_q <= 1'b0;
      fifth_valid_q <= 1'b0;
      fifth_aborted_q <= 1'b0;
    end else begin
      first_q <= first_d;
      second_q <= second_d;
      third_valid_q <= third_valid_d;
      third_aborted_q <= third_aborted_d;
      fourth_valid_q <= third_valid_q;
      fourth_aborted_q <= third_aborted_q || abort_i[third_job_q.ctx];
      fifth_valid_q <= fourth_valid_q;
      fifth_aborted_q <= fourth_aborted_q || abort_i[fourth_job_q.ctx];
    end
  end

  // Stream length as tiles times slices of the tile's words, then their sum
  assign tile_words_wide = (Slices * SliceW)'(tile_words_q);
  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      partial_d[slice] = third_job_q.tiles * tile_words_wide[slice*SliceW+:SliceW];
    end
    total_d = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      total_d = total_d + (ring_ptr_t'(partial_q[slice]) << (slice * SliceW));
    end
  end

  always_ff @(posedge clk_i) begin
    third_job_q <= second_q.job;
    tile_words_q <= tile_words_d;

    fourth_job_q <= third_job_q;
    partial_q <= partial_d;
    fifth_job_q <= fourth_job_q;
    total_q <= total_d;
  end

  // Slots
  assign alloc_slot = alloc_ptr_q[SlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_aborted_q <= '0;
      ascale_ready_q <= '0;
      fetch_done_q <= '0;
      rows_done_q <= '0;
      alloc_ptr_q <= '0;
      retire_ptr_q <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (slot_busy_q[slot] && abort_i[slots_q[slot].ctx]) begin
          slot_aborted_q[slot] <= 1'b1;
        end
      end
      if (fetch_done_valid) begin
        fetch_done_q[fetch_done_slot] <= 1'b1;
      end
      if (rows_done_valid) begin
        rows_done_q[rows_done_slot] <= 1'b1;
      end
      if (ascale_valid) begin
        ascale_ready_q[ascale_slot] <= 1'b1;
      end
      if (retire_valid) begin
        slot_busy_q[retire_slot] <= 1'b0;
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
      if (fifth_valid_q) begin
        slot_busy_q[alloc_slot] <= 1'b1;
        slot_aborted_q[alloc_slot] <= fifth_aborted_q || abort_i[fifth_job_q.ctx];
        ascale_ready_q[alloc_slot] <= 1'b0;
        fetch_done_q[alloc_slot] <= 1'b0;
        rows_done_q[alloc_slot] <= 1'b0;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  // Slot contents are data, written once per command
  always_ff @(posedge clk_i) begin
    if (fifth_valid_q) begin
      slots_q[alloc_slot] <= fifth_job_q;
      slots_q[alloc_slot].total_words <= total_q;
    end
    if (ascale_valid) begin
      ascale_q[ascale_slot] <= ascale_value;
    end
  end

  // Completions and busy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_o <= 1'b0;
      cpl_o <= '0;
    end else begin
      // A command that retires in the cycle its context aborts completes no more
      cpl_valid_o <= retire_valid && !slot_aborted_q[retire_slot] &&
          !abort_i[slots_q[retire_slot].ctx];
      if (retire_valid) begin
        cpl_o.ctx   <= slots_q[retire_slot].ctx;
        cpl_o.epoch <= slots_q[retire_slot].epoch;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      busy_o[c] = (first_q.valid && first_q.job.ctx == ctx_t'(c)) ||
          (second_q.valid && second_q.job.ctx == ctx_t'(c)) ||
          (third_valid_q && third_job_q.ctx == ctx_t'(c)) ||
          (fourth_valid_q && fourth_job_q.ctx == ctx_t'(c)) ||
          (fifth_valid_q && fifth_job_q.ctx == ctx_t'(c));
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (slot_busy_q[slot] && slots_q[slot].ctx == ctx_t'(c)) begin
          busy_o[c] = 1'b1;
        end
      end
    end
  end

  // Units
  fn_tensor_wfetch u_wfetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slots_i         (slots_q),
      .alloc_ptr_i     (alloc_ptr_q),
      .slot_aborted_i  (slot_aborted_q),
      .done_valid_o    (fetch_done_valid),
      .done_slot_o     (fetch_done_slot),
      .wb_landed_i     (wb_landed_i),
      .kvb_landed_i    (kvb_landed_i),
      .ring_reset_i    (ring_reset_i),
      .spad_valid_o    (spad_w_valid_o),
      .spad_ready_i    (spad_w_ready_i),
      .spad_o          (spad_w_o),
      .spad_rsp_valid_i(spad_w_rsp_valid_i),
      .spad_rsp_i      (spad_w_rsp_i),
      .head_o          (lane_head),
      .head_slot_o     (lane_slot),
      .head_valid_o    (lane_valid),
      .pop_i           (lane_pop)
  );

  // Token lanes in use by each slot's step, for the checks of the arithmetic units
  logic [NumSlots-1:0][TokenLanes-1:0] slot_lanes;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int token = 0; token < TokenLanes; token++) begin
        slot_lanes[slot][token] = 4'(token) < step_i[slots_q[slot].ctx].tokens;
      end
    end
  end

  fn_tensor_afetch u_afetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slots_i         (slots_q),
      .slot_lanes_i    (slot_lanes),
      .alloc_ptr_i     (alloc_ptr_q),
      .slot_aborted_i  (slot_aborted_q),
      .issue_ptr_i     (issue_ptr),
      .done_valid_o    (rows_done_valid),
      .done_slot_o     (rows_done_slot),
      .pending_o       (rows_pending),
      .ascale_valid_o  (ascale_valid),
      .ascale_slot_o   (ascale_slot),
      .ascale_o        (ascale_value),
      .spad_valid_o    (spad_act_valid_o),
      .spad_ready_i    (spad_act_ready_i),
      .spad_o          (spad_act_o),
      .spad_rsp_valid_i(spad_act_rsp_valid_i),
      .spad_rsp_i      (spad_act_rsp_i),
      .head_o          (act_head),
      .head_slot_o     (act_slot),
      .head_valid_o    (act_valid),
      .pop_i           (act_pop),
      .scale_filled_i  (scale_filled),
      .table_write_o   (table_write),
      .table_word_o    (table_word)
  );

  fn_tensor_scales u_scales (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_write_i (stream_write),
      .stream_words_i (stream_words),
      .table_write_i  (table_write),
      .table_word_i   (table_word),
      .pop_i          (scale_pop),
      .clear_i        (scale_clear),
      .filled_o       (scale_filled),
      .head_complete_o(scale_complete),
      .head_o         (scale_head)
  );

  fn_tensor_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slots_i         (slots_q),
      .alloc_ptr_i     (alloc_ptr_q),
      .slot_aborted_i  (slot_aborted_q),
      .ascale_ready_i  (ascale_ready_q),
      .fetch_done_i    (fetch_done_q),
      .rows_done_i     (rows_done_q),
      .rows_pending_i  (rows_pending),
      .issue_ptr_o     (issue_ptr),
      .lane_head_i     (lane_head),
      .lane_slot_i     (lane_slot),
      .lane_valid_i    (lane_valid),
      .lane_pop_o      (lane_pop),
      .act_head_i      (act_head),
      .act_slot_i      (act_slot),
      .act_valid_i     (act_valid),
      .act_pop_o       (act_pop),
      .draft_valid_i   (draft_valid_i),
      .draft_ready_o   (draft_ready_o),
      .draft_i         (draft_i),
      .scale_filled_i  (scale_filled),
      .scale_complete_i(scale_complete),
      .stream_write_o  (stream_write),
      .stream_words_o  (stream_words),
      .scale_clear_o   (scale_clear),
      .hold_remaining_i(hold_remaining),
      .hold_credit_i   (hold_credit),
      .credits_i       (credits),
      .ctrl_o          (mac_ctrl),
      .weights_o       (mac_weights),
      .acts_o          (mac_acts),
      .ring_reset_i    (ring_reset_i),
      .wb_release_o    (wb_release_o),
      .kvb_release_o   (kvb_release_o)
  );

  fn_tensor_array u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (mac_ctrl),
      .weights_i     (mac_weights),
      .acts_i        (mac_acts),
      .scales_i      (scale_head),
      .shift_i       (hold_shift),
      .hold_lane_o   (hold_lane),
      .hold_scale_o  (hold_scale),
      .capture_o     (capture),
      .capture_meta_o(capture_meta),
      .scale_pop_o   (scale_pop),
      .mac_busy_o    (mac_busy_o)
  );

  fn_tensor_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slots_i         (slots_q),
      .slot_lanes_i    (slot_lanes),
      .slot_aborted_i  (slot_aborted_q),
      .ascale_i        (ascale_q),
      .capture_i       (capture),
      .capture_meta_i  (capture_meta),
      .hold_lane_i     (hold_lane),
      .hold_scale_i    (hold_scale),
      .shift_o         (hold_shift),
      .hold_remaining_o(hold_remaining),
      .hold_credit_o   (hold_credit),
      .credits_o       (credits),
      .spad_valid_o    (spad_out_valid_o),
      .spad_ready_i    (spad_out_ready_i),
      .spad_o          (spad_out_o),
      .spad_done_i     (spad_out_done_i),
      .argmax_valid_o  (argmax_valid_o),
      .argmax_o        (argmax_o),
      .retire_valid_o  (retire_valid),
      .retire_slot_o   (retire_slot)
  );

  // Checks
  `FN_ASSERT(only_matmul_a, cmd_valid_i && cmd_ready_o |-> cmd_i.opcode == OpMatmul)
  `FN_ASSERT(sizes_legal_a, cmd_valid_i && cmd_ready_o |-> cmd_i.size_a != '0 && cmd_i.size_b != '0)
  `FN_ASSERT(
      values_fit_one_tile_a,
      cmd_valid_i && cmd_ready_o && ops.weight_src == WeightFromKvVals |-> cmd_i.size_b <= size_t'(WeightLanes))
  `FN_ASSERT(retire_in_order_a, retire_valid |-> retire_slot == retire_ptr_q[SlotW-1:0])
  `FN_ASSERT(retire_busy_slot_a, retire_valid |-> slot_busy_q[retire_slot])
  `FN_ASSERT(occupancy_a, occupancy <= OccupancyW'(NumSlots))
  `FN_ASSERT_KNOWN(cmd_ready_known_a, cmd_ready_o)
  `FN_ASSERT_KNOWN(spad_valid_known_a, {spad_act_valid_o, spad_w_valid_o, spad_out_valid_o})
  `FN_ASSERT_KNOWN(argmax_valid_known_a, argmax_valid_o)
  `FN_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `FN_ASSERT_HANDSHAKE(cmd_a, cmd_valid_i, cmd_ready_o, cmd_i)

endmodule
