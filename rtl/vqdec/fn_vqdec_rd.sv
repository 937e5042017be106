// NMS read manager of the decompressor: burst issue, 16 trackers, read beats and copy writes. The
// contexts' bursts are issued one per cycle, round robin, once a tracker is free and, for index and
// codebook bursts, once the FIFO has room for every beat, which is reserved at issue. Index and
// codebook beats go to their reserved FIFO place, and copy beats become two TB words.

`include "fn_assert.svh"

module fn_vqdec_rd
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_vqdec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output nm_rd_req_t m_axi_nm_req_o,
    input  nm_rd_rsp_t m_axi_nm_rsp_i,

    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] abort_i,

    // Bursts of the generators
    input  logic   [NumCtx-1:0] burst_valid_i,
    output logic   [NumCtx-1:0] burst_take_o,
    input  burst_t [NumCtx-1:0] burst_i,

    // Draft FIFOs
    input  logic                  draft_flush_i,
    input  logic  [IndexPtrW-1:0] index_read_i,
    input  logic  [ BookPtrW-1:0] book_read_i,
    output logic                  fifo_write_o,
    output kind_e                 fifo_kind_o,
    output logic  [IndexPtrW-2:0] fifo_position_o,
    output logic  [  NmDataW-1:0] fifo_data_o,
    output logic                  book_end_o,
    output logic  [ BookPtrW-2:0] book_end_position_o,

    // Command state per context
    output logic [NumCtx-1:0] pending_zero_o,
    output logic [NumCtx-1:0] error_o,
    output logic [NumCtx-1:0] lane_busy_o,

    // TB writes of NMSCOPY
    output logic      [1:0] spad_wr_valid_o,
    input  logic      [1:0] spad_wr_ready_i,
    output spad_req_t [1:0] spad_wr_o,
    input  logic      [1:0] spad_wr_done_i,

    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0] stale_error_o
);

  // Ready outputs stay low in reset
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Trackers
  tracker_t [NumTrackers-1:0] trackers_q;
  logic [NumTrackers-1:0] tracker_free;
  logic [TrackerW-1:0] free_slot;
  logic any_free;

  always_comb begin
    free_slot = '0;
    for (int index = NumTrackers - 1; index >= 0; index--) begin
      tracker_free[index] = !trackers_q[index].valid;
      if (!trackers_q[index].valid) free_slot = TrackerW'(index);
    end
  end
  assign any_free = |tracker_free;

  // FIFO room, reserved one cycle after issue. The free counts are registered from the
  // reservations, the reservation still on its way from the issue register and the readers'
  // pointers, so neither the pointers nor the subtraction sit in front of the issue decision. A
  // registered count misses the reservation of the burst issued in the cycle before, so no index
  // or codebook burst goes in the cycle after one went (a generator offers one burst every other
  // cycle at most). A count that misses the latest reads only understates the room.
  logic [IndexPtrW-1:0] index_reserve_q;
  logic [ BookPtrW-1:0] book_reserve_q;
  logic [IndexPtrW-1:0] index_free_q, index_coming;
  logic [BookPtrW-1:0] book_free_q, book_coming;
  logic fifo_issued_q;
  logic issue_q, issue_flush_q;
  burst_t issue_burst_q;

  assign index_coming = (issue_q && issue_burst_q.kind == KindIndex) ?
      IndexPtrW'(issue_burst_q.beats) : '0;
  assign book_coming = (issue_q && issue_burst_q.kind == KindBook) ?
      BookPtrW'(issue_burst_q.beats) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_free_q <= '0;
      book_free_q  <= '0;
    end else begin
      index_free_q <= IndexPtrW'(IndexDepth) - (index_reserve_q + index_coming - index_read_i);
      book_free_q  <= BookPtrW'(BookDepth) - (book_reserve_q + book_coming - book_read_i);
    end
  end

  // Issue
  logic [NumCtx-1:0] can_issue;
  logic ar_free, issue;
  ctx_t pick, priority_q;
  burst_t burst;
  nm_ar_t ar;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_can_issue
    logic room;
    always_comb begin
      case (burst_i[ctx].kind)
        KindIndex: room = !fifo_issued_q && index_free_q >= IndexPtrW'(burst_i[ctx].beats);
        KindBook:  room = !fifo_issued_q && book_free_q >= BookPtrW'(burst_i[ctx].beats);
        default:   room = 1'b1;
      endcase
    end
    assign can_issue[ctx] = burst_valid_i[ctx] && !abort_i[ctx] && room;
  end

  assign pick  = (can_issue[0] && can_issue[1]) ? priority_q : ctx_t'(can_issue[1]);
  assign issue = |can_issue && any_free && ar_free;
  assign burst = burst_i[pick];

  always_comb begin
    burst_take_o = '0;
    burst_take_o[pick] = issue;
  end

  // Round robin between the contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (issue) begin
      priority_q <= ~pick;
    end
  end

  // The AR channel leaves through a skid register, so the issue never waits for ar_ready
  always_comb begin
    ar = '0;
    ar.id = NmIdW'(free_slot);
    ar.addr = burst.addr;
    ar.len = 8'(burst.beats - BeatCountW'(1));
    ar.size = NmBeatSize;
    ar.burst = BurstIncr;
    ar.cache = NmCache;
    ar.prot = '0;
  end

  fn_skid #(
      .WIDTH($bits(nm_ar_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (ar_free),
      .in_data_i  (ar),
      .out_valid_o(m_axi_nm_req_o.ar_valid),
      .out_ready_i(m_axi_nm_rsp_i.ar_ready),
      .out_data_o (m_axi_nm_req_o.ar)
  );

  // The issue is registered, and the tracker's contents, the codebook walk end and the FIFO
  // reservations are written from that register one cycle later, so the issue decision drives
  // only the tracker's valid bit, the AR register and the generators. The first beat of a burst
  // comes back three cycles after its issue at the earliest.
  logic [TrackerW-1:0] issue_slot_q;
  ctx_t issue_ctx_q;
  epoch_t issue_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_flush_q <= 1'b0;
      fifo_issued_q <= 1'b0;
    end else begin
      issue_q <= issue;
      issue_flush_q <= draft_flush_i;
      fifo_issued_q <= issue && burst.kind != KindCopy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_slot_q  <= free_slot;
      issue_ctx_q   <= pick;
      issue_epoch_q <= epoch_i[pick];
      issue_burst_q <= burst;
    end
  end

  // Codebook walk ends are marked two cycles after issue, long before the beat can land
  logic book_end_q;
  logic [BookPtrW-2:0] book_end_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      book_end_q <= 1'b0;
      book_end_position_q <= '0;
    end else begin
      book_end_q <= issue_q && issue_burst_q.kind == KindBook && issue_burst_q.matrix_end &&
          !issue_flush_q && !draft_flush_i;
      book_end_position_q <=
          (BookPtrW - 1)'(book_reserve_q + BookPtrW'(issue_burst_q.beats) - BookPtrW'(1));
    end
  end

  assign book_end_o = book_end_q;
  assign book_end_position_o = book_end_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_reserve_q <= '0;
      book_reserve_q  <= '0;
    end else if (draft_flush_i) begin
      index_reserve_q <= '0;
      book_reserve_q  <= '0;
    end else if (issue_q && !issue_flush_q) begin
      if (issue_burst_q.kind == KindIndex) begin
        index_reserve_q <= index_reserve_q + IndexPtrW'(issue_burst_q.beats);
      end
      if (issue_burst_q.kind == KindBook) begin
        book_reserve_q <= book_reserve_q + BookPtrW'(issue_burst_q.beats);
      end
    end
  end

  // Read beats
  logic r_valid, r_pop;
  nm_r_t r;
  logic  r_in_ready;

  fn_skid #(
      .WIDTH($bits(nm_r_t))
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_nm_rsp_i.r_valid && enable_q),
      .in_ready_o (r_in_ready),
      .in_data_i  (m_axi_nm_rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r)
  );

  assign m_axi_nm_req_o.r_ready = r_in_ready && enable_q;

  tracker_t entry;
  logic [TrackerW-1:0] slot;
  logic stale, failed, is_copy, second_word;
  logic [1:0] lane_push;
  logic [1:0] lane_room;
  copy_word_t [1:0] lane_word;
  logic [$clog2(CopyQueueDepth+1)-1:0] lane_count[2];
  tb_addr_t beat_tb;

  assign slot = r.id[TrackerW-1:0];
  assign entry = trackers_q[slot];
  assign stale = entry.stale || entry.epoch != epoch_i[entry.ctx];
  assign failed = r.resp inside {RespSlverr, RespDecerr};
  assign is_copy = entry.kind == KindCopy;
  assign lane_room[0] = 32'(lane_count[0]) < CopyQueueDepth;
  assign lane_room[1] = 32'(lane_count[1]) < CopyQueueDepth;
  assign r_pop = r_valid && (!is_copy || stale || &lane_room);
  assign second_word = !(r.last && entry.half_last);
  assign beat_tb = entry.tb_addr + (tb_addr_t'(entry.beat) << 1);

  // FIFO writes, registered to keep the place decode apart from the tracker lookup
  logic fifo_write, fifo_write_q;
  kind_e fifo_kind_q;
  logic [IndexPtrW-2:0] fifo_position_q;
  logic [NmDataW-1:0] fifo_data_q;

  assign fifo_write = r_pop && !is_copy && !stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write_q <= 1'b0;
      fifo_kind_q <= KindIndex;
      fifo_position_q <= '0;
    end else begin
      fifo_write_q <= fifo_write && !abort_i[entry.ctx];
      fifo_kind_q <= entry.kind;
      fifo_position_q <= entry.position + (IndexPtrW - 1)'(entry.beat);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_write) fifo_data_q <= r.data;
  end

  assign fifo_write_o = fifo_write_q;
  assign fifo_kind_o = fifo_kind_q;
  assign fifo_position_o = fifo_position_q;
  assign fifo_data_o = fifo_data_q;

  // Tracker updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trackers_q <= '0;
    end else begin
      for (int index = 0; index < NumTrackers; index++) begin
        if (abort_i[trackers_q[index].ctx]) begin
          trackers_q[index].stale <= 1'b1;
        end
      end
      if (r_pop) begin
        trackers_q[slot].beat <= entry.beat + TrackerW'(1);
        if (failed) trackers_q[slot].error <= 1'b1;
        if (r.last) trackers_q[slot].valid <= 1'b0;
      end
      if (issue_q) begin
        trackers_q[issue_slot_q] <= '{
            valid: 1'b1,
            stale: abort_i[issue_ctx_q],
            error: 1'b0,
            ctx: issue_ctx_q,
            epoch: issue_epoch_q,
            kind: issue_burst_q.kind,
            addr: issue_burst_q.addr,
            position:
            issue_burst_q.kind
            ==
            KindBook
            ?
            (IndexPtrW - 1)'(book_reserve_q[BookPtrW-2:0])
            :
            index_reserve_q[IndexPtrW-2:0],
            tb_addr: issue_burst_q.tb_addr,
            half_last: issue_burst_q.half_last,
            beat: '0,
            last_beat: TrackerW'(issue_burst_q.beats - BeatCountW'(1))
        };
      end
      if (issue) trackers_q[free_slot].valid <= 1'b1;
    end
  end

  // Errors: the first of each context and epoch faults it, errors of old bursts are counted
  logic [NumCtx-1:0] error_q;
  logic fault_valid_q;
  logic [NumCtx-1:0] stale_error_q;
  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q <= '0;
      stale_error_q <= '0;
    end else begin
      fault_valid_q <= 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        stale_error_q[ctx] <= r_pop && failed && stale && !entry.error && entry.ctx == ctx_t'(ctx);
      end
      if (r_pop && failed && !stale && !error_q[entry.ctx]) begin
        fault_valid_q <= 1'b1;
        fault_q <= '{
            ctx: entry.ctx,
            epoch: entry.epoch,
            cause: r.resp == RespSlverr ? FaultAxiSlverr : FaultAxiDecerr,
            addr: entry.addr
        };
      end
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (abort_i[ctx]) begin
          error_q[ctx] <= 1'b0;
        end else if (r_pop && failed && !stale && entry.ctx == ctx_t'(ctx)) begin
          error_q[ctx] <= 1'b1;
        end
      end
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;
  assign stale_error_o = stale_error_q;
  assign error_o = error_q;

  // Copy words, one queue per write lane
  logic [1:0] lane_out_valid, lane_out_pop, lane_load, lane_drop;
  copy_word_t [1:0] lane_head;
  logic [1:0] out_valid_q, out_stale_q;
  copy_word_t [1:0] out_q;
  logic [1:0] lane_taken, written;
  ctx_t [1:0] written_ctx;
  logic [1:0][NumCtx-1:0] unwritten;

  // A beat that meets the abort of its context is dropped here too, so the drop does not rely on
  // the epoch changing in the abort cycle
  assign lane_push[0] = r_pop && is_copy && !stale && !abort_i[entry.ctx];
  assign lane_push[1] = lane_push[0] && second_word;
  assign lane_word[0] = '{
          ctx: entry.ctx,
          epoch: entry.epoch,
          addr: SpadTbBase + spad_addr_t'(beat_tb),
          data: r.data[WordW-1:0]
      };
  assign lane_word[1] = '{
          ctx: entry.ctx,
          epoch: entry.epoch,
          addr: SpadTbBase + spad_addr_t'(tb_addr_t'(beat_tb + tb_addr_t'(1))),
          data: r.data[NmDataW-1:WordW]
      };

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    fn_vqdec_queue #(
        .WIDTH($bits(copy_word_t)),
        .DEPTH(CopyQueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lane_push[lane]),
        .in_ready_o (),
        .in_data_i  (lane_word[lane]),
        .out_valid_o(lane_out_valid[lane]),
        .out_ready_i(lane_out_pop[lane]),
        .out_data_o (lane_head[lane]),
        .count_o    (lane_count[lane])
    );

    // Words of an aborted epoch leave the queue unwritten
    assign lane_drop[lane] = lane_out_valid[lane] &&
        lane_head[lane].epoch != epoch_i[lane_head[lane].ctx];
    assign lane_taken[lane] = out_valid_q[lane] && spad_wr_ready_i[lane];
    assign lane_load[lane] = lane_out_valid[lane] && !lane_drop[lane] &&
        (!out_valid_q[lane] || spad_wr_ready_i[lane]);
    assign lane_out_pop[lane] = lane_drop[lane] || lane_load[lane];

    // A word shown on the lane stays until taken, also after an abort
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[lane] <= 1'b0;
        out_stale_q[lane] <= 1'b0;
        out_q[lane] <= '0;
      end else begin
        if (lane_load[lane]) begin
          out_valid_q[lane] <= 1'b1;
          out_stale_q[lane] <= abort_i[lane_head[lane].ctx];
          out_q[lane] <= lane_head[lane];
        end else begin
          if (lane_taken[lane]) out_valid_q[lane] <= 1'b0;
          if (abort_i[out_q[lane].ctx]) out_stale_q[lane] <= 1'b1;
        end
      end
    end

    assign spad_wr_valid_o[lane] = out_valid_q[lane];
    assign spad_wr_o[lane] = '{write: 1'b1, addr: out_q[lane].addr, wdata: out_q[lane].data};

    // Words taken by the scratchpad wait here, with their context, until it reports them written.
    // At most three wait. An abort of their context marks them stale, so they count no more.
    logic [UnwrittenDepth-1:0] track_valid_q, track_stale_q;
    ctx_t [UnwrittenDepth-1:0] track_ctx_q;
    logic [1:0] track_head_q, track_tail_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        track_valid_q <= '0;
        track_stale_q <= '0;
        track_ctx_q   <= '0;
        track_head_q  <= '0;
        track_tail_q  <= '0;
      end else begin
        for (int place = 0; place < UnwrittenDepth; place++) begin
          if (abort_i[track_ctx_q[place]]) track_stale_q[place] <= 1'b1;
        end
        if (spad_wr_done_i[lane]) begin
          track_valid_q[track_head_q] <= 1'b0;
          track_head_q <= track_head_q + 1'b1;
        end
        if (lane_taken[lane]) begin
          track_valid_q[track_tail_q] <= 1'b1;
          track_stale_q[track_tail_q] <= out_stale_q[lane] || abort_i[out_q[lane].ctx];
          track_ctx_q[track_tail_q] <= out_q[lane].ctx;
          track_tail_q <= track_tail_q + 1'b1;
        end
      end
    end

    assign written[lane] = spad_wr_done_i[lane] && !track_stale_q[track_head_q];
    assign written_ctx[lane] = track_ctx_q[track_head_q];
    for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_unwritten
      always_comb begin
        unwritten[lane][ctx] = 1'b0;
        for (int place = 0; place < UnwrittenDepth; place++) begin
          if (track_valid_q[place] && track_ctx_q[place] == ctx_t'(ctx)) begin
            unwritten[lane][ctx] = 1'b1;
          end
        end
      end
    end

    `FN_ASSERT(done_expected_a, spad_wr_done_i[lane] |-> track_valid_q[track_head_q])
    `FN_ASSERT(track_room_a,
               lane_taken[lane] |-> !track_valid_q[track_tail_q] ||
                                 spad_wr_done_i[lane] && track_head_q == track_tail_q)
  end

  // Words of each context's command not yet in place
  logic [NumCtx-1:0][PendingW-1:0] pending_q;

  // Words of an issued burst are added one cycle later, to keep the issue decision and the adder
  // in separate cycles
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_pending
    localparam ctx_t Ctx = ctx_t'(ctx);
    logic [PendingW-1:0] added, removed;
    logic added_valid_q;
    logic [BeatCountW:0] added_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        added_valid_q <= 1'b0;
        added_q <= '0;
      end else begin
        added_valid_q <= issue && pick == Ctx && !abort_i[ctx];
        added_q <= (BeatCountW + 1)'({burst.beats, 1'b0} - (BeatCountW + 1)'(burst.half_last));
      end
    end

    always_comb begin
      added   = added_valid_q ? PendingW'(added_q) : '0;
      removed = '0;
      if (fifo_write && entry.ctx == Ctx) removed = PendingW'(2);
      for (int lane = 0; lane < 2; lane++) begin
        if (written[lane] && written_ctx[lane] == Ctx) begin
          removed = removed + PendingW'(1);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[ctx] <= '0;
      end else if (abort_i[ctx]) begin
        pending_q[ctx] <= '0;
      end else begin
        pending_q[ctx] <= pending_q[ctx] + added - removed;
      end
    end

    assign pending_zero_o[ctx] = pending_q[ctx] == '0 && !added_valid_q;
    `FN_ASSERT(pending_no_underflow_a, !abort_i[ctx] |-> pending_q[ctx] + added >= removed)
    assign lane_busy_o[ctx] = (out_valid_q[0] && out_q[0].ctx == Ctx) ||
        (out_valid_q[1] && out_q[1].ctx == Ctx) || unwritten[0][ctx] || unwritten[1][ctx];
  end

  // Checks
  `FN_ASSERT(beat_has_tracker_a, r_valid |-> entry.valid)
  `FN_ASSERT(issue_to_free_tracker_a, issue |-> !trackers_q[free_slot].valid)
  `FN_ASSERT(last_beat_count_a, r_valid |-> r.last == (entry.beat == entry.last_beat))
  `FN_ASSERT(index_room_a, index_reserve_q - index_read_i <= IndexPtrW'(IndexDepth))
  `FN_ASSERT(
      free_counts_safe_a,
      index_free_q <= IndexPtrW'(IndexDepth) - (index_reserve_q + index_coming - index_read_i) && book_free_q <= BookPtrW'(BookDepth) - (book_reserve_q + book_coming - book_read_i) || fifo_issued_q)
  `FN_ASSERT(book_room_a, book_reserve_q - book_read_i <= BookPtrW'(BookDepth))
  `FN_ASSERT_HANDSHAKE(ar_handshake_a, m_axi_nm_req_o.ar_valid, m_axi_nm_rsp_i.ar_ready,
                       m_axi_nm_req_o.ar)
  `FN_ASSERT_HANDSHAKE(lane0_handshake_a, spad_wr_valid_o[0], spad_wr_ready_i[0], spad_wr_o[0])
  `FN_ASSERT_HANDSHAKE(lane1_handshake_a, spad_wr_valid_o[1], spad_wr_ready_i[1], spad_wr_o[1])
  `FN_ASSERT(lane_room_kept_a, lane_push[0] |-> 32'(lane_count[0]) < CopyQueueDepth)
  `FN_ASSERT_KNOWN(r_valid_known_a, m_axi_nm_rsp_i.r_valid)
  `FN_ASSERT_KNOWN(ar_ready_known_a, m_axi_nm_rsp_i.ar_ready)
  `FN_COVER(both_contexts_offer_c, &can_issue)
  `FN_COVER(stale_beat_c, r_pop && stale)

endmodule
