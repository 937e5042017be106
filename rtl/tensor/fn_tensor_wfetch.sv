// Weight read-ahead from the WB and KVB rings over four scratchpad lanes.
// Word q of a stream always goes to lane q mod 4 and its own FIFO, so each lane runs on its
// own grants and the issue stage rebuilds the order by rotating the lane heads. We read only
// words below the landed pointer and within the stream of the command at our slot pointer.

`include "fn_assert.svh"

module fn_tensor_wfetch
  import fn_pkg::*;
  import fn_tensor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  matmul_t   [NumSlots-1:0] slots_i,
    input  slot_ptr_t                alloc_ptr_i,
    input  logic      [NumSlots-1:0] slot_aborted_i,
    output logic                     done_valid_o,
    output slot_t                    done_slot_o,

    input ring_ptr_t              wb_landed_i,
    input ring_ptr_t [NumCtx-1:0] kvb_landed_i,
    input logic      [NumCtx-1:0] ring_reset_i,

    output logic      [WeightReadLanes-1:0] spad_valid_o,
    input  logic      [WeightReadLanes-1:0] spad_ready_i,
    output spad_req_t [WeightReadLanes-1:0] spad_o,
    input  logic      [WeightReadLanes-1:0] spad_rsp_valid_i,
    input  spad_rsp_t [WeightReadLanes-1:0] spad_rsp_i,

    output word_t [WeightReadLanes-1:0] head_o,
    output slot_t [WeightReadLanes-1:0] head_slot_o,
    output logic  [WeightReadLanes-1:0] head_valid_o,
    input  logic  [WeightReadLanes-1:0] pop_i
);

  localparam int unsigned LaneBits = $clog2(WeightReadLanes);
  localparam int unsigned RowW = RingPtrW - LaneBits;

  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    slot_t slot;
    word_t data;
  } lane_entry_t;

  slot_ptr_t slot_d, slot_q;
  slot_t slot;
  logic active_d, active_q;
  logic loading_d, loading_q;
  ring_ptr_t base_d, base_q;
  ring_ptr_t total_d, total_q;
  // Each lane keeps only the row of its next word, because the word's low bits are the lane
  row_t [WeightReadLanes-1:0] row_d, row_q;
  ring_ptr_t [WeightReadLanes-1:0] next_ptr;
  ring_ptr_t end_d, end_q;
  ring_t ring_d, ring_q;
  logic [WeightReadLanes-1:0][LaneCountW-1:0] outstanding_d, outstanding_q;
  logic [WeightReadLanes-1:0] presented_d, presented_q;
  ring_ptr_t [NumRings-1:0] fetch_ptr_d, fetch_ptr_q;
  ring_ptr_t [NumRings-1:0] landed_q;
  logic [NumRings-1:0] ring_reset;

  logic [WeightReadLanes-1:0][LaneCountW-1:0] lane_count;
  logic [WeightReadLanes-1:0] lane_in_ready;
  logic [WeightReadLanes-1:0] lane_left, lane_room, request, accepted;
  // The slot record serves every unit, and each reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  matmul_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aborted, start, finish;

  assign slot = slot_q[SlotW-1:0];
  assign job = slots_i[slot];
  assign aborted = slot_aborted_i[slot];

  // Ring resets: context 0 owns WB and its KVB half
  always_comb begin
    ring_reset = '0;
    ring_reset[0] = ring_reset_i[0];
    for (int c = 0; c < NumCtx; c++) begin
      ring_reset[1+c] = ring_reset_i[c];
    end
  end

  // Landed watermarks, registered once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      landed_q[0] <= wb_landed_i;
      for (int c = 0; c < NumCtx; c++) begin
        landed_q[1+c] <= kvb_landed_i[c];
      end
    end
  end

  // Lane requests
  always_comb begin
    for (int lane = 0; lane < WeightReadLanes; lane++) begin
      next_ptr[lane] = {row_q[lane], LaneBits'(lane)};
      lane_left[lane] = ptr_before(next_ptr[lane], end_q);
      lane_room[lane] = LaneCountW'(outstanding_q[lane] + lane_count[lane]) <
          LaneCountW'(LaneFifoDepth);
      request[lane] = presented_q[lane] || (active_q && !aborted && lane_left[lane] && ptr_before(
                                            next_ptr[lane], landed_q[ring_q]) && lane_room[lane]);
      accepted[lane] = request[lane] && spad_ready_i[lane];
      spad_valid_o[lane] = request[lane];
      spad_o[lane].write = 1'b0;
      spad_o[lane].wdata = '0;
      if (ring_q == '0) begin
        spad_o[lane].addr = SpadWbBase | spad_addr_t'(next_ptr[lane][WbIndexW-1:0]);
      end else begin
        spad_o[lane].addr = SpadKvbBase |
            spad_addr_t'({ctx_t'(ring_q - 1'b1), next_ptr[lane][KvbIndexW-1:0]});
      end
    end
  end

  // Slot walk
  always_comb begin
    slot_d = slot_q;
    active_d = active_q;
    loading_d = 1'b0;
    base_d = base_q;
    total_d = total_q;
    row_d = row_q;
    end_d = end_q;
    ring_d = ring_q;
    fetch_ptr_d = fetch_ptr_q;
    start = 1'b0;
    finish = 1'b0;

    if (!active_q && !loading_q && slot_q != alloc_ptr_i) begin
      if (job.has_ring && !aborted) begin
        start = 1'b1;
      end else begin
        finish = 1'b1;
      end
    end

    // The stream base is latched a cycle ahead of the adds that use it
    if (start) begin
      loading_d = 1'b1;
      ring_d = job.ring;
      base_d = fetch_ptr_q[job.ring];
      total_d = job.total_words;
    end

    if (loading_q) begin
      active_d = 1'b1;
      end_d = base_q + total_q;
      // A lane below the lane of the base word starts on the next row
      for (int lane = 0; lane < WeightReadLanes; lane++) begin
        row_d[lane] = base_q[RingPtrW-1:LaneBits] + RowW'(LaneBits'(lane) < base_q[LaneBits-1:0]);
      end
    end

    for (int lane = 0; lane < WeightReadLanes; lane++) begin
      if (accepted[lane]) begin
        row_d[lane] = row_q[lane] + 1'b1;
      end
    end

    // Responses must be home before the slot changes, so every FIFO entry carries our slot
    if (active_q && (aborted || lane_left == '0) && presented_q == '0 && outstanding_q == '0) begin
      finish   = 1'b1;
      active_d = 1'b0;
      if (!aborted) begin
        fetch_ptr_d[ring_q] = end_q;
      end
    end

    if (finish) begin
      slot_d = slot_q + 1'b1;
    end

    for (int ring = 0; ring < NumRings; ring++) begin
      if (ring_reset[ring]) begin
        fetch_ptr_d[ring] = '0;
      end
    end
  end

  assign done_valid_o = finish;
  assign done_slot_o  = slot;

  always_comb begin
    for (int lane = 0; lane < WeightReadLanes; lane++) begin
      presented_d[lane] = request[lane] && !spad_ready_i[lane];
      outstanding_d[lane] = outstanding_q[lane] + LaneCountW'(accepted[lane]) -
          LaneCountW'(spad_rsp_valid_i[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      active_q <= 1'b0;
      loading_q <= 1'b0;
      base_q <= '0;
      total_q <= '0;
      row_q <= '0;
      end_q <= '0;
      ring_q <= '0;
      outstanding_q <= '0;
      presented_q <= '0;
      fetch_ptr_q <= '0;
    end else begin
      slot_q <= slot_d;
      active_q <= active_d;
      loading_q <= loading_d;
      base_q <= base_d;
      total_q <= total_d;
      row_q <= row_d;
      end_q <= end_d;
      ring_q <= ring_d;
      outstanding_q <= outstanding_d;
      presented_q <= presented_d;
      fetch_ptr_q <= fetch_ptr_d;
    end
  end

  // Lane FIFOs
  for (genvar lane = 0; lane < WeightReadLanes; lane++) begin : g_lane
    lane_entry_t in_entry, out_entry;
    assign in_entry.slot = slot;
    assign in_entry.data = spad_rsp_i[lane].rdata;

    fn_fifo #(
        .WIDTH($bits(lane_entry_t)),
        .DEPTH(LaneFifoDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (spad_rsp_valid_i[lane]),
        .in_ready_o (lane_in_ready[lane]),
        .in_data_i  (in_entry),
        .out_valid_o(head_valid_o[lane]),
        .out_ready_i(pop_i[lane]),
        .out_data_o (out_entry),
        .count_o    (lane_count[lane])
    );

    assign head_o[lane] = out_entry.data;
    assign head_slot_o[lane] = out_entry.slot;
  end

  // Checks
  for (genvar lane = 0; lane < WeightReadLanes; lane++) begin : g_checks
    `FN_ASSERT(response_has_room_a, spad_rsp_valid_i[lane] |-> lane_in_ready[lane])
    `FN_ASSERT(response_expected_a, spad_rsp_valid_i[lane] |-> outstanding_q[lane] != '0)
    `FN_ASSERT(pop_has_data_a, pop_i[lane] |-> head_valid_o[lane])
    `FN_ASSERT_HANDSHAKE(request_a, spad_valid_o[lane], spad_ready_i[lane], spad_o[lane])
  end
  `FN_ASSERT(ring_known_a, active_q |-> ring_q < RingW'(NumRings))
  `FN_COVER(lane_stalled_c, active_q && request != '0 && spad_ready_i != '1)

endmodule
