// Squash properties of one LPDDR read manager

`include "fn_assert.svh"

module fn_dma_rd_port_squash_props
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_dma_pkg::*;
#(
    localparam int unsigned LanePointerW = $clog2(LaneDepth),
    localparam int unsigned LaneCountW   = $clog2(LaneDepth + 1),
    localparam int unsigned LaneEntryW   = $bits(epoch_t) + $bits(lane_beat_t)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           issue_ready_o,
    input logic                           issue_i,
    input rd_burst_t                      burst_i,
    input lp_rd_req_t                     req_o,
    input lp_rd_rsp_t                     rsp_i,
    input logic                           r_ready_o,
    input epoch_t      [      NumCtx-1:0] epoch_i,
    input logic        [      NumCtx-1:0] abort_i,
    input logic        [       SlotW-1:0] free_slot,
    input logic                           r_pop,
    input lp_r_t                          r,
    input logic                           is_direct,
    input lane_beat_t                     lane_beat,
    input logic                           lane_push,
    input logic                           lane_pop,
    input logic                           lane_valid_o,
    input lane_beat_t                     lane_o,
    input logic        [      NumCtx-1:0] lane_busy_o,
    input logic                           fault_valid_o,
    input rd_tracker_t [SlotsPerPort-1:0] tracker_q,
    input logic        [SlotsPerPort-1:0] valid_q,
    input logic        [SlotsPerPort-1:0] stale_q,

    // Lane FIFO and its count per context
    input logic [LaneCountW-1:0] lane_count,
    input logic [LanePointerW-1:0] lane_read_pointer,
    input logic [LanePointerW-1:0] lane_write_pointer,
    input logic [LaneEntryW-1:0] lane_storage[LaneDepth],
    input logic [NumCtx-1:0][LaneCountW-1:0] queued_count
);

  // Trackers from their issue to the pop of their last beat, and whether their context was
  // aborted since. A tracker holds the client, context and epoch of its burst from the cycle after
  // its issue, and a tracker that is in use is never issued again (fn_dma_rd_port.sby).
  logic [SlotsPerPort-1:0] tracked_q, aborted_q;
  rd_tracker_t beat_entry;
  logic old, current, old_q;
  logic issued_q;
  logic [SlotW-1:0] issued_slot_q;
  rd_burst_t issued_burst_q;

  assign beat_entry = tracker_q[r.id.slot];
  assign old = r_pop && beat_entry.client == ClientData &&
      (aborted_q[r.id.slot] || beat_entry.epoch != epoch_i[beat_entry.ctx]);
  assign current = r_pop && beat_entry.client == ClientData && !aborted_q[r.id.slot] &&
      beat_entry.epoch == epoch_i[beat_entry.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= '0;
      aborted_q <= '0;
      old_q <= 1'b0;
      issued_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < SlotsPerPort; slot++) begin
        if (tracked_q[slot] && abort_i[tracker_q[slot].ctx]) aborted_q[slot] <= 1'b1;
      end
      if (r_pop && r.last) tracked_q[r.id.slot] <= 1'b0;
      if (issue_i) begin
        tracked_q[free_slot] <= 1'b1;
        aborted_q[free_slot] <= 1'b0;
      end
      old_q <= old;
      issued_q <= issue_i;
    end
  end

  // The tracker of the burst issued last cycle holds its client, context and epoch
  logic recorded;
  assign recorded = tracker_q[issued_slot_q].client == issued_burst_q.client &&
      tracker_q[issued_slot_q].ctx == issued_burst_q.ctx &&
      tracker_q[issued_slot_q].epoch == issued_burst_q.epoch;

  always_ff @(posedge clk_i) begin
    issued_slot_q  <= free_slot;
    issued_burst_q <= burst_i;
  end

  // Shadow of the lane FIFO
  logic [NumCtx-1:0] touched, queued_for_write;
  logic contract_kept, head_queued, head_old, head_current;
  logic pointers_mirrored, occupancy_mirrored, entries_mirrored, count_mirrored;
  logic epoch_seen;

  fn_squash_queue_shadow #(
      .DEPTH(LaneDepth)
  ) u_lane_shadow (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .epoch_i              (epoch_i),
      .abort_i              (abort_i),
      .push_i               (lane_push),
      .push_write_i         (lane_beat.write),
      .push_old_i           (old),
      .push_ctx_i           (lane_beat.ctx),
      .pop_i                (lane_pop),
      .outside_old_i        ('0),
      .touched_o            (touched),
      .queued_write_o       (queued_for_write),
      .contract_kept_o      (contract_kept),
      .head_valid_o         (head_queued),
      .head_old_o           (head_old),
      .head_current_o       (head_current),
      .queue_read_pointer_i (lane_read_pointer),
      .queue_write_pointer_i(lane_write_pointer),
      .queue_count_i        (lane_count),
      .queue_storage_i      (lane_storage),
      .queue_write_count_i  (queued_count),
      .pointers_mirrored_o  (pointers_mirrored),
      .occupancy_mirrored_o (occupancy_mirrored),
      .entries_mirrored_o   (entries_mirrored),
      .count_mirrored_o     (count_mirrored),
      .epoch_last_o         (),
      .epoch_seen_o         (epoch_seen),
      .contract_was_kept_o  ()
  );

  // Trackers as the port keeps them
  logic [SlotsPerPort-1:0] flags_mirrored;

  always_comb begin
    for (int slot = 0; slot < SlotsPerPort; slot++) begin
      flags_mirrored[slot] = tracker_q[slot].client != ClientData ||
          aborted_q[slot] == stale_q[slot];
    end
  end

`ifdef FORMAL
  // IDs on the bus, from the AR handshake to the R handshake of the last beat
  logic started_q = 1'b0;
  logic ar_sent, last_taken;
  logic   [SlotsPerPort-1:0] outstanding_q;
  lp_id_t [SlotsPerPort-1:0] sent_id_q;

  assign ar_sent = req_o.ar_valid && rsp_i.ar_ready;
  assign last_taken = rsp_i.r_valid && r_ready_o && rsp_i.r.last;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (ar_sent) sent_id_q[req_o.ar.id.slot] <= req_o.ar.id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (last_taken) outstanding_q[rsp_i.r.id.slot] <= 1'b0;
      if (ar_sent) outstanding_q[req_o.ar.id.slot] <= 1'b1;
    end
  end

  // The generator issues only into room, and the memory answers only IDs it was given
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!issue_i || issue_ready_o);
      assume (!rsp_i.r_valid || (outstanding_q[rsp_i.r.id.slot]
                                 && rsp_i.r.id == sent_id_q[rsp_i.r.id.slot]));
    end
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      old_beat_not_written_i : assert (!(old && is_direct && lane_beat.write));
      current_beat_written_i : assert (!(current && is_direct && !lane_beat.write));
      old_beat_no_fault_i : assert (!(old_q && fault_valid_o));
      tracker_records_issue_i : assert (!issued_q || recorded);
    end
  end

  // Beats in the lane FIFO, proved by induction in a job of its own (fn_dma_rd_port_lanes.sby)
`ifdef FN_QUEUED_PROOF
  always_comb begin
    if (rst_ni) begin
      queued_old_not_written_i : assert (!(head_old && contract_kept && lane_o.write));
      queued_current_written_i : assert (!(head_current && !lane_o.write));
      queued_beat_busy_i : assert ((queued_for_write & ~lane_busy_o) == '0);
      queue_in_step_i : assert (lane_valid_o == head_queued);
      lane_count_in_range_i : assert (lane_count <= LaneCountW'(LaneDepth));
      lane_pointers_i :
      assert (lane_write_pointer == LanePointerW'(lane_read_pointer + lane_count));
      shadow_pointers_i : assert (pointers_mirrored);
      shadow_occupancy_i : assert (occupancy_mirrored);
      shadow_entries_i : assert (entries_mirrored);
      queued_count_i : assert (count_mirrored);
      queued_after_first_cycle_i : assert (epoch_seen || lane_count == '0);
      trackers_mirrored_i : assert (tracked_q == valid_q && &flags_mirrored);
    end
  end

  always_comb begin
    if (rst_ni) begin
      queued_old_dropped_c : cover (head_old && contract_kept);
      queued_current_written_c : cover (head_current && lane_o.write);
    end
  end
`endif
`else
  // Simulation form
  `FN_ASSERT(old_beat_not_written_a, old && is_direct |-> !lane_beat.write)
  `FN_ASSERT(current_beat_written_a, current && is_direct |-> lane_beat.write)
  `FN_ASSERT(old_beat_no_fault_a, old |=> !fault_valid_o)
  `FN_ASSERT(tracker_records_issue_a, issued_q |-> recorded)
  `FN_ASSERT(queued_old_not_written_a, head_old && contract_kept |-> !lane_o.write)
  `FN_ASSERT(queued_current_written_a, head_current |-> lane_o.write)
  `FN_ASSERT(queued_beat_busy_a, (queued_for_write & ~lane_busy_o) == '0)
  `FN_ASSERT(queue_in_step_a, lane_valid_o == head_queued)
  `FN_ASSERT(lane_count_in_range_a, lane_count <= LaneCountW'(LaneDepth))
  `FN_ASSERT(lane_pointers_a, lane_write_pointer == LanePointerW'(lane_read_pointer + lane_count))
  `FN_ASSERT(shadow_pointers_a, pointers_mirrored)
  `FN_ASSERT(shadow_occupancy_a, occupancy_mirrored)
  `FN_ASSERT(shadow_entries_a, entries_mirrored)
  `FN_ASSERT(queued_count_a, count_mirrored)
  `FN_ASSERT(queued_after_first_cycle_a, epoch_seen || lane_count == '0)
  `FN_ASSERT(trackers_mirrored_a, tracked_q == valid_q && &flags_mirrored)
`endif

endmodule

bind fn_dma_rd_port fn_dma_rd_port_squash_props u_fn_dma_rd_port_squash_props (
    .*,
    .lane_read_pointer (u_lane_fifo.read_pointer_q),
    .lane_write_pointer(u_lane_fifo.write_pointer_q),
    .lane_storage      (u_lane_fifo.storage_q),
    .queued_count      ({u_queued.g_ctx[1].count_q, u_queued.g_ctx[0].count_q})
);
