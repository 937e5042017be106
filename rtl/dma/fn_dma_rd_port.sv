// One LPDDR read manager with its 16 trackers. A burst takes a free tracker, whose slot is the low
// part of the AXI ID, so each beat finds its destination by slot alone and bursts may interleave.
// Data beats go to a scratchpad write lane or the K realigner, and old-epoch beats report their
// unit but write nothing, also when they already wait in the lane FIFO.

`include "fn_assert.svh"

module fn_dma_rd_port
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                   issue_ready_o,
    input  logic                   issue_i,
    input  rd_burst_t              burst_i,
    input  logic      [ UnitW-1:0] unit_i,
    input  logic      [KvRowW-1:0] row_i,

    output lp_rd_req_t req_o,
    input  lp_rd_rsp_t rsp_i,
    output logic       r_ready_o,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] abort_i,

    output logic                    lane_valid_o,
    input  logic                    lane_ready_i,
    output lane_beat_t              lane_o,
    output logic       [NumCtx-1:0] lane_busy_o,

    output logic                  stage_valid_o,
    output logic  [   KvRowW-1:0] stage_row_o,
    output logic  [KvSourceW-1:0] stage_word_o,
    output word_t                 stage_data_o,
    output logic                  stage_error_o,

    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    output prog_beat_t prog_o,

    output logic  hist_valid_o,
    output logic  hist_part_o,
    output word_t hist_data_o,
    output logic  hist_error_o,
    output logic  hist_decerr_o,

    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0] stale_error_o
);

  // Trackers
  logic [SlotsPerPort-1:0] valid_d, valid_q;
  logic [SlotsPerPort-1:0] stale_d, stale_q;
  logic [SlotsPerPort-1:0] failed_d, failed_q;
  rd_tracker_t [SlotsPerPort-1:0] tracker_q;
  logic [SlotsPerPort-1:0][BeatIndexW-1:0] beat_d, beat_q;
  logic [SlotW-1:0] free_slot;
  logic any_free;

  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int slot = SlotsPerPort - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_slot = SlotW'(slot);
        any_free  = 1'b1;
      end
    end
  end

  // Address channel
  logic   ar_in_ready;
  lp_ax_t ar;

  always_comb begin
    ar = '0;
    ar.id.ctx = burst_i.ctx;
    ar.id.client = burst_i.client;
    ar.id.slot = free_slot;
    ar.addr = burst_i.addr;
    ar.len = 8'(burst_i.beats - 1'b1);
    ar.size = LpBeatSize;
    ar.burst = BurstIncr;
    ar.cache = AxCache;
    ar.prot = AxProt;
  end

  assign issue_ready_o = any_free && ar_in_ready;

  fn_skid #(
      .WIDTH($bits(lp_ax_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_i),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar),
      .out_valid_o(req_o.ar_valid),
      .out_ready_i(rsp_i.ar_ready),
      .out_data_o (req_o.ar)
  );

  // Data channel
  logic  r_valid;
  lp_r_t r;
  logic  r_pop;

  fn_skid #(
      .WIDTH($bits(lp_r_t))
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_i.r_valid),
      .in_ready_o (r_ready_o),
      .in_data_i  (rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r)
  );

  assign req_o.r_ready = r_ready_o;

  // Beat at the head
  rd_tracker_t entry;
  logic [BeatIndexW-1:0] beat;
  logic is_data, is_prog, is_hist, is_stage, is_direct, stale, error;
  logic lane_in_ready, sink_ready;
  lane_beat_t lane_beat;

  assign entry = tracker_q[r.id.slot];
  assign beat = beat_q[r.id.slot];
  assign is_data = entry.client == ClientData;
  assign is_prog = entry.client == ClientProgram;
  assign is_hist = entry.client == ClientHistory;
  assign is_stage = is_data && entry.kv_row;
  assign is_direct = is_data && !entry.kv_row;
  assign stale = is_data && (stale_q[r.id.slot] || epoch_i[entry.ctx] != entry.epoch);
  assign error = resp_error(r.resp);

  assign sink_ready = is_direct ? lane_in_ready : (is_prog ? prog_ready_i : 1'b1);
  assign r_pop = r_valid && sink_ready;

  always_comb begin
    lane_beat = '0;
    lane_beat.req.write = 1'b1;
    lane_beat.req.addr = dest_add(entry.spad_addr, entry.dest, 16'(beat));
    lane_beat.req.wdata = r.data;
    lane_beat.write = !stale;
    lane_beat.done = r.last;
    lane_beat.error = failed_q[r.id.slot] || error;
    lane_beat.ctx = entry.ctx;
    lane_beat.unit = entry.unit;
  end

  // A lane loses its bank to the other DMA lane now and then, so its queue is deep enough to
  // catch up in the cycles where the manager has no beat
  typedef struct packed {
    epoch_t epoch;
    lane_beat_t beat;
  } lane_entry_t;

  logic [$clog2(LaneDepth+1)-1:0] lane_count;
  lane_entry_t lane_in, lane_head;
  logic lane_push, lane_pop;

  assign lane_in_ready = lane_count < ($clog2(LaneDepth + 1))'(LaneDepth);
  assign lane_in = '{epoch: entry.epoch, beat: lane_beat};
  assign lane_push = r_pop && is_direct;
  assign lane_pop = lane_valid_o && lane_ready_i;

  fn_fifo #(
      .WIDTH($bits(lane_entry_t)),
      .DEPTH(LaneDepth)
  ) u_lane_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lane_push),
      .in_ready_o (),
      .in_data_i  (lane_in),
      .out_valid_o(lane_valid_o),
      .out_ready_i(lane_ready_i),
      .out_data_o (lane_head),
      .count_o    (lane_count)
  );

  // An abort leaves the beats of its context in the FIFO, so the epoch is checked again as each
  // leaves. The context stays busy while it has a beat queued for writing.
  always_comb begin
    lane_o = lane_head.beat;
    lane_o.write = lane_head.beat.write && lane_head.epoch == epoch_i[lane_head.beat.ctx];
  end

  fn_dma_ctx_count #(
      .PORTS(1),
      .MAX  (LaneDepth)
  ) u_queued (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (lane_push && lane_beat.write),
      .push_ctx_i(lane_beat.ctx),
      .pop_i     (lane_pop && lane_head.beat.write),
      .pop_ctx_i (lane_head.beat.ctx),
      .busy_o    (lane_busy_o)
  );

  // K realigner, program and history beats
  assign stage_valid_o = r_pop && is_stage;
  assign stage_row_o = entry.row;
  assign stage_word_o = entry.source_word + KvSourceW'(beat);
  assign stage_data_o = r.data;
  assign stage_error_o = error;

  assign prog_valid_o = r_valid && is_prog;
  assign prog_o.ctx = entry.ctx;
  assign prog_o.index = entry.index + (ProgAddrW - 1)'(beat);
  assign prog_o.data = r.data;
  assign prog_o.error = error;

  assign hist_valid_o = r_pop && is_hist;
  assign hist_part_o = entry.hist_part;
  assign hist_data_o = r.data;
  assign hist_error_o = error;
  assign hist_decerr_o = r.resp == RespDecerr;

  // Tracker state
  always_comb begin
    valid_d  = valid_q;
    stale_d  = stale_q;
    beat_d   = beat_q;
    failed_d = failed_q;
    if (r_pop) begin
      beat_d[r.id.slot] = beat + 1'b1;
      if (error) failed_d[r.id.slot] = 1'b1;
      if (r.last) valid_d[r.id.slot] = 1'b0;
    end
    for (int slot = 0; slot < SlotsPerPort; slot++) begin
      if (valid_q[slot] && tracker_q[slot].client == ClientData && abort_i[tracker_q[slot].ctx])
        stale_d[slot] = 1'b1;
    end
    if (issue_i) begin
      valid_d[free_slot]  = 1'b1;
      stale_d[free_slot]  = 1'b0;
      failed_d[free_slot] = 1'b0;
      beat_d[free_slot]   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      stale_q  <= '0;
      failed_q <= '0;
      beat_q   <= '0;
    end else begin
      valid_q  <= valid_d;
      stale_q  <= stale_d;
      failed_q <= failed_d;
      beat_q   <= beat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      tracker_q[free_slot].client <= burst_i.client;
      tracker_q[free_slot].ctx <= burst_i.ctx;
      tracker_q[free_slot].epoch <= burst_i.epoch;
      tracker_q[free_slot].addr <= burst_i.addr;
      tracker_q[free_slot].kv_row <= burst_i.kv_row;
      tracker_q[free_slot].spad_addr <= burst_i.spad_addr;
      tracker_q[free_slot].dest <= burst_i.dest;
      tracker_q[free_slot].row <= row_i;
      tracker_q[free_slot].source_word <= burst_i.source_word;
      tracker_q[free_slot].unit <= unit_i;
      tracker_q[free_slot].index <= burst_i.index;
      tracker_q[free_slot].hist_part <= burst_i.hist_part;
    end
  end

  // Errors
  logic fault_valid_d, fault_valid_q;
  logic [NumCtx-1:0] stale_error_q;
  fault_t fault_d, fault_q;

  assign fault_valid_d = r_pop && is_data && !stale && error;
  assign fault_d = '{
          ctx: entry.ctx,
          epoch: entry.epoch,
          cause: resp_cause(r.resp),
          addr: entry.addr
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      stale_error_q <= '0;
    end else begin
      fault_valid_q <= fault_valid_d;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        stale_error_q[ctx] <= r_pop && stale && error && !failed_q[r.id.slot] &&
            entry.ctx == ctx_t'(ctx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fault_q <= fault_d;
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;
  assign stale_error_o = stale_error_q;

  // Checks
  `FN_ASSERT(issue_needs_room_a, issue_i |-> issue_ready_o)
  `FN_ASSERT(issue_has_beats_a, issue_i |-> burst_i.beats inside {[1 : LpBurstBeats]})
  `FN_ASSERT(beat_has_tracker_a, r_valid |-> valid_q[r.id.slot])
  `FN_ASSERT(beat_id_matches_a, r_valid |-> r.id.ctx == entry.ctx && r.id.client == entry.client)
  `FN_ASSERT(queued_beat_in_fifo_a, lane_busy_o != '0 |-> lane_valid_o)
  `FN_ASSERT_KNOWN(r_valid_known_a, rsp_i.r_valid)
  `FN_ASSERT_KNOWN(ar_ready_known_a, rsp_i.ar_ready)
  `FN_COVER(old_beat_dropped_c, lane_pop && lane_head.beat.write && !lane_o.write)
  `FN_COVER(interleaved_beats_c, r_pop && !r.last ##1 r_pop && $changed(r.id))

endmodule
