// Command scheduler of both contexts. Each context fetches its step program from the running bank,
// executes control instructions at fetch, checks every other instruction in two decode stages and
// writes it into one of four in-order queues, whose heads issue when their counters allow. Squash
// and abort empty one context and move it to a new epoch while the other runs on.

`include "fn_assert.svh"

module fn_sched
  import fn_pkg::*;
  import fn_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Active configuration from the register port
    input ctx_cfg_t [NumCtx-1:0] ctx_cfg_i,
    output logic [NumCtx-1:0] layer_marker_o,   // pulse: LAYER decoded; decode of that ctx pauses one cycle so the new active set is seen
    output logic [NumCtx-1:0] step_start_o,  // pulse: a launch was taken (step start)
    output logic [NumCtx-1:0] bank_switch_o,    // with step_start_o: the newly loaded bank became active

    // Program loads (background, into the idle bank)
    input logic [NumCtx-1:0] prog_load_valid_i,  // level from the register port until accepted
    output logic [NumCtx-1:0] prog_load_ready_o,
    input prog_load_t [NumCtx-1:0] prog_load_i,
    output logic [NumCtx-1:0] prog_load_done_o,  // pulse, with prog_load_error_o
    output logic [NumCtx-1:0] prog_load_error_o,
    output logic [NumCtx-1:0] bank_valid_o,  // active bank of the context is valid
    output logic [NumCtx-1:0] active_bank_o,
    input logic [NumCtx-1:0] bank_hold_i,  // with the launch: keep the running bank

    // Program fetch through the DMA (program client, exempt from epochs)
    output logic         prog_rd_valid_o,
    input  logic         prog_rd_ready_i,
    output prog_rd_req_t prog_rd_o,          // ctx, ext address, words (32-byte words)
    input  logic         prog_data_valid_i,
    input  prog_data_t   prog_data_i,        // ctx, word index, data, error

    // Step launch from the speculation controller
    input  logic                 launch_valid_i,
    output logic                 launch_ready_o,
    input  launch_t              launch_i,
    output step_t   [NumCtx-1:0] step_o,          // parameters of the current step of each context
    output logic                 end_valid_o,     // pulse: END of ctx end_ctx_o retired
    output ctx_t                 end_ctx_o,
    output logic    [NumCtx-1:0] first_issue_o,   // pulse: first issue of a step (restart latency)

    // Squash and abort
    input logic [NumCtx-1:0] squash_req_i,  // from the speculation controller
    input epoch_t [NumCtx-1:0] squash_epoch_i,  // epoch of the step the squash is meant for
    input logic [NumCtx-1:0] abort_req_i,  // from the fault unit
    input epoch_t [NumCtx-1:0] abort_epoch_i,  // epoch of the fault's cause
    output logic [NumCtx-1:0] squash_done_o,  // pulse
    output logic [NumCtx-1:0] squash_fault_o,  // with squash_done_o: a fault abort was merged in
    output logic [NumCtx-1:0] abort_o,  // pulse to every engine: drop ctx work of old epochs
    output epoch_t [NumCtx-1:0] epoch_o,
    input logic [NumCtx-1:0] dma_wr_busy_i,  // ctx has write bursts started and not yet answered
    input logic [NumCtx-1:0] engine_busy_i,  // OR of every engine's busy for ctx

    // Faults detected here
    output logic fault_valid_o,
    output fault_t fault_o,
    output logic [NumCtx-1:0] ctx_has_work_o,  // for the watchdog
    output logic [NumCtx-1:0] ctx_progress_o,  // issue or completion this cycle

    // Drain status for CTX_STATUS, registered: one cycle old
    output logic [NumCtx-1:0] drained_o,  // every counter zero and every queue empty
    output queue_mask_t [NumCtx-1:0] queue_empty_o,  // bit q: queue q empty

    // LD queue to the DMA read side, one port per context
    output logic [NumCtx-1:0] ld_cmd_valid_o,
    input  logic [NumCtx-1:0] ld_cmd_ready_i,
    output cmd_t [NumCtx-1:0] ld_cmd_o,
    input  logic [NumCtx-1:0] ld_cpl_valid_i,
    input  cpl_t [NumCtx-1:0] ld_cpl_i,

    // ST queue to the DMA write side
    output logic [NumCtx-1:0] st_cmd_valid_o,
    input  logic [NumCtx-1:0] st_cmd_ready_i,
    output cmd_t [NumCtx-1:0] st_cmd_o,
    input  logic [NumCtx-1:0] st_cpl_valid_i,
    input  cpl_t [NumCtx-1:0] st_cpl_i,

    // DWL queue to the decompressor
    output logic [NumCtx-1:0] dwl_cmd_valid_o,
    input  logic [NumCtx-1:0] dwl_cmd_ready_i,
    output cmd_t [NumCtx-1:0] dwl_cmd_o,
    input  logic [NumCtx-1:0] dwl_cpl_valid_i,
    input  cpl_t [NumCtx-1:0] dwl_cpl_i,

    // CMP engines: one port each (tensor, vector, rotation, speculation controller), round robin between contexts inside
    output logic [NumCmpEngines-1:0] cmp_cmd_valid_o,
    input  logic [NumCmpEngines-1:0] cmp_cmd_ready_i,
    output cmd_t [NumCmpEngines-1:0] cmp_cmd_o,
    input  logic [NumCmpEngines-1:0] cmp_cpl_valid_i,
    input  cpl_t [NumCmpEngines-1:0] cmp_cpl_i
);

  import fn_sched_pkg::*;

  // Control
  logic [NumCtx-1:0] launch_taken, fetch_start, base_load, kill, counter_clear;
  logic [NumCtx-1:0] end_reached, decode_empty, queues_empty, outstanding_empty, counters_zero;
  logic [NumCtx-1:0] decode_fault, overflow, issued, accepted, cmp_idle;
  logic [NumCtx-1:0] fetch_busy, pipe_empty;
  prog_addr_t [NumCtx-1:0] end_index, decode_index, overflow_index;
  fault_cause_e [NumCtx-1:0] decode_cause;
  logic [NumCtx-1:0][ProgLenW-1:0] program_length;

  // Fetch RAM ports
  logic [NumCtx-1:0] fetch_request;
  logic [NumCtx-1:0][ProgWordAddrW-1:0] fetch_address;
  word_t [NumCtx-1:0] fetch_data;

  // Queues, counters and completions
  logic [NumCtx-1:0][NumQueues-1:0] head_valid, queue_full, queue_empty, issue;
  entry_t [NumCtx-1:0][NumQueues-1:0] head;
  outstanding_t [NumCtx-1:0][NumQueues-1:0] issue_entry, complete_entry;
  logic [NumCtx-1:0][NumQueues-1:0] complete, outstanding_full;
  logic [NumCtx-1:0][NumQueues-1:0][NumQueues-1:0] nonzero;
  logic [NumCtx-1:0][NumQueues-1:0] overflow_queue;
  logic [NumCtx-1:0] issue_clear;

  // Program banks
  fn_sched_banks u_banks (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prog_load_valid_i(prog_load_valid_i),
      .prog_load_ready_o(prog_load_ready_o),
      .prog_load_i      (prog_load_i),
      .prog_load_done_o (prog_load_done_o),
      .prog_load_error_o(prog_load_error_o),
      .prog_rd_valid_o  (prog_rd_valid_o),
      .prog_rd_ready_i  (prog_rd_ready_i),
      .prog_rd_o        (prog_rd_o),
      .prog_data_valid_i(prog_data_valid_i),
      .prog_data_i      (prog_data_i),
      .launch_i         (launch_taken),
      .hold_i           (bank_hold_i),
      .bank_switch_o    (bank_switch_o),
      .bank_valid_o     (bank_valid_o),
      .active_bank_o    (active_bank_o),
      .active_length_o  (program_length),
      .fetch_request_i  (fetch_request),
      .fetch_address_i  (fetch_address),
      .fetch_data_o     (fetch_data)
  );

  // Step control
  fn_sched_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .launch_valid_i     (launch_valid_i),
      .launch_ready_o     (launch_ready_o),
      .launch_i           (launch_i),
      .launch_taken_o     (launch_taken),
      .step_o             (step_o),
      .step_start_o       (step_start_o),
      .fetch_start_o      (fetch_start),
      .base_load_o        (base_load),
      .kill_o             (kill),
      .counter_clear_o    (counter_clear),
      .squash_req_i       (squash_req_i),
      .squash_epoch_i     (squash_epoch_i),
      .abort_req_i        (abort_req_i),
      .abort_epoch_i      (abort_epoch_i),
      .squash_done_o      (squash_done_o),
      .squash_fault_o     (squash_fault_o),
      .abort_o            (abort_o),
      .epoch_o            (epoch_o),
      .dma_wr_busy_i      (dma_wr_busy_i),
      .engine_busy_i      (engine_busy_i),
      .end_reached_i      (end_reached),
      .end_index_i        (end_index),
      .decode_empty_i     (pipe_empty),
      .queues_empty_i     (queues_empty),
      .outstanding_empty_i(outstanding_empty),
      .counters_zero_i    (counters_zero),
      .decode_fault_i     (decode_fault),
      .decode_cause_i     (decode_cause),
      .decode_index_i     (decode_index),
      .overflow_i         (overflow),
      .overflow_index_i   (overflow_index),
      .issued_i           (issued),
      .accepted_i         (accepted),
      .fault_valid_o      (fault_valid_o),
      .fault_o            (fault_o),
      .end_valid_o        (end_valid_o),
      .end_ctx_o          (end_ctx_o),
      .first_issue_o      (first_issue_o),
      .ctx_has_work_o     (ctx_has_work_o),
      .ctx_progress_o     (ctx_progress_o)
  );

  // Per-context fetch, decode, queues and counters
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    fetched_t fetched;
    logic fetched_valid, fetched_ready, d2_empty, kill_fetch;
    logic base_write;
    logic [BaseRegW-1:0] base_write_index;
    ext_addr_t base_write_value;
    logic enq_valid;
    queue_e enq_queue;
    entry_t enq_entry;

    fn_sched_fetch u_fetch (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .start_i           (fetch_start[c]),
        .base_load_i       (base_load[c]),
        .cfg_i             (ctx_cfg_i[c]),
        .step_i            (step_o[c]),
        .kill_i            (kill[c] || kill_fetch),
        .program_length_i  (program_length[c]),
        .fetch_request_o   (fetch_request[c]),
        .fetch_address_o   (fetch_address[c]),
        .fetch_data_i      (fetch_data[c]),
        .out_valid_o       (fetched_valid),
        .out_ready_i       (fetched_ready),
        .out_o             (fetched),
        .d2_empty_i        (d2_empty),
        .base_write_i      (base_write),
        .base_write_index_i(base_write_index),
        .base_write_value_i(base_write_value),
        .end_reached_o     (end_reached[c]),
        .end_index_o       (end_index[c]),
        .layer_marker_o    (layer_marker_o[c]),
        .busy_o            (fetch_busy[c])
    );

    fn_sched_decode #(
        .CTX(c)
    ) u_decode (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .cfg_i             (ctx_cfg_i[c]),
        .step_i            (step_o[c]),
        .kill_i            (kill[c]),
        .in_valid_i        (fetched_valid),
        .in_ready_o        (fetched_ready),
        .in_i              (fetched),
        .d2_empty_o        (d2_empty),
        .empty_o           (decode_empty[c]),
        .kill_fetch_o      (kill_fetch),
        .base_write_o      (base_write),
        .base_write_index_o(base_write_index),
        .base_write_value_o(base_write_value),
        .enq_valid_o       (enq_valid),
        .enq_ready_i       (~queue_full[c]),
        .enq_queue_o       (enq_queue),
        .enq_entry_o       (enq_entry),
        .fault_valid_o     (decode_fault[c]),
        .fault_cause_o     (decode_cause[c]),
        .fault_index_o     (decode_index[c])
    );

    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      fn_sched_queue u_queue (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .flush_i     (kill[c]),
          .push_i      (enq_valid && enq_queue == queue_e'(q) && !queue_full[c][q]),
          .full_o      (queue_full[c][q]),
          .push_entry_i(enq_entry),
          .head_valid_o(head_valid[c][q]),
          .pop_i       (issue[c][q]),
          .head_o      (head[c][q]),
          .empty_o     (queue_empty[c][q])
      );

      assign issue_entry[c][q].signal_mask = head[c][q].signal_mask;
      assign issue_entry[c][q].index = head[c][q].index;
    end

    queue_mask_t [NumQueues-1:0] issue_wait, complete_signal;
    for (genvar q = 0; q < NumQueues; q++) begin : g_masks
      assign issue_wait[q] = head[c][q].wait_mask;
      assign complete_signal[q] = complete_entry[c][q].signal_mask;
    end

    fn_sched_counters u_counters (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (counter_clear[c]),
        .issue_i          (issue[c]),
        .issue_wait_i     (issue_wait),
        .complete_i       (complete[c]),
        .complete_signal_i(complete_signal),
        .nonzero_o        (nonzero[c]),
        .all_zero_o       (counters_zero[c]),
        .overflow_o       (overflow_queue[c])
    );

    assign queues_empty[c] = queue_empty[c] == '1;
    assign pipe_empty[c] = decode_empty[c] && !fetch_busy[c];
    assign overflow[c] = overflow_queue[c] != '0;
    assign issued[c] = issue[c] != '0;
    assign issue_clear[c] = kill[c] || launch_taken[c];

    always_comb begin
      overflow_index[c] = '0;
      for (int q = NumQueues - 1; q >= 0; q--) begin
        if (overflow_queue[c][q]) begin
          overflow_index[c] = complete_entry[c][q].index;
        end
      end
    end
  end

  // Issue
  fn_sched_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (issue_clear),
      .epoch_i           (epoch_o),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .issue_o           (issue),
      .nonzero_i         (nonzero),
      .outstanding_full_i(outstanding_full),
      .cmp_idle_i        (cmp_idle),
      .ld_cmd_valid_o    (ld_cmd_valid_o),
      .ld_cmd_ready_i    (ld_cmd_ready_i),
      .ld_cmd_o          (ld_cmd_o),
      .st_cmd_valid_o    (st_cmd_valid_o),
      .st_cmd_ready_i    (st_cmd_ready_i),
      .st_cmd_o          (st_cmd_o),
      .dwl_cmd_valid_o   (dwl_cmd_valid_o),
      .dwl_cmd_ready_i   (dwl_cmd_ready_i),
      .dwl_cmd_o         (dwl_cmd_o),
      .cmp_cmd_valid_o   (cmp_cmd_valid_o),
      .cmp_cmd_ready_i   (cmp_cmd_ready_i),
      .cmp_cmd_o         (cmp_cmd_o)
  );

  // Completions
  fn_sched_complete u_complete (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (kill),
      .epoch_i            (epoch_o),
      .issue_i            (issue),
      .issue_entry_i      (issue_entry),
      .ld_cpl_valid_i     (ld_cpl_valid_i),
      .ld_cpl_i           (ld_cpl_i),
      .st_cpl_valid_i     (st_cpl_valid_i),
      .st_cpl_i           (st_cpl_i),
      .dwl_cpl_valid_i    (dwl_cpl_valid_i),
      .dwl_cpl_i          (dwl_cpl_i),
      .cmp_cpl_valid_i    (cmp_cpl_valid_i),
      .cmp_cpl_i          (cmp_cpl_i),
      .complete_o         (complete),
      .complete_entry_o   (complete_entry),
      .outstanding_full_o (outstanding_full),
      .outstanding_empty_o(outstanding_empty),
      .cmp_idle_o         (cmp_idle),
      .accepted_o         (accepted)
  );

  // Drain status. The counter matrix and the queue fill levels are registered once before
  // they leave the unit, so the register port's read mux sees flops only.
  logic [NumCtx-1:0] drained_q;
  queue_mask_t [NumCtx-1:0] queue_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '1;
      queue_empty_q <= '1;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        drained_q[c] <= counters_zero[c] && queues_empty[c];
        queue_empty_q[c] <= queue_empty[c];
      end
    end
  end

  assign drained_o = drained_q;
  assign queue_empty_o = queue_empty_q;

  // Checks
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    `FN_ASSERT(no_issue_after_abort_a, abort_o[c] |-> issue[c] == '0)
    `FN_ASSERT(no_completion_after_abort_a, abort_o[c] |-> complete[c] == '0)
    // A retired END and a finished squash leave the context with no work: every counter zero
    // and every queue empty, as CTX_STATUS bit 18 shows the host
    `FN_ASSERT(drained_at_end_a,
               end_valid_o && end_ctx_o == ctx_t'(c) |-> counters_zero[c] && queues_empty[c])
    `FN_ASSERT(drained_at_squash_done_a, squash_done_o[c] |-> counters_zero[c] && queues_empty[c])
  end
  `FN_ASSERT_KNOWN(cmp_valid_known_a, cmp_cmd_valid_o)
  `FN_ASSERT_KNOWN(ld_valid_known_a, ld_cmd_valid_o)
  `FN_ASSERT_KNOWN(st_valid_known_a, st_cmd_valid_o)
  `FN_ASSERT_KNOWN(dwl_valid_known_a, dwl_cmd_valid_o)

endmodule
