// Drain of the hold bank, one weight lane of eight tokens a cycle. Each lane's sums are converted
// to FP32, multiplied by the product of the group and token scales and added into the lane's
// partial sum, which lives in a 128-word RAM between groups. After the last group of a tile the
// sums go to the TB through a credited output queue or straight to the argmax port.

`include "fn_assert.svh"

module fn_tensor_drain
  import fn_pkg::*;
  import fn_fp_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input matmul_t [NumSlots-1:0]                       slots_i,
    input logic    [NumSlots-1:0][TokenLanes-1:0]       slot_lanes_i,
    input logic    [NumSlots-1:0]                       slot_aborted_i,
    input logic    [NumSlots-1:0][TokenLanes-1:0][31:0] ascale_i,

    input  logic                      capture_i,
    input  capture_t                  capture_meta_i,
    input  acc_t     [TokenLanes-1:0] hold_lane_i,
    input  fp16_t                     hold_scale_i,
    output logic                      shift_o,

    output logic [HoldCountW-1:0] hold_remaining_o,
    output logic                  hold_credit_o,
    output logic [   CreditW-1:0] credits_o,

    output logic      spad_valid_o,
    input  logic      spad_ready_i,
    output spad_req_t spad_o,
    input  logic      spad_done_i,

    output logic        argmax_valid_o,
    output argmax_upd_t argmax_o,

    output logic  retire_valid_o,
    output slot_t retire_slot_o
);

  // Stages after a lane leaves the hold bank
  localparam int unsigned ScaleReady = FP16_TO_FP32_LATENCY;
  localparam int unsigned ScaleProduct = ScaleReady + FP32_MUL_LATENCY;
  localparam int unsigned ValueDelay = ScaleProduct - INT32_TO_FP32_LATENCY;
  localparam int unsigned ProductReady = ScaleProduct + FP32_MUL_LATENCY;
  localparam int unsigned SumReady = ProductReady + FP32_ADD_LATENCY;
  localparam int unsigned LastLane = WeightLanes - 1;

  // The conversion ends one stage ahead of the scale product, so one register lines them up
  if (ValueDelay != 1) begin : g_bad_value_delay
    $error("fn_tensor_drain: the value path has one register, the latencies need %0d", ValueDelay);
  end

  if (ScaleProduct <= INT32_TO_FP32_LATENCY) begin : g_bad_latency
    $error("fn_tensor_drain: the value path must be shorter than the scale path");
  end

  // Hold bank state
  logic [HoldCountW-1:0] remaining_d, remaining_q;
  logic [LaneW-1:0] lane_d, lane_q;
  capture_t hold_meta_q;
  logic needs_credit, skip, fire;
  logic [CreditW-1:0] credits_d, credits_q;

  // A tile of an aborted command is dropped from the hold bank in one cycle, all but its last
  // lane, which still goes down the pipeline because it may carry the slot's retire. Without the
  // skip an abort just after a capture kept the context busy for a whole tile, 128 cycles.
  assign skip = remaining_q > HoldCountW'(1) && !hold_meta_q.marker &&
      slot_aborted_i[hold_meta_q.slot];
  assign needs_credit = hold_meta_q.last_group || hold_meta_q.marker;
  assign fire = remaining_q != '0 && !skip && (!needs_credit || credits_q != '0);
  assign shift_o = fire;

  always_comb begin
    remaining_d = remaining_q;
    lane_d = lane_q;
    if (skip) begin
      remaining_d = HoldCountW'(1);
      lane_d = LaneW'(LastLane);
    end
    if (fire) begin
      remaining_d = remaining_q - 1'b1;
      lane_d = lane_q + 1'b1;
    end
    if (capture_i) begin
      remaining_d = capture_meta_i.marker ? HoldCountW'(1) : HoldCountW'(WeightLanes);
      lane_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      lane_q <= '0;
      hold_meta_q <= '0;
    end else begin
      remaining_q <= remaining_d;
      lane_q <= lane_d;
      if (capture_i) begin
        hold_meta_q <= capture_meta_i;
      end
    end
  end

  assign hold_remaining_o = remaining_q;
  assign hold_credit_o = needs_credit;
  assign credits_o = credits_q;

  // Lane tracking through the pipeline
  drain_meta_t meta_in;
  drain_meta_t meta_q  [1:SumReady];

  always_comb begin
    meta_in.valid = fire;
    meta_in.marker = hold_meta_q.marker;
    meta_in.slot = hold_meta_q.slot;
    meta_in.lane = lane_q;
    meta_in.channel = {hold_meta_q.tile, lane_q};
    meta_in.first_group = hold_meta_q.first_group;
    meta_in.last_group = hold_meta_q.last_group;
    meta_in.retire = hold_meta_q.marker || (hold_meta_q.final_group && lane_q == LaneW'(LastLane));
    meta_in.credit = needs_credit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= SumReady; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      meta_q[1] <= meta_in;
      for (int stage = 2; stage <= SumReady; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Scale product s = wscale x ascale
  fp16_t weight_scale;
  fp32_t weight_scale32;
  logic weight_scale_valid;
  // The slot record serves every unit, and each reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_t hold_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hold_job = slots_i[hold_meta_q.slot];
  assign weight_scale = hold_meta_q.uses_queue ? hold_scale_i : fp16_t'(hold_job.scale);

  fn_fp16_to_fp32 u_weight_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (fire),
      .used_i  (1'b1),
      .value_i (weight_scale),
      .valid_o (weight_scale_valid),
      .result_o(weight_scale32)
  );

  fp32_t [TokenLanes-1:0] scale_product, values, values_late, products, sums;
  fp32_t [TokenLanes-1:0] partial_sums;
  logic [TokenLanes-1:0] scale_valid, value_valid, product_valid, sum_valid;
  word_t partial_read;
  // Each stage reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  drain_meta_t at_scale, at_read, at_add, at_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign at_scale = meta_q[ScaleReady];
  assign at_read  = meta_q[ProductReady-1];
  assign at_add   = meta_q[ProductReady];
  assign at_out   = meta_q[SumReady];

  for (genvar token = 0; token < TokenLanes; token++) begin : g_token
    fn_fp32_mul u_scale (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (at_scale.valid && !at_scale.marker),
        .used_i  (slot_lanes_i[at_scale.slot][token]),
        .a_i     (weight_scale32),
        .b_i     (fp32_t'(ascale_i[at_scale.slot][token])),
        .valid_o (scale_valid[token]),
        .result_o(scale_product[token])
    );

    // v = fp32(acc)
    fn_int32_to_fp32 u_value (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (fire && !hold_meta_q.marker),
        .used_i  (slot_lanes_i[hold_meta_q.slot][token]),
        .value_i (hold_lane_i[token]),
        .valid_o (value_valid[token]),
        .result_o(values[token])
    );

    fp32_t value_late_q;
    always_ff @(posedge clk_i) begin
      value_late_q <= values[token];
    end
    assign values_late[token] = value_late_q;

    // p = v x s
    fn_fp32_mul u_product (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (meta_q[ScaleProduct].valid && !meta_q[ScaleProduct].marker),
        .used_i  (slot_lanes_i[meta_q[ScaleProduct].slot][token]),
        .a_i     (values_late[token]),
        .b_i     (scale_product[token]),
        .valid_o (product_valid[token]),
        .result_o(products[token])
    );

    // sum = sum + p, from +0 at a tile's first group
    assign partial_sums[token] = at_add.first_group ? fp32_t'(0) :
        fp32_t'(partial_read[token*32+:32]);

    fn_fp32_add u_sum (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (at_add.valid && !at_add.marker),
        .used_i    (slot_lanes_i[at_add.slot][token]),
        .a_i       (partial_sums[token]),
        .b_i       (products[token]),
        .subtract_i(1'b0),
        .valid_o   (sum_valid[token]),
        .result_o  (sums[token])
    );
  end

  // Partial sums, one word per weight lane
  logic partial_write;
  assign partial_write = at_out.valid && !at_out.marker && !at_out.last_group;

  fn_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(WeightLanes)
  ) u_partial (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (partial_write),
      .write_address_i(at_out.lane),
      .write_data_i   (sums),
      .read_enable_i  (at_read.valid && !at_read.marker && !at_read.first_group),
      .read_address_i (at_read.lane),
      .read_data_o    (partial_read)
  );

  // Output
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_t out_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_aborted, out_keep, out_write, out_argmax, out_push, credit_back;
  out_entry_t out_in, out_head;
  word_t out_data;
  logic out_in_ready, out_data_ready, out_head_valid, out_data_valid, out_pop, present;
  logic presented_d, presented_q;
  logic [CreditW-1:0] out_count, out_data_count;

  assign out_job = slots_i[at_out.slot];
  assign out_aborted = slot_aborted_i[at_out.slot];
  assign out_keep = at_out.valid && !at_out.marker && at_out.last_group &&
      at_out.channel < out_job.n && !out_aborted;
  assign out_write = out_keep && out_job.out_mode == OutToTb;
  assign out_argmax = out_keep && out_job.out_mode == OutToArgmax;
  assign out_push = at_out.valid && (out_write || at_out.retire);
  assign credit_back = at_out.valid && at_out.credit && !out_push;

  assign out_in.slot = at_out.slot;
  assign out_in.write = out_write;
  assign out_in.retire = at_out.retire;
  assign out_in.addr = out_job.dest_addr + tb_addr_t'(at_out.channel);

  // The data words sit in a FIFO of their own that moves with the entries, which keeps each
  // array within the flop limit
  fn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OutFifoDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_head_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  fn_fifo #(
      .WIDTH(WordW),
      .DEPTH(OutFifoDepth)
  ) u_out_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_data_ready),
      .in_data_i  (sums),
      .out_valid_o(out_data_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_data),
      .count_o    (out_data_count)
  );

  // A command retires once the scratchpad has written every word it took before the retire
  // marker, so its completion follows its data. The marker waits in a register with the count of
  // words still to be written, and a second marker waits behind it.
  logic retire_wait_q, block, taken;
  slot_t retire_slot_q;
  logic [1:0] outstanding_q, outstanding_d, left_q;

  assign block = out_head_valid && out_head.retire && retire_wait_q;

  // A write already shown to the scratchpad stays until taken, even if its command is aborted
  assign present = out_head_valid && out_head.write && !block &&
      (!slot_aborted_i[out_head.slot] || presented_q);
  assign out_pop = out_head_valid && !block && (!present || spad_ready_i);
  assign presented_d = present && !spad_ready_i;
  assign taken = present && spad_ready_i;
  assign outstanding_d = outstanding_q + 2'(taken) - 2'(spad_done_i);

  assign spad_valid_o = present;
  assign spad_o.write = 1'b1;
  assign spad_o.addr = SpadTbBase | spad_addr_t'(out_head.addr);
  assign spad_o.wdata = out_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      retire_wait_q <= 1'b0;
      left_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      if (out_pop && out_head.retire) begin
        retire_wait_q <= 1'b1;
        left_q <= outstanding_d;
      end else begin
        if (retire_valid_o) retire_wait_q <= 1'b0;
        left_q <= left_q - 2'(spad_done_i && left_q != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop && out_head.retire) retire_slot_q <= out_head.slot;
  end

  assign retire_valid_o = retire_wait_q && left_q == '0;
  assign retire_slot_o  = retire_slot_q;

  always_comb begin
    credits_d = credits_q;
    if (fire && needs_credit) begin
      credits_d = credits_d - 1'b1;
    end
    if (out_pop) begin
      credits_d = credits_d + 1'b1;
    end
    if (credit_back) begin
      credits_d = credits_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(OutFifoDepth);
      presented_q <= 1'b0;
      argmax_valid_o <= 1'b0;
    end else begin
      credits_q <= credits_d;
      presented_q <= presented_d;
      argmax_valid_o <= out_argmax;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_argmax) begin
      argmax_o.ctx <= out_job.ctx;
      argmax_o.epoch <= out_job.epoch;
      argmax_o.channel <= at_out.channel;
      argmax_o.logits <= sums;
    end
  end

  // Checks
  `FN_ASSERT(push_has_room_a, out_push |-> out_in_ready && out_data_ready)
  `FN_ASSERT(queues_in_step_a, out_count == out_data_count && out_head_valid == out_data_valid)
  `FN_ASSERT(credits_cover_queue_a, CreditW'(credits_q + out_count) <= CreditW'(OutFifoDepth))
  `FN_ASSERT(capture_into_free_hold_a,
             capture_i |-> remaining_q == '0 || (remaining_q == HoldCountW'(1) && fire))
  `FN_ASSERT(
      token_units_agree_a,
      (scale_valid == '0 || scale_valid == '1) && (value_valid == '0 || value_valid == '1) && (product_valid == '0 || product_valid == '1) && (sum_valid == '0 || sum_valid == '1))
  `FN_ASSERT(scale_path_aligned_a, weight_scale_valid == meta_q[ScaleReady].valid)
  `FN_ASSERT(
      value_path_aligned_a,
      value_valid[0] == (meta_q[INT32_TO_FP32_LATENCY].valid && !meta_q[INT32_TO_FP32_LATENCY].marker))
  `FN_ASSERT(scale_product_aligned_a,
             scale_valid[0] == (meta_q[ScaleProduct].valid && !meta_q[ScaleProduct].marker))
  `FN_ASSERT(value_late_aligned_a, $past(value_valid[0])
             == (meta_q[ScaleProduct].valid && !meta_q[ScaleProduct].marker))
  `FN_ASSERT(product_aligned_a, product_valid[0] == (at_add.valid && !at_add.marker))
  `FN_ASSERT(sum_aligned_a, sum_valid[0] == (at_out.valid && !at_out.marker))
  `FN_ASSERT_HANDSHAKE(out_a, spad_valid_o, spad_ready_i, spad_o)
  `FN_ASSERT(done_expected_a, spad_done_i |-> outstanding_q != '0)
  `FN_ASSERT(outstanding_bound_a, outstanding_q != 2'd3 || !taken)
  `FN_ASSERT(no_capture_into_skip_a, skip |-> !capture_i)
  `FN_COVER(aborted_tile_skipped_c, skip)
  `FN_COVER(retire_waits_c, retire_wait_q && left_q != '0)
  `FN_COVER(credit_stall_c, remaining_q != '0 && needs_credit && credits_q == '0)

endmodule
