// Squash properties of the decompressor's NMS read manager

`include "fn_assert.svh"

module fn_vqdec_rd_squash_props
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input nm_rd_req_t                   m_axi_nm_req_o,
    input nm_rd_rsp_t                   m_axi_nm_rsp_i,
    input epoch_t     [     NumCtx-1:0] epoch_i,
    input logic       [     NumCtx-1:0] abort_i,
    input logic                         issue,
    input ctx_t                         pick,
    input logic       [   TrackerW-1:0] free_slot,
    input tracker_t   [NumTrackers-1:0] trackers_q,
    input logic                         r_pop,
    input nm_r_t                        r,
    input logic                         fifo_write,
    input logic                         fifo_write_o,
    input logic       [            1:0] lane_push,
    input logic       [            1:0] lane_load,
    input copy_word_t [            1:0] lane_head,
    input logic       [            1:0] spad_wr_valid_o,
    input copy_word_t [            1:0] out_q,
    input logic       [     NumCtx-1:0] lane_busy_o,
    input logic                         fault_valid_o
);

  // Trackers from their issue to the pop of their last beat, and whether their context was
  // aborted since
  logic [NumTrackers-1:0] tracked_q, aborted_q;
  logic [TrackerW-1:0] slot;
  tracker_t beat_entry;
  logic old, dropped, old_q, dropped_q;
  logic issued_q, recorded_q;
  logic [TrackerW-1:0] issued_slot_q, recorded_slot_q;
  ctx_t issued_ctx_q, recorded_ctx_q;
  epoch_t issued_epoch_q, recorded_epoch_q;
  ctx_t [NumTrackers-1:0] tracker_ctx;

  assign slot = r.id[TrackerW-1:0];
  assign beat_entry = trackers_q[slot];
  assign old = r_pop && (aborted_q[slot] || beat_entry.epoch != epoch_i[beat_entry.ctx]);
  // A beat that meets the abort of its context is dropped as well
  assign dropped = old || (r_pop && abort_i[beat_entry.ctx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= '0;
      aborted_q <= '0;
      old_q <= 1'b0;
      dropped_q <= 1'b0;
      issued_q <= 1'b0;
      recorded_q <= 1'b0;
    end else begin
      for (int index = 0; index < NumTrackers; index++) begin
        if (tracked_q[index] && abort_i[tracker_ctx[index]]) aborted_q[index] <= 1'b1;
      end
      if (r_pop && r.last) tracked_q[slot] <= 1'b0;
      if (issue) begin
        tracked_q[free_slot] <= 1'b1;
        aborted_q[free_slot] <= 1'b0;
      end
      old_q <= old;
      dropped_q <= dropped;
      issued_q <= issue;
      recorded_q <= issued_q;
    end
  end

  // The tracker is written in the cycle after the issue, so in that cycle its context comes from
  // the issue and not from the tracker
  always_comb begin
    for (int index = 0; index < NumTrackers; index++) begin
      tracker_ctx[index] = issued_q && issued_slot_q == TrackerW'(index) ? issued_ctx_q :
          trackers_q[index].ctx;
    end
  end

  // The tracker of the burst issued two cycles ago holds its context and epoch
  logic recorded;
  assign recorded = trackers_q[recorded_slot_q].ctx == recorded_ctx_q &&
      trackers_q[recorded_slot_q].epoch == recorded_epoch_q;

  always_ff @(posedge clk_i) begin
    issued_slot_q <= free_slot;
    issued_ctx_q <= pick;
    issued_epoch_q <= epoch_i[pick];
    recorded_slot_q <= issued_slot_q;
    recorded_ctx_q <= issued_ctx_q;
    recorded_epoch_q <= issued_epoch_q;
  end

`ifdef FORMAL
  // IDs on the bus, from the AR handshake to the R handshake of the last beat
  logic started_q = 1'b0;
  logic ar_sent, last_taken;
  logic [NumTrackers-1:0] outstanding_q;

  assign ar_sent = m_axi_nm_req_o.ar_valid && m_axi_nm_rsp_i.ar_ready;
  assign last_taken = m_axi_nm_rsp_i.r_valid && m_axi_nm_req_o.r_ready && m_axi_nm_rsp_i.r.last;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (last_taken) outstanding_q[m_axi_nm_rsp_i.r.id[TrackerW-1:0]] <= 1'b0;
      if (ar_sent) outstanding_q[m_axi_nm_req_o.ar.id[TrackerW-1:0]] <= 1'b1;
    end
  end

  // The memory answers only IDs it was given
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!m_axi_nm_rsp_i.r_valid || (outstanding_q[m_axi_nm_rsp_i.r.id[TrackerW-1:0]]
                                          && m_axi_nm_rsp_i.r.id[NmIdW-1:TrackerW] == '0));
    end
  end

  // Proof form
  always_comb begin
    if (rst_ni) begin
      old_beat_no_fifo_write_i : assert (!(old && fifo_write));
      dropped_beat_no_fifo_place_i : assert (!(dropped_q && fifo_write_o));
      old_beat_no_copy_i : assert (!(dropped && lane_push != '0));
      old_beat_no_fault_i : assert (!(old_q && fault_valid_o));
      tracker_records_issue_i : assert (!recorded_q || recorded);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      if (rst_ni) begin
        copy_word_current_i :
        assert (!lane_load[lane] || lane_head[lane].epoch == epoch_i[lane_head[lane].ctx]);
        shown_word_busy_i : assert (!spad_wr_valid_o[lane] || lane_busy_o[out_q[lane].ctx]);
      end
    end
  end
`else
  // Simulation form
  `FN_ASSERT(old_beat_no_fifo_write_a, old |-> !fifo_write)
  `FN_ASSERT(dropped_beat_no_fifo_place_a, dropped |=> !fifo_write_o)
  `FN_ASSERT(old_beat_no_copy_a, dropped |-> lane_push == '0)
  `FN_ASSERT(old_beat_no_fault_a, old |=> !fault_valid_o)
  `FN_ASSERT(tracker_records_issue_a, recorded_q |-> recorded)
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    `FN_ASSERT(copy_word_current_a,
               lane_load[lane] |-> lane_head[lane].epoch == epoch_i[lane_head[lane].ctx])
    `FN_ASSERT(shown_word_busy_a, spad_wr_valid_o[lane] |-> lane_busy_o[out_q[lane].ctx])
  end
`endif

endmodule

bind fn_vqdec_rd fn_vqdec_rd_squash_props u_fn_vqdec_rd_squash_props (.*);
