// Fault unit testbench: random faults from every source against a cycle model of the unit

`timescale 1ns / 1ps

module tb_fn_fault;
  import fn_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned WatchdogCycles = 70000;
  localparam int unsigned MaxSquashCycles = 12;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned MaxEvents = 6;
  localparam int unsigned NumPhaseKinds = 6;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // DUT ports
  logic run_start;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] squash_done;
  logic [NumCtx-1:0] has_work;
  logic [NumCtx-1:0] progress;
  logic [NumCtx-1:0][31:0] wdog_limit;
  logic [NumCtx-1:0][7:0] retry_budget;
  logic sched_valid;
  fault_t sched_fault;
  logic dma_valid;
  fault_t dma_fault;
  logic [NumCtx-1:0][1:0] dma_stale_errors;
  logic nms_valid;
  fault_t nms_fault;
  logic [NumCtx-1:0] nms_stale_error;
  logic hist_valid;
  ext_addr_t hist_addr;
  logic hist_read_valid;
  fault_t hist_read_fault;
  logic [NumCtx-1:0] host_abort;
  logic fault_valid;
  fault_t fault;
  logic [NumCtx-1:0] abort_req;
  epoch_t [NumCtx-1:0] abort_epoch;
  logic [NumCtx-1:0] fault_abort;
  logic [NumCtx-1:0] aborting;
  logic [NumCtx-1:0] retry_allowed;
  logic [NumCtx-1:0][fn_fault_pkg::StaleIncW-1:0] dropped;

  fn_fault dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .run_start_i            (run_start),
      .epoch_i                (epoch),
      .squash_done_i          (squash_done),
      .ctx_has_work_i         (has_work),
      .ctx_progress_i         (progress),
      .wdog_limit_i           (wdog_limit),
      .retry_budget_i         (retry_budget),
      .sched_fault_valid_i    (sched_valid),
      .sched_fault_i          (sched_fault),
      .dma_fault_valid_i      (dma_valid),
      .dma_fault_i            (dma_fault),
      .dma_stale_errors_i     (dma_stale_errors),
      .nms_fault_valid_i      (nms_valid),
      .nms_fault_i            (nms_fault),
      .nms_stale_error_i      (nms_stale_error),
      .hist_fault_valid_i     (hist_valid),
      .hist_fault_addr_i      (hist_addr),
      .hist_read_fault_valid_i(hist_read_valid),
      .hist_read_fault_i      (hist_read_fault),
      .host_abort_i           (host_abort),
      .fault_valid_o          (fault_valid),
      .fault_o                (fault),
      .abort_req_o            (abort_req),
      .abort_epoch_o          (abort_epoch),
      .fault_abort_o          (fault_abort),
      .aborting_o             (aborting),
      .retry_allowed_o        (retry_allowed),
      .dropped_o              (dropped)
  );

  // Random helpers
  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic ext_addr_t random_addr();
    return ext_addr_t'({$urandom, $urandom});
  endfunction

  function automatic logic [31:0] random_limit();
    int unsigned pick = $urandom_range(99);
    if (pick < 15) return 32'd0;
    if (pick < 85) return 32'($urandom_range(40, 1));
    if (pick < 95) return 32'($urandom_range(400, 41));
    return $urandom | 32'h8000_0000;
  endfunction

  function automatic logic [7:0] random_budget();
    return $urandom_range(9) == 0 ? 8'd255 : 8'($urandom_range(4));
  endfunction

  // Stimulus knobs of the current phase, in events per thousand cycles
  int unsigned phase_kind;
  int unsigned p_sched;
  int unsigned p_dma;
  int unsigned p_nms;
  int unsigned p_stale;
  int unsigned p_hist;
  int unsigned p_host;
  int unsigned p_squash;
  int unsigned p_work;
  int unsigned p_progress;
  int unsigned p_at_done;
  int unsigned progress_period;

  task automatic new_phase();
    phase_kind = $urandom_range(NumPhaseKinds - 1);
    p_sched = 0;
    p_dma = 0;
    p_nms = 0;
    p_stale = 0;
    p_hist = 0;
    p_host = 0;
    p_squash = $urandom_range(20);
    p_work = 1000;
    p_progress = $urandom_range(50);
    p_at_done = 0;
    progress_period = 0;
    case (phase_kind)
      // long stalls for the watchdog
      0: begin
        p_host = $urandom_range(3);
      end
      // fault storm
      1: begin
        p_sched = $urandom_range(300, 20);
        p_dma = $urandom_range(300, 20);
        p_nms = $urandom_range(300, 20);
        p_stale = $urandom_range(200);
        p_hist = $urandom_range(50);
        p_host = $urandom_range(100, 5);
        p_progress = $urandom_range(1000);
        p_at_done = $urandom_range(300);
      end
      // sparse faults over random activity
      2: begin
        p_sched = $urandom_range(20);
        p_dma = $urandom_range(20);
        p_nms = $urandom_range(20);
        p_stale = $urandom_range(20);
        p_hist = $urandom_range(5);
        p_host = $urandom_range(10);
        p_work = $urandom_range(1000);
        p_progress = $urandom_range(1000);
      end
      // progress at a fixed period, limits around it
      3: begin
        progress_period = $urandom_range(30, 2);
        p_host = $urandom_range(2);
      end
      // host aborts, with faults aimed at the end of each abort
      4: begin
        p_host = $urandom_range(80, 10);
        p_at_done = $urandom_range(600, 100);
        p_progress = $urandom_range(1000);
      end
      // mostly idle
      default: begin
        p_work  = $urandom_range(100);
        p_sched = $urandom_range(5);
        p_host  = $urandom_range(5);
      end
    endcase
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      retry_budget[ctx] = random_budget();
      if (progress_period != 0) begin
        wdog_limit[ctx] = 32'(progress_period - 2 + $urandom_range(3));
      end else begin
        wdog_limit[ctx] = random_limit();
      end
    end
  endtask

  // Scheduler stand-in: one squash per context, ended by squash done, epoch bumped early in it
  longint cycle;
  longint done_at[NumCtx];
  longint bump_at[NumCtx];

  task automatic start_squash(int ctx);
    done_at[ctx] = cycle + 1 + longint'($urandom_range(MaxSquashCycles - 1));
    bump_at[ctx] = cycle + 1 + longint'($urandom_range(1));
    if (bump_at[ctx] > done_at[ctx]) bump_at[ctx] = done_at[ctx];
  endtask

  task automatic reset_env();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      done_at[ctx] = -1;
      bump_at[ctx] = -1;
      epoch[ctx]   = epoch_t'($urandom);
    end
  endtask

  function automatic fault_t make_fault(bit from_dma);
    fault_t result;
    result.ctx   = ctx_t'($urandom_range(NumCtx - 1));
    result.epoch = epoch[result.ctx];
    if (chance(150)) result.epoch = result.epoch - epoch_t'($urandom_range(3, 1));
    if (from_dma) begin
      result.cause = chance(500) ? FaultAxiSlverr : FaultAxiDecerr;
    end else begin
      result.cause = fault_cause_e'($urandom_range(FaultCounterAtEnd, FaultIllegalOpcode));
    end
    result.addr = random_addr();
    return result;
  endfunction

  task automatic drive_random_inputs();
    run_start = 1'($urandom);
    squash_done = NumCtx'($urandom);
    has_work = NumCtx'($urandom);
    progress = NumCtx'($urandom);
    sched_valid = 1'($urandom);
    sched_fault = fault_t'({$urandom, $urandom});
    dma_valid = 1'($urandom);
    dma_fault = fault_t'({$urandom, $urandom});
    dma_stale_errors = (2 * NumCtx)'($urandom);
    nms_valid = 1'($urandom);
    nms_fault = fault_t'({$urandom, $urandom});
    nms_stale_error = NumCtx'($urandom);
    hist_valid = 1'($urandom);
    hist_addr = random_addr();
    hist_read_valid = 1'($urandom) && !hist_valid;
    hist_read_fault = fault_t'({$urandom, $urandom});
    host_abort = NumCtx'($urandom);
  endtask

  task automatic drive_inputs();
    run_start = chance(1);
    if (chance(2)) new_phase();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (bump_at[ctx] == cycle) epoch[ctx] = epoch[ctx] + 1'b1;
      squash_done[ctx] = done_at[ctx] == cycle;
      has_work[ctx] = chance(p_work);
      if (progress_period != 0) begin
        progress[ctx] = cycle % longint'(progress_period) == 0;
      end else begin
        progress[ctx] = chance(p_progress);
      end
      host_abort[ctx] = chance(p_host);
    end
    sched_valid = chance(p_sched);
    sched_fault = make_fault(1'b0);
    dma_valid   = chance(p_dma);
    dma_fault   = make_fault(1'b1);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      dma_stale_errors[ctx] = chance(p_stale) ? 2'($urandom_range(3, 1)) : 2'd0;
    end
    nms_valid = chance(p_nms);
    nms_fault = make_fault(1'b1);
    for (int ctx = 0; ctx < NumCtx; ctx++) nms_stale_error[ctx] = chance(p_stale);
    // Faults of both managers in one cycle, for one context or for both
    if (dma_valid && chance(300)) begin
      nms_valid = 1'b1;
      if (chance(500)) nms_fault.ctx = dma_fault.ctx;
      nms_fault.epoch = epoch[nms_fault.ctx];
    end
    hist_valid = chance(p_hist);
    hist_addr = random_addr();
    // A history write and a history read never fail in the same cycle
    hist_read_valid = !hist_valid && chance(p_hist);
    hist_read_fault = make_fault(1'b1);
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (squash_done[ctx] && chance(p_at_done)) begin
        sched_valid = 1'b1;
        sched_fault.ctx = ctx_t'(ctx);
        sched_fault.epoch = epoch[ctx];
      end
    end
  endtask

  task automatic update_env();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (abort_req[ctx]) begin
        if (done_at[ctx] <= cycle) start_squash(ctx);
      end else if (done_at[ctx] < cycle && chance(p_squash)) begin
        start_squash(ctx);
      end
    end
  endtask

  // Model state
  bit model_busy[NumCtx];
  bit model_request[NumCtx];
  bit model_counted[NumCtx];
  bit model_host_start[NumCtx];
  int unsigned model_used[NumCtx];
  bit model_record_valid[NumCtx];
  fault_t model_record[NumCtx];
  epoch_t model_record_epoch[NumCtx];
  longint model_stalls[NumCtx];
  bit model_expire[NumCtx];
  int unsigned model_stale_new[NumCtx];

  task automatic reset_model();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      model_busy[ctx] = 0;
      model_request[ctx] = 0;
      model_counted[ctx] = 0;
      model_host_start[ctx] = 0;
      model_used[ctx] = 0;
      model_record_valid[ctx] = 0;
      model_record[ctx] = '0;
      model_record_epoch[ctx] = '0;
      model_stalls[ctx] = 0;
      model_expire[ctx] = 0;
    end
    model_stale_new = '{default: 0};
  endtask

  // Scenario counts, every one must be seen
  typedef enum int unsigned {
    SeenSameCycle,
    SeenBothStart,
    SeenHostIntoFault,
    SeenFaultIntoHost,
    SeenStale,
    SeenWatchdog,
    SeenDma,
    SeenHist,
    SeenRetry,
    SeenParked,
    SeenHostOnlyDone,
    SeenDoneWithRequest,
    SeenMergeAtDone,
    SeenFaultAtHostDone,
    SeenRunStartClear,
    SeenRecordWait,
    SeenDmaNmsOneContext,
    SeenDmaNmsTwoContexts,
    SeenHistRead,
    SeenHostZeroBudget,
    SeenMergedZeroBudget,
    NumSeen
  } seen_e;
  int unsigned seen[NumSeen];

  int unsigned errors;

  task automatic mismatch(string what, string got, string want);
    errors++;
    $error("cycle %0d: %s is %s, expected %s", cycle, what, got, want);
    if (errors >= MaxErrors) begin
      $display("FAIL tb_fn_fault: %0d mismatches", errors);
      $fatal(1, "too many mismatches");
    end
  endtask

  // A current-epoch fault other than a host abort among this cycle's inputs
  function automatic bit fault_now(int ctx);
    if (sched_valid && sched_fault.ctx == ctx_t'(ctx) && sched_fault.epoch == epoch[ctx]) return 1;
    if (dma_valid && dma_fault.ctx == ctx_t'(ctx) && dma_fault.epoch == epoch[ctx]) return 1;
    if (nms_valid && nms_fault.ctx == ctx_t'(ctx) && nms_fault.epoch == epoch[ctx]) return 1;
    if (hist_valid && ctx == 0) return 1;
    if (hist_read_valid && hist_read_fault.ctx == ctx_t'(ctx) && hist_read_fault.epoch == epoch[ctx])
      return 1;
    return model_expire[ctx];
  endfunction

  // Retries are spent on faults only, so a host abort alone is relaunched whatever the budget
  function automatic bit want_retry_allowed(int ctx);
    if (!model_counted[ctx] && !fault_now(ctx)) return 1;
    return model_used[ctx] < retry_budget[ctx];
  endfunction

  // Compare outputs with the model, inputs of this cycle applied
  task automatic check_outputs();
    bit want_valid = 0;
    fault_t want_fault = '0;
    for (int ctx = NumCtx - 1; ctx >= 0; ctx--) begin
      if (model_record_valid[ctx]) begin
        want_valid = 1;
        want_fault = model_record[ctx];
      end
    end
    if (fault_valid !== want_valid) begin
      mismatch("fault_valid_o", $sformatf("%b", fault_valid), $sformatf("%b", want_valid));
    end else if (want_valid && fault !== want_fault) begin
      mismatch("fault_o", $sformatf("%p", fault), $sformatf("%p", want_fault));
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (abort_req[ctx] !== model_request[ctx]) begin
        mismatch($sformatf("abort_req_o[%0d]", ctx), $sformatf("%b", abort_req[ctx]), $sformatf(
                 "%b", model_request[ctx]));
      end
      if (model_request[ctx] && abort_epoch[ctx] !== model_record_epoch[ctx]) begin
        mismatch($sformatf("abort_epoch_o[%0d]", ctx), $sformatf("%0d", abort_epoch[ctx]),
                 $sformatf("%0d", model_record_epoch[ctx]));
      end
      if (fault_abort[ctx] !== model_request[ctx]) begin
        mismatch($sformatf("fault_abort_o[%0d]", ctx), $sformatf("%b", fault_abort[ctx]), $sformatf(
                 "%b", model_request[ctx]));
      end
      if (aborting[ctx] !== model_busy[ctx]) begin
        mismatch($sformatf("aborting_o[%0d]", ctx), $sformatf("%b", aborting[ctx]), $sformatf(
                 "%b", model_busy[ctx]));
      end
      if (retry_allowed[ctx] !== want_retry_allowed(ctx)) begin
        mismatch($sformatf("retry_allowed_o[%0d]", ctx), $sformatf("%b", retry_allowed[ctx]),
                 $sformatf(
                 "%b (used %0d, budget %0d, fault %b)",
                 want_retry_allowed(
                     ctx
                 ),
                 model_used[ctx],
                 retry_budget[ctx],
                 model_counted[ctx] || fault_now(
                     ctx
                 )
                 ));
      end
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (dropped[ctx] !== fn_fault_pkg::StaleIncW'(model_stale_new[ctx])) begin
        mismatch($sformatf("dropped_o[%0d]", ctx), $sformatf("%0d", dropped[ctx]), $sformatf(
                 "%0d", model_stale_new[ctx]));
      end
    end
  endtask

  // Next model state from this cycle's inputs
  task automatic step_model();
    fault_t events[NumCtx][MaxEvents];
    int unsigned count[NumCtx];
    bit any_fault[NumCtx];
    bit held[NumCtx];
    int unsigned stale_now[NumCtx] = '{default: 0};
    bit sent = 0;
    int unsigned starts = 0;
    bit hist_read_first[NumCtx];

    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      count[ctx] = 0;
      any_fault[ctx] = 0;
      held[ctx] = model_busy[ctx];
    end

    // Events in priority order
    if (sched_valid) begin
      if (sched_fault.epoch == epoch[sched_fault.ctx]) begin
        events[sched_fault.ctx][count[sched_fault.ctx]++] = sched_fault;
      end else begin
        stale_now[sched_fault.ctx]++;
      end
    end
    if (dma_valid) begin
      if (dma_fault.epoch == epoch[dma_fault.ctx]) begin
        events[dma_fault.ctx][count[dma_fault.ctx]++] = dma_fault;
      end else begin
        stale_now[dma_fault.ctx]++;
      end
    end
    if (nms_valid) begin
      if (nms_fault.epoch == epoch[nms_fault.ctx]) begin
        events[nms_fault.ctx][count[nms_fault.ctx]++] = nms_fault;
      end else begin
        stale_now[nms_fault.ctx]++;
      end
    end
    if (dma_valid && nms_valid && dma_fault.epoch == epoch[dma_fault.ctx] &&
        nms_fault.epoch == epoch[nms_fault.ctx]) begin
      if (dma_fault.ctx == nms_fault.ctx) seen[SeenDmaNmsOneContext]++;
      else seen[SeenDmaNmsTwoContexts]++;
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      stale_now[ctx] += dma_stale_errors[ctx] + nms_stale_error[ctx];
    end
    if (hist_valid) begin
      events[0][
      count[0]++
      ] =
      '{ctx: 1'b0, epoch: epoch[0], cause: FaultHistoryWrite, addr: hist_addr};
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) hist_read_first[ctx] = 0;
    if (hist_read_valid) begin
      if (hist_read_fault.epoch == epoch[hist_read_fault.ctx]) begin
        hist_read_first[hist_read_fault.ctx] = count[hist_read_fault.ctx] == 0;
        events[hist_read_fault.ctx][count[hist_read_fault.ctx]++] = hist_read_fault;
      end
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (model_expire[ctx]) begin
        events[ctx][
        count[ctx]++
        ] =
        '{ctx: ctx_t'(ctx), epoch: epoch[ctx], cause: FaultWatchdog, addr: '0};
      end
      if (host_abort[ctx]) begin
        events[ctx][
        count[ctx]++
        ] =
        '{ctx: ctx_t'(ctx), epoch: epoch[ctx], cause: FaultHostAbort, addr: '0};
      end
      for (int index = 0; index < int'(count[ctx]); index++) begin
        if (events[ctx][index].cause != FaultHostAbort) any_fault[ctx] = 1;
      end
    end
    if (stale_now[0] != 0 || stale_now[1] != 0) seen[SeenStale]++;

    // Record leaving this cycle, context 0 first
    if (model_record_valid[0] && model_record_valid[1]) seen[SeenRecordWait]++;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (model_record_valid[ctx] && !sent) begin
        model_record_valid[ctx] = 0;
        sent = 1;
      end
    end

    // Aborts and retries
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      bit done = model_busy[ctx] && !model_request[ctx] && squash_done[ctx];
      bit allowed = model_used[ctx] < retry_budget[ctx];
      bit host_now = host_abort[ctx];
      if (model_busy[ctx] && model_request[ctx] && squash_done[ctx]) seen[SeenDoneWithRequest]++;
      model_request[ctx] = 0;
      if (!model_busy[ctx] && count[ctx] != 0) begin
        if (model_record_valid[ctx]) begin
          mismatch("model record slot", "taken", "free");
        end
        model_busy[ctx] = 1;
        model_request[ctx] = 1;
        model_counted[ctx] = any_fault[ctx];
        model_host_start[ctx] = !any_fault[ctx];
        model_record_valid[ctx] = 1;
        model_record[ctx] = events[ctx][0];
        model_record_epoch[ctx] = events[ctx][0].epoch;
        starts++;
        if (count[ctx] > 1) seen[SeenSameCycle]++;
        if (events[ctx][0].cause == FaultWatchdog) seen[SeenWatchdog]++;
        if (events[ctx][0].cause inside {FaultAxiSlverr, FaultAxiDecerr}) seen[SeenDma]++;
        if (events[ctx][0].cause == FaultHistoryWrite) seen[SeenHist]++;
        if (hist_read_first[ctx]) seen[SeenHistRead]++;
      end else if (model_busy[ctx]) begin
        if (host_now && model_counted[ctx]) seen[SeenHostIntoFault]++;
        if (any_fault[ctx] && !model_counted[ctx]) seen[SeenFaultIntoHost]++;
        if (done && count[ctx] != 0) seen[SeenMergeAtDone]++;
        if (done && any_fault[ctx] && !model_counted[ctx] && allowed) seen[SeenFaultAtHostDone]++;
        if (done) begin
          if (model_counted[ctx] || any_fault[ctx]) begin
            if (allowed) begin
              model_used[ctx]++;
              seen[SeenRetry]++;
            end else begin
              seen[SeenParked]++;
            end
          end else begin
            seen[SeenHostOnlyDone]++;
            if (retry_budget[ctx] == 0) seen[SeenHostZeroBudget]++;
          end
          if (retry_budget[ctx] == 0 && model_host_start[ctx] &&
              (model_counted[ctx] || any_fault[ctx]))
            seen[SeenMergedZeroBudget]++;
          model_busy[ctx] = 0;
          model_counted[ctx] = 0;
        end else begin
          model_counted[ctx] = model_counted[ctx] || any_fault[ctx];
        end
      end
      if (run_start) begin
        if (model_used[ctx] != 0) seen[SeenRunStartClear]++;
        model_used[ctx] = 0;
      end
    end
    if (starts == NumCtx) seen[SeenBothStart]++;

    // Watchdog, judged on the busy state before this cycle's events
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      bit on = wdog_limit[ctx] != 0;
      model_expire[ctx] = on && !held[ctx] && model_stalls[ctx] >= longint'(wdog_limit[ctx]);
      if (has_work[ctx] && !progress[ctx] && !held[ctx] && on) begin
        model_stalls[ctx]++;
      end else begin
        model_stalls[ctx] = 0;
      end
    end

    // Dropped counts trail their events by one cycle
    model_stale_new = stale_now;
  endtask

  // A current-epoch event of an idle context must leave it aborting in the next cycle, while one
  // that meets an abort merges into it
  logic [NumCtx-1:0] must_abort;

  task automatic note_must_abort();
    must_abort = host_abort;
    if (sched_valid && sched_fault.epoch == epoch[sched_fault.ctx]) must_abort[sched_fault.ctx] = 1;
    if (dma_valid && dma_fault.epoch == epoch[dma_fault.ctx]) must_abort[dma_fault.ctx] = 1;
    if (nms_valid && nms_fault.epoch == epoch[nms_fault.ctx]) must_abort[nms_fault.ctx] = 1;
    if (hist_valid) must_abort[0] = 1;
    if (hist_read_valid && hist_read_fault.epoch == epoch[hist_read_fault.ctx])
      must_abort[hist_read_fault.ctx] = 1;
    must_abort = must_abort & ~aborting;
  endtask

  task automatic check_must_abort();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (must_abort[ctx] && !aborting[ctx]) begin
        mismatch($sformatf("aborting_o[%0d] after an event", ctx), "0", "1");
      end
    end
  endtask

  task automatic check_reset_outputs();
    if (fault_valid !== 1'b0 || abort_req !== '0 || fault_abort !== '0 || aborting !== '0) begin
      mismatch("outputs in reset", $sformatf(
               "%b %b %b %b", fault_valid, abort_req, fault_abort, aborting), "all low");
    end
  endtask

  task automatic apply_reset(int unsigned length);
    rst_ni = 1'b0;
    repeat (length) begin
      @(negedge clk_i);
      drive_random_inputs();
      #1;
      check_reset_outputs();
    end
    reset_env();
    reset_model();
    new_phase();
    must_abort = '0;
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("FAIL tb_fn_fault: cycle watchdog");
    $fatal(1, "cycle watchdog");
  end

  initial begin
    int unsigned missing;
    seen_e kind;
    missing = 0;
    errors  = 0;
    cycle   = 0;
    for (int index = 0; index < NumSeen; index++) seen[index] = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      wdog_limit[ctx]   = $urandom;
      retry_budget[ctx] = 8'($urandom);
    end
    drive_random_inputs();
    reset_env();
    apply_reset($urandom_range(6, 2));

    while (cycle < Cycles) begin
      if (cycle % (Cycles / 3) == Cycles / 3 - 1) begin
        apply_reset($urandom_range(4, 1));
      end
      drive_inputs();
      #1;
      check_outputs();
      check_must_abort();
      note_must_abort();
      step_model();
      update_env();
      cycle++;
      @(negedge clk_i);
    end

    for (int index = 0; index < NumSeen; index++) begin
      kind = seen_e'(index);
      $display("seen %s: %0d", kind.name(), seen[index]);
      if (seen[index] == 0) missing++;
    end
    if (missing != 0) begin
      $error("%0d scenarios never seen", missing);
      $display("FAIL tb_fn_fault: %0d scenarios never seen", missing);
    end else if (errors != 0) begin
      $display("FAIL tb_fn_fault: %0d mismatches", errors);
    end else begin
      $display("PASS tb_fn_fault");
    end
    $finish;
  end

endmodule
