// Fault unit: collects faults from the scheduler, the DMA, the decompressor, the speculation
// controller, the host and its own watchdogs, drops those of old epochs and turns the rest into one
// abort per context. The first event of an abort is recorded in FAULT_INFO and FAULT_ADDR, and
// events that arrive while it is in progress merge into it.

`include "fn_assert.svh"

module fn_fault
  import fn_pkg::*;
  import fn_fault_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Run and context state
    input logic                run_start_i,
    input epoch_t [NumCtx-1:0] epoch_i,
    input logic   [NumCtx-1:0] squash_done_i,
    input logic   [NumCtx-1:0] ctx_has_work_i,
    input logic   [NumCtx-1:0] ctx_progress_i,

    // Direct registers
    input logic [NumCtx-1:0][ WdogW-1:0] wdog_limit_i,
    input logic [NumCtx-1:0][RetryW-1:0] retry_budget_i,

    // Fault sources
    input logic                        sched_fault_valid_i,
    input fault_t                      sched_fault_i,
    input logic                        dma_fault_valid_i,
    input fault_t                      dma_fault_i,
    input logic      [NumCtx-1:0][1:0] dma_stale_errors_i,
    input logic                        nms_fault_valid_i,
    input fault_t                      nms_fault_i,
    input logic      [NumCtx-1:0]      nms_stale_error_i,
    input logic                        hist_fault_valid_i,
    input ext_addr_t                   hist_fault_addr_i,
    input logic                        hist_read_fault_valid_i,
    input fault_t                      hist_read_fault_i,
    input logic      [NumCtx-1:0]      host_abort_i,

    // Fault record to the register port
    output logic   fault_valid_o,
    output fault_t fault_o,

    // Aborts and relaunch
    output logic   [NumCtx-1:0] abort_req_o,
    output epoch_t [NumCtx-1:0] abort_epoch_o,
    output logic   [NumCtx-1:0] fault_abort_o,
    output logic   [NumCtx-1:0] aborting_o,
    output logic   [NumCtx-1:0] retry_allowed_o,

    // Faults and errors of each context dropped for an old epoch, a cycle after they came
    output logic [NumCtx-1:0][StaleIncW-1:0] dropped_o
);

  // Epoch filter
  logic sched_current;
  logic sched_stale;
  logic dma_current;
  logic dma_stale;
  logic nms_current;
  logic nms_stale;
  logic hist_read_current;
  logic hist_read_stale;

  assign sched_current = sched_fault_valid_i && sched_fault_i.epoch == epoch_i[sched_fault_i.ctx];
  assign sched_stale = sched_fault_valid_i && !sched_current;
  assign dma_current = dma_fault_valid_i && dma_fault_i.epoch == epoch_i[dma_fault_i.ctx];
  assign dma_stale = dma_fault_valid_i && !dma_current;
  assign nms_current = nms_fault_valid_i && nms_fault_i.epoch == epoch_i[nms_fault_i.ctx];
  assign nms_stale = nms_fault_valid_i && !nms_current;
  assign hist_read_current = hist_read_fault_valid_i
      && hist_read_fault_i.epoch == epoch_i[hist_read_fault_i.ctx];
  // An old-epoch history read fault is dropped and not counted, like every history event
  assign hist_read_stale = hist_read_fault_valid_i && !hist_read_current;

  // Per-context events
  logic   [NumCtx-1:0]                 expire;
  logic   [NumCtx-1:0][NumSources-1:0] event_valid;
  fault_t [NumCtx-1:0][NumSources-1:0] events;
  logic   [NumCtx-1:0]                 record_valid;
  logic   [NumCtx-1:0]                 record_ready;
  fault_t [NumCtx-1:0]                 records;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    localparam ctx_t Ctx = ctx_t'(ctx);

    // History writes and reads fail in different cycles, so they share a source
    logic hist_write_event;
    logic hist_read_event;

    assign hist_write_event = hist_fault_valid_i && HistCtx == Ctx;
    assign hist_read_event  = hist_read_current && hist_read_fault_i.ctx == Ctx;

    always_comb begin
      event_valid[ctx] = '0;
      event_valid[ctx][SourceSched] = sched_current && sched_fault_i.ctx == Ctx;
      event_valid[ctx][SourceDma] = dma_current && dma_fault_i.ctx == Ctx;
      event_valid[ctx][SourceNms] = nms_current && nms_fault_i.ctx == Ctx;
      event_valid[ctx][SourceHist] = hist_write_event || hist_read_event;
      event_valid[ctx][SourceWdog] = expire[ctx];
      event_valid[ctx][SourceHost] = host_abort_i[ctx];

      events[ctx] = '0;
      events[ctx][SourceSched] = sched_fault_i;
      events[ctx][SourceDma] = dma_fault_i;
      events[ctx][SourceNms] = nms_fault_i;
      events[ctx][SourceHist] = hist_read_event ? hist_read_fault_i : '{
          ctx: Ctx,
          epoch: epoch_i[ctx],
          cause: FaultHistoryWrite,
          addr: hist_fault_addr_i
      };
      events[ctx][SourceWdog] = '{
          ctx: Ctx,
          epoch: epoch_i[ctx],
          cause: FaultWatchdog,
          addr: '0
      };
      events[ctx][SourceHost] = '{
          ctx: Ctx,
          epoch: epoch_i[ctx],
          cause: FaultHostAbort,
          addr: '0
      };
    end

    fn_fault_wdog u_wdog (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .has_work_i(ctx_has_work_i[ctx]),
        .progress_i(ctx_progress_i[ctx]),
        .hold_i    (aborting_o[ctx]),
        .limit_i   (wdog_limit_i[ctx]),
        .expire_o  (expire[ctx])
    );

    fn_fault_ctx u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .event_valid_i  (event_valid[ctx]),
        .event_i        (events[ctx]),
        .squash_done_i  (squash_done_i[ctx]),
        .run_start_i    (run_start_i),
        .retry_budget_i (retry_budget_i[ctx]),
        .abort_req_o    (abort_req_o[ctx]),
        .abort_epoch_o  (abort_epoch_o[ctx]),
        .aborting_o     (aborting_o[ctx]),
        .retry_allowed_o(retry_allowed_o[ctx]),
        .record_valid_o (record_valid[ctx]),
        .record_ready_i (record_ready[ctx]),
        .record_o       (records[ctx])
    );
  end

  // The scheduler and the speculation controller see the same pulse
  assign fault_abort_o = abort_req_o;

  // Record output, context 0 first. A context starts at most one abort every three cycles,
  // so a record waits at most one cycle.
  always_comb begin
    record_ready = '0;
    fault_valid_o = 1'b0;
    fault_o = '0;
    for (int ctx = NumCtx - 1; ctx >= 0; ctx--) begin
      if (record_valid[ctx]) begin
        record_ready = '0;
        record_ready[ctx] = 1'b1;
        fault_valid_o = 1'b1;
        fault_o = records[ctx];
      end
    end
  end

  // Dropped faults of each context
  logic [NumCtx-1:0][StaleIncW-1:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        dropped_q[ctx] <= StaleIncW'(sched_stale && sched_fault_i.ctx == ctx_t'(ctx)) +
            StaleIncW'(dma_stale && dma_fault_i.ctx == ctx_t'(ctx)) +
            StaleIncW'(nms_stale && nms_fault_i.ctx == ctx_t'(ctx)) +
            StaleIncW'(dma_stale_errors_i[ctx]) + StaleIncW'(nms_stale_error_i[ctx]);
      end
    end
  end

  assign dropped_o = dropped_q;

  // Assertions
  `FN_ASSERT(
      a_sched_cause,
      sched_fault_valid_i |-> sched_fault_i.cause inside {[FaultIllegalOpcode : FaultCounterAtEnd]})
  `FN_ASSERT(a_dma_cause,
             dma_fault_valid_i |-> dma_fault_i.cause inside {FaultAxiSlverr, FaultAxiDecerr})
  `FN_ASSERT(a_nms_cause,
             nms_fault_valid_i |-> nms_fault_i.cause inside {FaultAxiSlverr, FaultAxiDecerr})
  `FN_ASSERT(
      a_hist_read_cause,
      hist_read_fault_valid_i |-> hist_read_fault_i.cause inside {FaultAxiSlverr, FaultAxiDecerr})
  `FN_ASSERT(a_hist_one_kind, !(hist_fault_valid_i && hist_read_fault_valid_i))
  `FN_ASSERT(a_record_cause, fault_valid_o |-> fault_o.cause != FaultNone)
  `FN_ASSERT(a_abort_only_with_record, |abort_req_o |-> |record_valid)
  `FN_ASSERT_KNOWN(a_fault_valid_known, fault_valid_o)
  `FN_ASSERT_KNOWN(a_abort_req_known, abort_req_o)
  `FN_ASSERT_KNOWN(a_retry_allowed_known, retry_allowed_o)
  `FN_COVER(c_record_waits, &record_valid)
  `FN_COVER(c_stale, sched_stale || dma_stale || nms_stale || hist_read_stale)
  `FN_COVER(c_hist_read, hist_read_current)
  `FN_COVER(c_dma_and_nms, dma_current && nms_current)

endmodule
