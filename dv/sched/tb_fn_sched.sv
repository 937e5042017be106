// Testbench of the command scheduler
`timescale 1ns / 1ps

module tb_fn_sched;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_sched_tb_pkg::*;

  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned StepLimit = 20000;
  localparam int unsigned EndSlack = 12;
  localparam int unsigned DoneSlack = 12;
  localparam int unsigned RestartLimit = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.3 clk = !clk;

  // DUT ports
  ctx_cfg_t [NumCtx-1:0] cfg;
  logic [NumCtx-1:0] layer_marker, step_start, bank_switch;
  logic [NumCtx-1:0] prog_load_valid, prog_load_ready, prog_load_done, prog_load_error;
  prog_load_t [NumCtx-1:0] prog_load;
  logic [NumCtx-1:0] bank_valid, active_bank, bank_hold;
  logic prog_rd_valid, prog_rd_ready, prog_data_valid;
  prog_rd_req_t prog_rd;
  prog_data_t   prog_data;
  logic launch_valid, launch_ready;
  launch_t launch;
  step_t [NumCtx-1:0] step;
  logic end_valid;
  ctx_t end_ctx;
  logic [NumCtx-1:0] first_issue;
  logic [NumCtx-1:0] squash_req, abort_req, squash_done, abort;
  logic [NumCtx-1:0] host_abort, fault_abort, squash_fault;
  epoch_t [NumCtx-1:0] squash_epoch, abort_epoch, host_epoch, fault_epoch;
  assign abort_req = host_abort | fault_abort;
  for (genvar c = 0; c < NumCtx; c++) begin : g_abort_epoch
    assign abort_epoch[c] = host_abort[c] ? host_epoch[c] : fault_epoch[c];
  end
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] dma_wr_busy, engine_busy;
  logic   fault_valid;
  fault_t fault;
  logic [NumCtx-1:0] has_work, progress;
  logic [NumCtx-1:0] drained;
  queue_mask_t [NumCtx-1:0] queue_empty;
  logic [NumCtx-1:0] ld_valid, ld_ready, ld_cpl_valid;
  logic [NumCtx-1:0] st_valid, st_ready, st_cpl_valid;
  logic [NumCtx-1:0] dwl_valid, dwl_ready, dwl_cpl_valid;
  cmd_t [NumCtx-1:0] ld_cmd, st_cmd, dwl_cmd;
  cpl_t [NumCtx-1:0] ld_cpl, st_cpl, dwl_cpl;
  logic [NumCmpEngines-1:0] cmp_valid, cmp_ready, cmp_cpl_valid;
  cmd_t [NumCmpEngines-1:0] cmp_cmd;
  cpl_t [NumCmpEngines-1:0] cmp_cpl;

  fn_sched dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctx_cfg_i        (cfg),
      .layer_marker_o   (layer_marker),
      .step_start_o     (step_start),
      .bank_switch_o    (bank_switch),
      .prog_load_valid_i(prog_load_valid),
      .prog_load_ready_o(prog_load_ready),
      .prog_load_i      (prog_load),
      .prog_load_done_o (prog_load_done),
      .prog_load_error_o(prog_load_error),
      .bank_valid_o     (bank_valid),
      .active_bank_o    (active_bank),
      .bank_hold_i      (bank_hold),
      .prog_rd_valid_o  (prog_rd_valid),
      .prog_rd_ready_i  (prog_rd_ready),
      .prog_rd_o        (prog_rd),
      .prog_data_valid_i(prog_data_valid),
      .prog_data_i      (prog_data),
      .launch_valid_i   (launch_valid),
      .launch_ready_o   (launch_ready),
      .launch_i         (launch),
      .step_o           (step),
      .end_valid_o      (end_valid),
      .end_ctx_o        (end_ctx),
      .first_issue_o    (first_issue),
      .squash_req_i     (squash_req),
      .squash_epoch_i   (squash_epoch),
      .abort_req_i      (abort_req),
      .abort_epoch_i    (abort_epoch),
      .squash_done_o    (squash_done),
      .squash_fault_o   (squash_fault),
      .abort_o          (abort),
      .epoch_o          (epoch),
      .dma_wr_busy_i    (dma_wr_busy),
      .engine_busy_i    (engine_busy),
      .fault_valid_o    (fault_valid),
      .fault_o          (fault),
      .ctx_has_work_o   (has_work),
      .ctx_progress_o   (progress),
      .drained_o        (drained),
      .queue_empty_o    (queue_empty),
      .ld_cmd_valid_o   (ld_valid),
      .ld_cmd_ready_i   (ld_ready),
      .ld_cmd_o         (ld_cmd),
      .ld_cpl_valid_i   (ld_cpl_valid),
      .ld_cpl_i         (ld_cpl),
      .st_cmd_valid_o   (st_valid),
      .st_cmd_ready_i   (st_ready),
      .st_cmd_o         (st_cmd),
      .st_cpl_valid_i   (st_cpl_valid),
      .st_cpl_i         (st_cpl),
      .dwl_cmd_valid_o  (dwl_valid),
      .dwl_cmd_ready_i  (dwl_ready),
      .dwl_cmd_o        (dwl_cmd),
      .dwl_cpl_valid_i  (dwl_cpl_valid),
      .dwl_cpl_i        (dwl_cpl),
      .cmp_cmd_valid_o  (cmp_valid),
      .cmp_cmd_ready_i  (cmp_ready),
      .cmp_cmd_o        (cmp_cmd),
      .cmp_cpl_valid_i  (cmp_cpl_valid),
      .cmp_cpl_i        (cmp_cpl)
  );

  // Drain status: every counter zero and every queue empty in the END report and from the
  // cycle after squash done, and not stuck there while steps run
  logic [NumCtx-1:0] squash_done_q;
  int drained_low[NumCtx];
  int drain_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      squash_done_q <= '0;
    end else begin
      squash_done_q <= squash_done;
      if (end_valid) begin
        drain_checks++;
        if (!drained[end_ctx] || queue_empty[end_ctx] != '1) begin
          fail($sformatf(
               "ctx %0d END with drained %0b queues empty %b",
               end_ctx,
               drained[end_ctx],
               queue_empty[end_ctx]
               ));
        end
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (squash_done_q[c]) begin
          drain_checks++;
          if (!drained[c] || queue_empty[c] != '1) begin
            fail($sformatf(
                 "ctx %0d after squash done: drained %0b queues empty %b",
                 c,
                 drained[c],
                 queue_empty[c]
                 ));
          end
        end
        if (!drained[c]) drained_low[c]++;
        if (drained[c] && queue_empty[c] != '1) fail($sformatf("ctx %0d drained with a queue", c));
      end
    end
  end

  // Results
  int errors = 0;
  int cycle = 0;
  string first_error = "";

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Scoreboard state
  typedef struct {
    ctx_t ctx;
    epoch_t epoch;
    int due;
    queue_mask_t signal_mask;
    logic stray;
    logic is_cmp;
  } job_t;

  expect_t expected[NumCtx][NumQueues][$];
  int counter[NumCtx][NumQueues][NumQueues];
  epoch_t model_epoch[NumCtx];
  logic draining[NumCtx];
  logic running[NumCtx];
  int drain_start[NumCtx];
  job_t port_jobs[NumCtx][NumQueues][$];
  job_t engine_jobs[NumCmpEngines][$];
  int last_due_port[NumCtx][NumQueues];
  int last_due_engine[NumCmpEngines];
  opcode_e cmp_outstanding[NumCtx][$];
  int current_jobs[NumCtx];
  int streams[NumCtx][3];
  int matmuls[NumCtx][3];
  int write_tail[NumCtx];
  logic tail_armed[NumCtx];
  logic first_pending[NumCtx];
  int first_issue_cycle[NumCtx];
  int launch_cycle[NumCtx];
  int done_cycle[NumCtx];
  int end_ready_count[NumCtx];
  logic busy_history[NumCtx][4];
  logic write_history[NumCtx][4];
  int last_end_cycle = -10;

  // Expected faults and the fault unit model
  logic fault_expected[NumCtx];
  fault_cause_e expected_cause[NumCtx];
  int expected_index[NumCtx];
  int abort_countdown[NumCtx];
  int faults_seen = 0;

  // Stimulus settings
  int ready_percent = 70;
  int max_latency = 30;
  int restarts = 0;
  int worst_restart = 0;
  int issues = 0;
  int stray_completions = 0;

  // Active set model: step registers at step start, layer sizes at markers
  ctx_cfg_t pending_cfg[NumCtx];
  int markers[NumCtx];

  // Program banks model
  logic [InstrW-1:0] running_program[NumCtx][$];
  logic [InstrW-1:0] loaded_program[NumCtx][$];
  logic switch_expected[NumCtx];
  // Held launches keep the running bank and leave a loaded one waiting. The directed case sets
  // hold_next, and other launches are held at random while no switch waits, which must not matter.
  logic switch_held[NumCtx];
  bit hold_next[NumCtx];
  int held_switches = 0;

  // Program memory and the fetch model
  word_t program_memory[ext_addr_t];
  typedef struct {
    ctx_t ctx;
    int index;
    int due;
    ext_addr_t addr;
  } fetch_word_t;
  fetch_word_t fetch_words[$];
  logic inject_load_error = 1'b0;
  logic load_error_armed[NumCtx];

  function automatic int engine_of(opcode_e op);
    case (op)
      OpVector:  return EngineVector;
      OpRotate:  return EngineRotate;
      OpHandoff: return EngineSpec;
      default:   return EngineTensor;
    endcase
  endfunction

  function automatic int ring_of_stream(opcode_e op);
    case (op)
      OpWeightLoad: return 0;
      OpKvLoad: return 1;
      OpDraftLoad: return 2;
      default: return -1;
    endcase
  endfunction

  function automatic int ring_of_matmul(cmd_t cmd);
    matmul_ops_t m;
    m = cmd.operands;
    case (m.weight_src)
      WeightFromWb: return 0;
      WeightFromDraft: return 2;
      default: return 1;
    endcase
  endfunction

  // Requests taken while an abort may start in this cycle
  logic pending_squash[NumCtx];
  logic pending_abort[NumCtx];
  logic model_fault[NumCtx];

  function automatic logic request_now(int c);
    return squash_req[c] || abort_req[c];
  endfunction

  // One issue seen at this edge
  function automatic void check_issue(int c, int q, cmd_t cmd, int engine);
    expect_t e;
    job_t job;
    int due;
    issues++;
    if (draining[c] && !request_now(c)) begin
      fail($sformatf("ctx %0d queue %0d issued while aborting", c, q));
      return;
    end
    if (cmd.ctx != ctx_t'(c)) fail($sformatf("command on ctx %0d port names ctx %0d", c, cmd.ctx));
    if (cmd.epoch != model_epoch[c]) begin
      fail($sformatf("ctx %0d issue with epoch %0d, expected %0d", c, cmd.epoch, model_epoch[c]));
    end
    if (expected[c][q].size() == 0) begin
      fail($sformatf("ctx %0d queue %0d issued %s with nothing expected", c, q, cmd.opcode.name()));
      return;
    end
    e = expected[c][q].pop_front();
    if (cmd.opcode != e.opcode || cmd.operands != e.operands || cmd.ext_addr != e.ext_addr ||
        cmd.size_a != e.size_a || cmd.size_b != e.size_b) begin
      fail($sformatf(
           {
             "ctx %0d queue %0d index %0d: got %s ext %h sizes %0d %0d, ",
             "expected %s ext %h sizes %0d %0d"
           },
           c,
           q,
           e.index,
           cmd.opcode.name(),
           cmd.ext_addr,
           cmd.size_a,
           cmd.size_b,
           e.opcode.name(),
           e.ext_addr,
           e.size_a,
           e.size_b
           ));
    end
    if (engine >= 0 && engine != engine_of(cmd.opcode)) begin
      fail($sformatf("%s issued to engine %0d", cmd.opcode.name(), engine));
    end

    // Parents
    for (int p = 0; p < NumQueues; p++) begin
      if (e.wait_mask[p]) begin
        if (counter[c][p][q] == 0) begin
          fail($sformatf("ctx %0d index %0d issued with cnt[%0d][%0d] zero", c, e.index, p, q));
        end else begin
          counter[c][p][q]--;
        end
      end
    end

    // CMP order and pairing
    if (q == QueueCmp) begin
      foreach (cmp_outstanding[c][i]) begin
        if (cmp_outstanding[c][i] != OpMatmul || cmd.opcode != OpMatmul) begin
          fail($sformatf("ctx %0d %s issued before the previous CMP completed", c, cmd.opcode.name()
               ));
          break;
        end
      end
      cmp_outstanding[c].push_back(cmd.opcode);
      if (cmd.opcode == OpMatmul) begin
        int r;
        r = ring_of_matmul(cmd);
        if (streams[c][r] <= matmuls[c][r]) begin
          fail($sformatf("ctx %0d MATMUL on ring %0d issued before its stream", c, r));
        end
        matmuls[c][r]++;
      end
    end
    if (ring_of_stream(cmd.opcode) >= 0) streams[c][ring_of_stream(cmd.opcode)]++;

    if (first_pending[c]) begin
      first_pending[c] = 1'b0;
      first_issue_cycle[c] = cycle;
    end

    // Engine job with in-order completion
    due = cycle + 1 + int'($urandom % unsigned'(max_latency));
    job.ctx = ctx_t'(c);
    job.epoch = cmd.epoch;
    job.signal_mask = e.signal_mask;
    job.stray = 1'b0;
    job.is_cmp = q == QueueCmp;
    if (engine >= 0) begin
      if (due <= last_due_engine[engine]) due = last_due_engine[engine] + 1;
      last_due_engine[engine] = due;
      job.due = due;
      engine_jobs[engine].push_back(job);
    end else begin
      if (due <= last_due_port[c][q]) due = last_due_port[c][q] + 1;
      last_due_port[c][q] = due;
      job.due = due;
      port_jobs[c][q].push_back(job);
    end
    current_jobs[c]++;
  endfunction

  // A completion leaves an engine model
  function automatic void send_completion(int q, job_t job);
    int c;
    c = job.ctx;
    if (job.stray || job.epoch != model_epoch[c] || draining[c]) begin
      stray_completions++;
      return;
    end
    current_jobs[c]--;
    for (int child = 0; child < NumQueues; child++) begin
      if (job.signal_mask[child]) counter[c][q][child]++;
    end
    if (q == QueueCmp) void'(cmp_outstanding[c].pop_front());
  endfunction

  // Abort of a context as the scoreboard sees it
  function automatic void start_abort(int c);
    draining[c] = 1'b1;
    drain_start[c] = cycle;
    running[c] = 1'b0;
    first_pending[c] = 1'b0;
    model_epoch[c]++;
    for (int q = 0; q < NumQueues; q++) expected[c][q].delete();
    for (int p = 0; p < NumQueues; p++) begin
      for (int q = 0; q < NumQueues; q++) counter[c][p][q] = 0;
    end
    cmp_outstanding[c].delete();
    current_jobs[c] = 0;
    streams[c] = '{default: 0};
    matmuls[c] = '{default: 0};
    fault_expected[c] = 1'b0;

    // Engines drop, finish or lose track of the context's old work
    for (int q = 0; q < NumQueues; q++) begin
      for (int i = port_jobs[c][q].size() - 1; i >= 0; i--) begin
        int pick;
        pick = $urandom % 3;
        if (pick == 0) port_jobs[c][q].delete(i);
        else if (pick == 1) port_jobs[c][q][i].stray = 1'b1;
      end
    end
    for (int e = 0; e < NumCmpEngines; e++) begin
      for (int i = engine_jobs[e].size() - 1; i >= 0; i--) begin
        if (engine_jobs[e][i].ctx == ctx_t'(c)) begin
          int pick;
          pick = $urandom % 3;
          if (pick == 0) engine_jobs[e].delete(i);
          else if (pick == 1) engine_jobs[e][i].stray = 1'b1;
        end
      end
    end
  endfunction

  function automatic logic context_busy(int c, logic writes_only);
    for (int q = 0; q < NumQueues; q++) begin
      if (writes_only && q != QueueSt) continue;
      foreach (port_jobs[c][q][i]) if (!port_jobs[c][q][i].stray) return 1'b1;
    end
    if (writes_only) return write_tail[c] != 0;
    for (int e = 0; e < NumCmpEngines; e++) begin
      foreach (engine_jobs[e][i]) begin
        if (engine_jobs[e][i].ctx == ctx_t'(c) && !engine_jobs[e][i].stray) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic counters_zero(int c);
    for (int p = 0; p < NumQueues; p++) begin
      for (int q = 0; q < NumQueues; q++) if (counter[c][p][q] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Monitor, engine models and fetch model
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Issues of the cycle that ends here
      for (int c = 0; c < NumCtx; c++) begin
        if (ld_valid[c] && ld_ready[c]) check_issue(c, QueueLd, ld_cmd[c], -1);
        if (dwl_valid[c] && dwl_ready[c]) check_issue(c, QueueDwl, dwl_cmd[c], -1);
        if (st_valid[c] && st_ready[c]) check_issue(c, QueueSt, st_cmd[c], -1);
      end
      for (int e = 0; e < NumCmpEngines; e++) begin
        if (cmp_valid[e] && cmp_ready[e]) check_issue(cmp_cmd[e].ctx, QueueCmp, cmp_cmd[e], e);
      end

      for (int c = 0; c < NumCtx; c++) begin
        // Abort pulse and epoch one cycle after the request
        if (abort[c] != (drain_start[c] == cycle - 1 && draining[c])) begin
          fail($sformatf("ctx %0d abort pulse %0b out of place", c, abort[c]));
        end
        if (abort[c] && epoch[c] != model_epoch[c]) begin
          fail($sformatf("ctx %0d epoch %0d, expected %0d", c, epoch[c], model_epoch[c]));
        end

        // Requests of the current epoch start an abort unless the bump is held, and those
        // that arrive while the context drains are merged
        begin
          logic take_squash, take_abort;
          take_squash = squash_req[c] && squash_epoch[c] == model_epoch[c] && running[c];
          take_abort  = abort_req[c] && abort_epoch[c] == model_epoch[c];
          if (draining[c]) begin
            if (take_abort) model_fault[c] = 1'b1;
          end else begin
            pending_squash[c] = (pending_squash[c] && running[c]) || take_squash;
            pending_abort[c]  = pending_abort[c] || take_abort;
            if (pending_squash[c] || pending_abort[c]) begin
              model_fault[c] = pending_abort[c];
              pending_squash[c] = 1'b0;
              pending_abort[c] = 1'b0;
              start_abort(c);
            end
          end
        end

        // Squash done only once the context is idle everywhere
        if (squash_done[c]) begin
          if (!draining[c]) fail($sformatf("ctx %0d squash done without an abort", c));
          if (squash_fault[c] != model_fault[c]) begin
            fail($sformatf(
                 "ctx %0d squash done fault flag %0b, expected %0b",
                 c,
                 squash_fault[c],
                 model_fault[c]
                 ));
          end
          if (busy_history[c][1] || write_history[c][1]) begin
            fail($sformatf("ctx %0d squash done while busy", c));
          end
          draining[c]   = 1'b0;
          done_cycle[c] = cycle;
        end else if (draining[c] && !busy_history[c][1] && !write_history[c][1] &&
                     !busy_history[c][2] && cycle - drain_start[c] > DoneSlack &&
                     !busy_history[c][3]) begin
          if (!busy_history[c][0] && !write_history[c][0]) begin
            fail($sformatf("ctx %0d squash done late", c));
            draining[c] = 1'b0;
          end
        end

        // First issue pulse follows the first issue by one cycle
        if (first_issue[c] != (first_issue_cycle[c] == cycle - 1)) begin
          fail($sformatf("ctx %0d first issue pulse out of place", c));
        end

        // Layer and step markers drive the active set
        if (step_start[c]) begin
          if (bank_switch[c] != (switch_expected[c] && !switch_held[c])) begin
            fail($sformatf(
                 "ctx %0d bank switch %0b, expected %0b (held %0b)",
                 c,
                 bank_switch[c],
                 switch_expected[c],
                 switch_held[c]
                 ));
          end
          if (switch_held[c]) held_switches++;
          else switch_expected[c] = 1'b0;
          switch_held[c] = 1'b0;
          markers[c] = 0;
          cfg[c] <= pending_cfg[c];
        end else if (bank_switch[c]) begin
          fail($sformatf("ctx %0d bank switch without a step start", c));
        end
        if (layer_marker[c]) begin
          markers[c]++;
          for (int i = 0; i < NumLayerSizes; i++) begin
            cfg[c].layer_size[i] <= layer_size_after(pending_cfg[c].layer_size[i], markers[c]);
          end
        end

        // Writes still draining when everything else of the step is done
        if (running[c] && tail_armed[c] && current_jobs[c] == 0 && expected[c][0].size() == 0 &&
            expected[c][1].size() == 0 && expected[c][2].size() == 0 &&
            expected[c][3].size() == 0) begin
          tail_armed[c] = 1'b0;
          if ($urandom % 2) write_tail[c] = 1 + $urandom % 12;
        end

        // END needs an empty context and zero counters, and must not wait long
        if (running[c] && !fault_expected[c] && !draining[c] && current_jobs[c] == 0 &&
            expected[c][0].size() == 0 && expected[c][1].size() == 0 &&
            expected[c][2].size() == 0 && expected[c][3].size() == 0 && !write_history[c][0]) begin
          end_ready_count[c]++;
          if (end_ready_count[c] > EndSlack) begin
            fail($sformatf("ctx %0d END did not retire", c));
            running[c] = 1'b0;
          end
        end else begin
          end_ready_count[c] = 0;
        end
      end

      if (end_valid) begin
        int c;
        int decided;
        c = end_ctx;
        decided = (last_end_cycle == cycle - 1) ? 3 : 2;
        if (!running[c]) fail($sformatf("ctx %0d END retired outside a step", c));
        if (current_jobs[c] != 0) fail($sformatf("ctx %0d END with work outstanding", c));
        for (int q = 0; q < NumQueues; q++) begin
          if (expected[c][q].size() != 0)
            fail($sformatf("ctx %0d END with queue %0d not issued", c, q));
        end
        if (!counters_zero(c)) fail($sformatf("ctx %0d END with a counter non-zero", c));
        if (write_history[c][decided-1]) fail($sformatf("ctx %0d END while writes were busy", c));
        running[c] = 1'b0;
        last_end_cycle = cycle;
      end

      // Faults, and the fault unit asking for the abort
      if (fault_valid && sweep_mode[fault.ctx]) begin
        // The fault unit's part: a fault of the current epoch aborts the context, one of an
        // older epoch is dropped
        int c;
        c = fault.ctx;
        faults_seen++;
        sweep_fault_cycle[c] = cycle;
        sweep_fault_epoch[c] = fault.epoch;
        if (fault.cause != FaultIllegalOpcode || fault.addr != ExtAddrW'(SweepBadIndex)) begin
          fail($sformatf(
               "ctx %0d fault cause %0d at %0d in the squash sweep", c, fault.cause, fault.addr));
        end
        fault_expected[c] = 1'b0;
        if (fault.epoch == model_epoch[c]) begin
          abort_countdown[c] = 1 + $urandom % 4;
          fault_epoch[c] <= fault.epoch;
        end
      end else if (fault_valid) begin
        int c;
        c = fault.ctx;
        faults_seen++;
        if (!fault_expected[c]) begin
          fail($sformatf("ctx %0d unexpected fault cause %0d at %0d", c, fault.cause, fault.addr));
        end else if (fault.cause != expected_cause[c] || fault.addr != ExtAddrW'(expected_index[c]) ||
                     fault.epoch != model_epoch[c]) begin
          fail($sformatf(
               "ctx %0d fault cause %0d at %0d epoch %0d, expected %0d at %0d epoch %0d",
               c,
               fault.cause,
               fault.addr,
               fault.epoch,
               expected_cause[c],
               expected_index[c],
               model_epoch[c]
               ));
        end
        fault_expected[c]  = 1'b0;
        abort_countdown[c] = 1 + $urandom % 4;
        fault_epoch[c] <= fault.epoch;
      end
      for (int c = 0; c < NumCtx; c++) begin
        fault_abort[c] <= 1'b0;
        if (abort_countdown[c] > 0) begin
          abort_countdown[c]--;
          if (abort_countdown[c] == 0) fault_abort[c] <= 1'b1;
        end
      end

      // Completions for the next cycle, one per port
      for (int c = 0; c < NumCtx; c++) begin
        ld_cpl_valid[c]  <= 1'b0;
        dwl_cpl_valid[c] <= 1'b0;
        st_cpl_valid[c]  <= 1'b0;
        for (int q = 0; q < NumQueues; q++) begin
          if (q == QueueCmp) continue;
          if (port_jobs[c][q].size() != 0 && port_jobs[c][q][0].due <= cycle) begin
            job_t job;
            cpl_t cpl;
            job = port_jobs[c][q].pop_front();
            cpl.ctx = job.ctx;
            cpl.epoch = job.epoch;
            send_completion(q, job);
            case (q)
              QueueLd: begin
                ld_cpl_valid[c] <= 1'b1;
                ld_cpl[c] <= cpl;
              end
              QueueDwl: begin
                dwl_cpl_valid[c] <= 1'b1;
                dwl_cpl[c] <= cpl;
              end
              default: begin
                st_cpl_valid[c] <= 1'b1;
                st_cpl[c] <= cpl;
                if ($urandom % 3 == 0) write_tail[c] = 1 + $urandom % 12;
              end
            endcase
          end
        end
        if (write_tail[c] > 0) write_tail[c]--;
      end
      for (int e = 0; e < NumCmpEngines; e++) begin
        cmp_cpl_valid[e] <= 1'b0;
        if (engine_jobs[e].size() != 0 && engine_jobs[e][0].due <= cycle) begin
          job_t job;
          job = engine_jobs[e].pop_front();
          cmp_cpl_valid[e] <= 1'b1;
          cmp_cpl[e] <= '{ctx: job.ctx, epoch: job.epoch};
          send_completion(QueueCmp, job);
        end
      end

      // Busy levels and engine readiness for the next cycle
      for (int c = 0; c < NumCtx; c++) begin
        logic busy, writes;
        busy   = context_busy(c, 1'b0);
        writes = context_busy(c, 1'b1);
        engine_busy[c] <= busy;
        dma_wr_busy[c] <= writes;
        for (int i = 3; i > 0; i--) begin
          busy_history[c][i]  = busy_history[c][i-1];
          write_history[c][i] = write_history[c][i-1];
        end
        busy_history[c][0]  = busy;
        write_history[c][0] = writes;
        ld_ready[c]  <= $urandom % 100 < ready_percent;
        dwl_ready[c] <= $urandom % 100 < ready_percent;
        st_ready[c]  <= $urandom % 100 < ready_percent;
      end
      for (int e = 0; e < NumCmpEngines; e++) cmp_ready[e] <= $urandom % 100 < ready_percent;

      // Program fetch: words return in any order after a random delay
      if (prog_rd_valid && prog_rd_ready) begin
        for (int i = 0; i < prog_rd.words; i++) begin
          fetch_word_t word;
          word.ctx   = prog_rd.ctx;
          word.index = i;
          word.due   = cycle + 4 + int'($urandom % 40);
          word.addr  = prog_rd.addr + ExtAddrW'(WordBytes * i);
          fetch_words.push_back(word);
        end
        load_error_armed[prog_rd.ctx] = inject_load_error;
      end
      prog_rd_ready   <= $urandom % 100 < 60;
      prog_data_valid <= 1'b0;
      if (fetch_words.size() != 0) begin
        int pick;
        pick = int'($urandom % unsigned'(fetch_words.size()));
        if (fetch_words[pick].due <= cycle) begin
          fetch_word_t word;
          word = fetch_words[pick];
          fetch_words.delete(pick);
          prog_data_valid <= 1'b1;
          prog_data.ctx   <= word.ctx;
          prog_data.index <= (ProgAddrW - 1)'(word.index);
          prog_data.data  <= program_memory.exists(word.addr) ? program_memory[word.addr] : '0;
          prog_data.error <= load_error_armed[word.ctx] && word.index == 0;
        end
      end

      if (cycle > CycleLimit) begin
        $display("FAIL tb_fn_sched: cycle limit reached");
        $fatal(1, "cycle limit reached");
      end
    end
  end

  // Watchdog inputs: work flagged while jobs are out, progress only after an issue or completion
  localparam int unsigned WorkSlack = 3;
  localparam int unsigned ProgressSlack = 2;
  localparam int unsigned ActivitySlack = 3;
  int quiet_cycles [NumCtx];
  int loaded_cycles[NumCtx];
  int last_activity[NumCtx];
  int progress_due [NumCtx];

  always @(posedge clk) begin
    if (!rst_n) begin
      if (has_work !== '0 || progress !== '0) fail("work or progress flagged during reset");
      for (int c = 0; c < NumCtx; c++) begin
        quiet_cycles[c]  = 0;
        loaded_cycles[c] = 0;
        last_activity[c] = -10;
        progress_due[c]  = 0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic issued_now, completed_now;
        issued_now = (ld_valid[c] && ld_ready[c]) || (dwl_valid[c] && dwl_ready[c]) ||
            (st_valid[c] && st_ready[c]);
        completed_now = ld_cpl_valid[c] || dwl_cpl_valid[c] || st_cpl_valid[c];
        for (int e = 0; e < NumCmpEngines; e++) begin
          if (cmp_valid[e] && cmp_ready[e] && cmp_cmd[e].ctx == ctx_t'(c)) issued_now = 1'b1;
          if (cmp_cpl_valid[e] && cmp_cpl[e].ctx == ctx_t'(c)) completed_now = 1'b1;
        end

        if ($isunknown({has_work[c], progress[c]})) begin
          fail($sformatf("ctx %0d work or progress unknown", c));
        end

        // Progress within two cycles of an issue, and never without one or a completion
        if (progress[c]) begin
          progress_due[c] = 0;
          if (cycle - last_activity[c] > ActivitySlack) begin
            fail($sformatf("ctx %0d progress without an issue or completion", c));
          end
        end else if (progress_due[c] != 0 && cycle >= progress_due[c]) begin
          fail($sformatf("ctx %0d issued without progress", c));
          progress_due[c] = 0;
        end
        if (issued_now && progress_due[c] == 0) progress_due[c] = cycle + ProgressSlack;
        if (issued_now || completed_now) last_activity[c] = cycle;

        // Work while the context has jobs out, none while it has no step
        if (running[c] || draining[c] || current_jobs[c] != 0) quiet_cycles[c] = 0;
        else quiet_cycles[c]++;
        if (running[c] && !draining[c] && current_jobs[c] != 0) loaded_cycles[c]++;
        else loaded_cycles[c] = 0;
        if (quiet_cycles[c] > WorkSlack && has_work[c]) begin
          fail($sformatf("ctx %0d work flagged without a step", c));
        end
        if (loaded_cycles[c] > WorkSlack && !has_work[c]) begin
          fail($sformatf("ctx %0d jobs out but no work flagged", c));
        end
      end
    end
  end

  // Launch port, shared by both contexts
  // Each context drives its own request bit. When one launch is taken and the other context's
  // launch is presented in the same time step, Verilator may apply the two nonblocking writes of
  // a shared valid out of order and drop the second launch.
  semaphore launch_lock = new(1);
  logic [NumCtx-1:0] launch_request;
  assign launch_valid = |launch_request;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // With +region, steps carry random regions, whose lowest lane position moves the window start
  bit region_steps;
  int moved_windows;

  function automatic step_t random_step();
    step_t s;
    s.tokens = 4'(1 + $urandom % TokenLanes);
    s.position = 32'($urandom % 20000);
    s.floor = ($urandom % 4 == 0) ? 32'($urandom % (s.position + 1)) : '0;
    for (int i = 0; i < TokenLanes; i++) s.token_ids[i] = TokenW'($urandom);
    s.region = chain_region(s.position);
    if (region_steps) begin
      int below;
      below = $urandom % 8;
      if (below > int'(s.position)) below = int'(s.position);
      s.region.base = s.position - 32'(below);
      for (int i = 0; i < TokenLanes; i++) s.region.lane_offset[i] = LaneOffsetW'($urandom);
      s.region.visible = {TokenLanes{TokenLanes'($urandom)}};
    end
    return s;
  endfunction

  function automatic void random_config(int c);
    ctx_cfg_t next;
    next = pending_cfg[c];
    for (int i = 0; i < NumLayerSizes; i++) next.layer_size[i] = SizeW'(1 + $urandom % 3000);
    next.kv_base = ExtAddrW'({$urandom % 32'h0100_0000, 6'b0});
    next.kv_cap_log2 = 4'(KvCapLog2Min + $urandom % (KvCapLog2Max - KvCapLog2Min + 1));
    next.tb_win_base = '0;
    next.tb_win_limit = 16'(TbWords);
    for (int i = 0; i < NumBaseRegsFromHost; i++) begin
      next.base[i] = ExtAddrW'({$urandom % 32'h0100_0000, 6'b0});
    end
    next.rot = random_rotation(rotate_channels(c));
    pending_cfg[c] = next;
  endfunction

  // Launches one step and returns once it is taken; stop_index cuts the expected commands
  task automatic launch_step(int c, int stop_index);
    step_t s;
    interpreter model;
    model = new();
    s = random_step();
    if (lowest_position(s) != longint'(s.position)) moved_windows++;
    launch_lock.get(1);
    while (draining[c] || running[c]) @(posedge clk);
    switch_held[c] = switch_expected[c] && hold_next[c];
    if (switch_expected[c] && !hold_next[c]) running_program[c] = loaded_program[c];
    model.run(running_program[c], pending_cfg[c], s, stop_index);
    for (int q = 0; q < NumQueues; q++) expected[c][q] = model.commands[q];
    launch_request[c] <= 1'b1;
    bank_hold[c] <= hold_next[c] || (!switch_expected[c] && $urandom_range(3, 0) == 0);
    launch.ctx <= ctx_t'(c);
    launch.step <= s;
    do @(posedge clk); while (!launch_ready);
    launch_request[c] <= 1'b0;
    bank_hold[c] <= 1'b0;
    running[c] = 1'b1;
    tail_armed[c] = 1'b1;
    first_pending[c] = 1'b1;
    first_issue_cycle[c] = -10;
    launch_cycle[c] = cycle;
    launch_lock.put(1);
  endtask

  // Launch withdrawn under an abort request, as the speculation controller does. The scheduler's
  // launch check must stay quiet, while the plain handshake rule, kept here as a copy, would fire.
  // The copy of the scheduler's check is also run on a probe that drops a launch without an abort,
  // where it must fire.
  int plain_hold_fired = 0;
  int copy_fired = 0;
  int withdrawals = 0;
  logic probe_valid = 1'b0;
  logic probe_ready = 1'b0;
  logic [NumCtx-1:0] probe_abort = '0;
  launch_t probe_launch = '0;

  plain_hold_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   launch_valid && !launch_ready |=> launch_valid)
  else plain_hold_fired++;

  launch_hold_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   probe_valid && !probe_ready && !probe_abort[probe_launch.ctx] |=> probe_valid)
  else copy_fired++;

  task automatic withdrawn_launch(int c);
    int fired_before;
    wait_idle(c);
    launch_lock.get(1);
    fired_before = plain_hold_fired;
    host_epoch[c] <= model_epoch[c];
    host_abort[c] <= 1'b1;
    launch_request[c] <= 1'b1;
    launch.ctx <= ctx_t'(c);
    launch.step <= random_step();
    @(posedge clk);
    if (launch_ready) fail($sformatf("ctx %0d launch ready in the cycle of its abort", c));
    host_abort[c] <= 1'b0;
    launch_request[c] <= 1'b0;
    repeat (3) @(posedge clk);
    launch_lock.put(1);
    wait_idle(c);
    if (plain_hold_fired == fired_before)
      fail($sformatf("ctx %0d launch was not withdrawn while it waited", c));
    withdrawals++;
  endtask

  task automatic probe_copy();
    int fired_before;
    @(negedge clk);
    probe_launch.ctx = ctx_t'(1);
    probe_valid = 1'b1;
    probe_abort = 2'b10;
    @(negedge clk);
    probe_valid = 1'b0;
    probe_abort = '0;
    repeat (2) @(negedge clk);
    if (copy_fired != 0) fail("the copy of the launch check fired on a withdrawal under an abort");
    fired_before = copy_fired;
    probe_valid  = 1'b1;
    probe_abort  = 2'b01;
    @(negedge clk);
    probe_valid = 1'b0;
    probe_abort = '0;
    repeat (2) @(negedge clk);
    if (copy_fired == fired_before)
      fail("the copy of the launch check missed a withdrawal without an abort");
  endtask

  task automatic wait_idle(int c);
    int start;
    start = cycle;
    while ((running[c] || draining[c] || abort_countdown[c] != 0 || fault_expected[c]) &&
           cycle - start < StepLimit) begin
      @(posedge clk);
    end
    if (cycle - start >= StepLimit) begin
      fail($sformatf(
           "ctx %0d step did not finish: running %0b draining %0b jobs %0d left %0d %0d %0d %0d",
           c,
           running[c],
           draining[c],
           current_jobs[c],
           expected[c][0].size(),
           expected[c][1].size(),
           expected[c][2].size(),
           expected[c][3].size()
           ));
      running[c] = 1'b0;
    end
  endtask

  task automatic run_step(int c);
    launch_step(c, -1);
    wait_idle(c);
  endtask

  // Squash or abort a step after a delay, with a second request merged in some runs
  task automatic squash_step(int c, int delay, int kind);
    int request;
    launch_step(c, -1);
    wait_cycles(delay);

    // Near its end the step may retire first, so we squash it once idle and expect nothing
    if (expected[c][0].size() + expected[c][1].size() + expected[c][2].size() +
        expected[c][3].size() == 0) begin
      wait_idle(c);
      request = drain_start[c];
      squash_epoch[c] <= model_epoch[c];
      squash_req[c]   <= 1'b1;
      @(posedge clk);
      squash_req[c] <= 1'b0;
      repeat (6) @(posedge clk);
      if (drain_start[c] != request) fail($sformatf("ctx %0d squash without a step was taken", c));
      return;
    end

    // A request of an old epoch is dropped
    if ($urandom % 4 == 0) begin
      squash_epoch[c] <= model_epoch[c] - 1'b1;
      squash_req[c]   <= 1'b1;
      @(posedge clk);
      squash_req[c] <= 1'b0;
    end

    squash_epoch[c] <= model_epoch[c];
    host_epoch[c]   <= model_epoch[c];
    case (kind)
      0: squash_req[c] <= 1'b1;
      1: host_abort[c] <= 1'b1;
      default: begin
        squash_req[c] <= 1'b1;
        host_abort[c] <= kind == 3;
      end
    endcase
    request = cycle;
    @(posedge clk);
    squash_req[c] <= 1'b0;
    host_abort[c] <= 1'b0;
    if (kind == 2) begin
      // An abort of the new epoch merges, a squash of the old one is dropped
      host_epoch[c] <= model_epoch[c] + 1'b1;
      host_abort[c] <= 1'b1;
      @(posedge clk);
      host_abort[c] <= 1'b0;
      squash_req[c] <= 1'b1;
      @(posedge clk);
      squash_req[c] <= 1'b0;
    end
    repeat (3) @(posedge clk);
    wait_idle(c);
    if (done_cycle[c] <= request) fail($sformatf("ctx %0d no squash done after the request", c));

    // Restart and measure the time from squash done to the first issue
    launch_step(c, -1);
    while (first_pending[c] && running[c]) @(posedge clk);
    if (first_issue_cycle[c] >= 0) begin
      int latency;
      latency = first_issue_cycle[c] - done_cycle[c];
      restarts++;
      if (latency > worst_restart) worst_restart = latency;
      if (latency > RestartLimit)
        fail($sformatf(
             "ctx %0d restart took %0d cycles (done %0d launch %0d first %0d delay %0d kind %0d)",
             c,
             latency,
             done_cycle[c],
             launch_cycle[c],
             first_issue_cycle[c],
             delay,
             kind
             ));
    end
    wait_idle(c);
  endtask

  // Program load into the idle bank
  task automatic load_program(int c, logic [InstrW-1:0] words[$], ext_addr_t address, int length,
                              logic with_error);
    load_program_start(c, words, address, length, with_error);
    load_program_finish(c, words, with_error);
  endtask

  // The load request alone, returning once the banks have taken it
  task automatic load_program_start(int c, logic [InstrW-1:0] words[$], ext_addr_t address,
                                    int length, logic with_error);
    for (int w = 0; w < (length + 1) / 2; w++) begin
      logic [InstrW-1:0] low, high;
      low = (2 * w < words.size()) ? words[2*w] : '0;
      high = (2 * w + 1 < words.size()) ? words[2*w+1] : '0;
      program_memory[address+ExtAddrW'(WordBytes*w)] = {high, low};
    end
    inject_load_error = with_error;
    prog_load_valid[c]  <= 1'b1;
    prog_load[c].base   <= address;
    prog_load[c].length <= (ProgAddrW + 1)'(length);
    do @(posedge clk); while (!prog_load_ready[c]);
    prog_load_valid[c] <= 1'b0;
  endtask

  // The rest of a load: its completion, after which the next launch runs the loaded program
  task automatic load_program_finish(int c, logic [InstrW-1:0] words[$], logic with_error);
    while (!prog_load_done[c]) @(posedge clk);
    if (prog_load_error[c] != with_error)
      fail($sformatf("ctx %0d load error %0b", c, prog_load_error[c]));
    if (!with_error) begin
      loaded_program[c]  = words;
      switch_expected[c] = 1'b1;
    end
    inject_load_error = 1'b0;
    @(posedge clk);
    if (!bank_valid[c] && !with_error) fail($sformatf("ctx %0d bank not valid after a load", c));
  endtask

  function automatic void random_program(int c, int items, ref logic [InstrW-1:0] words[$]);
    program_gen generator;
    generator = new(c);
    generator.generate_program(items);
    words = generator.words;
  endfunction

  // Faulting programs: a legal prefix, the bad instruction and END
  task automatic fault_step(int c, int cause);
    logic [InstrW-1:0] words[$];
    int bad_index, length, stop;
    kv_load_ops_t kv;
    handoff_ops_t handoff;
    kv = '0;
    kv.head_dim = 8'd64;
    handoff = '0;
    words.push_back(encode(OpKvLoad, '0, '0, kv));
    words.push_back(encode(OpHandoff, '0, '0, handoff));
    bad_index = 2;
    stop = 2;
    case (cause)
      FaultIllegalOpcode:
      words.push_back(encode(opcode_e'(6'h07 + 6'h30 * ($urandom % 2)), '0, '0, '0));
      FaultIllegalMask: begin
        if ($urandom % 2) words.push_back(encode(OpNop, 4'b0001, '0, '0));
        else
          words.push_back(encode(OpVector, 4'b0100, '0, random_operands(OpVector, c, WeightFromWb)
                          ));
      end
      FaultIllegalOperand: begin
        int pick;
        pick = $urandom % 4;
        if (pick == 0) begin
          kv.head_dim = 8'd96;
          words.push_back(encode(OpKvLoad, '0, '0, kv));
        end else if (pick == 1) begin
          words.push_back(encode(
                          OpMatmul,
                          '0,
                          '0,
                          random_operands(
                              OpMatmul, c, c == 0 ? WeightFromDraft : WeightFromWb)
                          ));
        end else if (pick == 2) begin
          vector_ops_t v;
          v = random_operands(OpVector, c, WeightFromWb);
          v.length = '{indirect: 1'b1, value: SizeW'(6 + $urandom % 2)};
          words.push_back(encode(OpVector, '0, '0, v));
        end else begin
          move_ops_t m;
          m = random_operands(OpLoad2d, c, WeightFromWb);
          m.offset = m.offset + 32'd16;
          words.push_back(encode(OpLoad2d, '0, '0, m));
        end
      end
      FaultTbWindow: begin
        move_ops_t m;
        pending_cfg[c].tb_win_base = 15'd1024;
        pending_cfg[c].tb_win_limit = 16'd2048;
        m = '0;
        m.tb_addr = ($urandom % 2) ? 15'd1000 : 15'd2040;
        m.row_words = 12'd16;
        m.rows = 12'd1;
        words.push_back(encode(OpStore2d, '0, '0, m));
      end
      FaultLoopNesting: begin
        int pick;
        pick = $urandom % 3;
        words.push_back(loop_instr(pick == 0 ? OpEndLoop : OpLoop, pick == 2, pick == 1 ? 0 : 2));
      end
      FaultProgramEnd: begin
        words.push_back(encode(OpNop, '0, '0, '0));
        bad_index = 3;
        stop = -1;
      end
      FaultCounterOverflow: begin
        words.delete();
        for (int i = 0; i < 16; i++) words.push_back(encode(OpLoad2d, '0, 4'b1000, '0));
        bad_index = 15;
        stop = -1;
      end
      default: begin
        words.delete();
        words.push_back(encode(OpLoad2d, '0, 4'b1000, '0));
        bad_index = 1;
        stop = -1;
      end
    endcase
    length = words.size();
    if (cause != FaultProgramEnd) begin
      words.push_back(encode(OpEnd, '0, '0, '0));
      length = words.size();
    end else begin
      // The word past the program holds an END that must never be reached
      words.push_back(encode(OpEnd, '0, '0, '0));
    end
    load_program(c, words, 40'h10_0000 + ExtAddrW'(c * 40'h1_0000), length, 1'b0);
    loaded_program[c] = words;
    fault_expected[c] = 1'b1;
    expected_cause[c] = fault_cause_e'(cause);
    expected_index[c] = bad_index;
    launch_step(c, stop);
    wait_idle(c);
    if (fault_expected[c]) fail($sformatf("ctx %0d fault %0d not reported", c, cause));
    pending_cfg[c].tb_win_base  = '0;
    pending_cfg[c].tb_win_limit = 16'(TbWords);
  endtask

  // Decode faults met by a squash of their step. The program decodes an illegal opcode after a
  // run of NOPs, and each step of the sweep gets a squash from a few cycles before to a few
  // cycles after the cycle in which decode finds it. Between them a step faults alone, which
  // shows that the context decodes as before after the squash.
  localparam int SweepBadIndex = 12;
  bit sweep_mode[NumCtx] = '{1'b0, 1'b0};
  int sweep_fault_cycle[NumCtx] = '{-1, -1};
  epoch_t sweep_fault_epoch[NumCtx];
  int sweep_outcomes[3] = '{0, 0, 0};

  task automatic fault_alone(int c, output int delay);
    sweep_mode[c] = 1'b1;
    sweep_fault_cycle[c] = -1;
    fault_expected[c] = 1'b1;
    launch_step(c, SweepBadIndex);
    wait_idle(c);
    sweep_mode[c] = 1'b0;
    delay = sweep_fault_cycle[c] - launch_cycle[c];
    if (sweep_fault_cycle[c] < launch_cycle[c]) begin
      fail($sformatf("ctx %0d: the step of the sweep program did not fault", c));
      delay = 20;
    end else if (sweep_fault_epoch[c] != model_epoch[c] - 1'b1) begin
      fail($sformatf(
           "ctx %0d: fault of the sweep program with epoch %0d, expected %0d",
           c,
           sweep_fault_epoch[c],
           model_epoch[c] - 1'b1
           ));
    end
  endtask

  task automatic squash_fault_sweep(int c);
    logic [InstrW-1:0] words[$];
    int delay;
    int outcome;
    int last_rank;
    int rank[3] = '{2, 0, 1};
    repeat (SweepBadIndex) words.push_back(encode(OpNop, '0, '0, '0));
    words.push_back(encode(opcode_e'(6'h07), '0, '0, '0));
    words.push_back(encode(OpEnd, '0, '0, '0));
    load_program(c, words, 40'h30_0000 + ExtAddrW'(c * 40'h1_0000), words.size(), 1'b0);
    loaded_program[c] = words;
    fault_alone(c, delay);
    last_rank = 0;
    for (int offset = -4; offset <= 3; offset++) begin
      int request;
      epoch_t squashed_epoch;
      sweep_mode[c] = 1'b1;
      sweep_fault_cycle[c] = -1;
      fault_expected[c] = 1'b1;
      launch_step(c, SweepBadIndex);
      squashed_epoch = model_epoch[c];
      while (cycle < launch_cycle[c] + delay - 1 + offset) @(posedge clk);
      squash_epoch[c] <= model_epoch[c];
      squash_req[c]   <= 1'b1;
      request = cycle;
      @(posedge clk);
      squash_req[c] <= 1'b0;
      repeat (3) @(posedge clk);
      wait_idle(c);
      sweep_mode[c] = 1'b0;
      if (done_cycle[c] <= request) fail($sformatf("ctx %0d: no squash done in the sweep", c));

      // In offset order: no fault while the squash comes before decode finds it, then the fault
      // found by the time the squash starts, which still goes out after the epoch bump with the
      // squashed epoch and as late as on its own, then the fault sent before the squash
      if (sweep_fault_cycle[c] < launch_cycle[c]) begin
        outcome = 1;
      end else if (sweep_fault_epoch[c] != squashed_epoch) begin
        outcome = -1;
        fail($sformatf(
             "ctx %0d: fault with epoch %0d after a squash of epoch %0d",
             c,
             sweep_fault_epoch[c],
             squashed_epoch
             ));
      end else if (sweep_fault_cycle[c] > request) begin
        outcome = 2;
        if (sweep_fault_cycle[c] - launch_cycle[c] != delay) begin
          fail($sformatf(
               "ctx %0d: fault at launch + %0d after the squash, alone at + %0d",
               c,
               sweep_fault_cycle[c] - launch_cycle[c],
               delay
               ));
        end
      end else begin
        outcome = 0;
      end
      if (outcome >= 0) begin
        sweep_outcomes[outcome]++;
        if (rank[outcome] < last_rank) begin
          fail($sformatf(
               "ctx %0d: squash at launch + %0d gives a fault %s, after a later one",
               c,
               request - launch_cycle[c],
               outcome == 1 ? "never sent" : "sent"
               ));
        end
        last_rank = rank[outcome];
      end
      $display("ctx %0d squash at launch + %0d, fault %s", c, request - launch_cycle[c],
               sweep_fault_cycle[c] < launch_cycle[c] ? "none" : $sformatf
               ("at launch + %0d with epoch %0d of %0d", sweep_fault_cycle[c] - launch_cycle[c],
                sweep_fault_epoch[c], squashed_epoch));
      fault_alone(c, delay);
    end
  endtask

  // Directed operand cases: the instruction at index 0 and END, with cause 0 for a legal one
  int directed_cases = 0;
  int directed_faults = 0;

  task automatic directed_step(int c, logic [InstrW-1:0] words[$], int cause);
    words.push_back(encode(OpEnd, '0, '0, '0));
    load_program(c, words, 40'h20_0000 + ExtAddrW'(c * 40'h1_0000), words.size(), 1'b0);
    directed_cases++;
    if (cause != 0) begin
      directed_faults++;
      fault_expected[c] = 1'b1;
      expected_cause[c] = fault_cause_e'(cause);
      expected_index[c] = 0;
      launch_step(c, 0);
    end else begin
      launch_step(c, -1);
    end
    wait_idle(c);
    if (fault_expected[c]) fail($sformatf("ctx %0d directed fault %0d not reported", c, cause));
  endtask

  // Reserved operand bits of the instructions that the fetch stage runs itself
  task automatic reserved_operand_cases(int c);
    base_set_ops_t base_set;
    base_add_ops_t base_add;
    logic [InstrW-1:0] words[$];

    words = '{encode(OpNop, '0, '0, OperandW'(1))};
    directed_step(c, words, FaultIllegalOperand);
    words = '{encode(OpLayer, '0, '0, OperandW'(1) << (OperandW - 1))};
    directed_step(c, words, FaultIllegalOperand);

    base_set = '0;
    base_set.reserved = 1'b1;
    words = '{encode(OpBaseSet, '0, '0, base_set)};
    directed_step(c, words, FaultIllegalOperand);

    base_add = '0;
    base_add.reserved[$bits(base_add.reserved)-1] = 1'b1;
    words = '{encode(OpBaseAdd, '0, '0, base_add)};
    directed_step(c, words, FaultIllegalOperand);
  endtask

  // NMSCOPY of at least one word
  task automatic nms_copy_cases(int c);
    int sizes[3] = '{0, 1, 700};
    foreach (sizes[i]) begin
      nms_copy_ops_t n;
      logic [InstrW-1:0] words[$];
      n = random_operands(OpNmsCopy, c, WeightFromWb);
      n.tb_addr = 15'd100;
      n.words = 16'(sizes[i]);
      words.push_back(encode(OpNmsCopy, '0, '0, n));
      directed_step(c, words, sizes[i] >= 1 ? 0 : FaultIllegalOperand);
    end
  endtask

  // DLOAD block lanes, every 6-bit value, each legal one paired with its MATMUL
  task automatic block_lane_cases();
    for (int lanes = 0; lanes < 64; lanes++) begin
      draft_load_ops_t d;
      logic [InstrW-1:0] words[$];
      logic legal;
      legal = lanes inside {1, 2, 4, 8, 16, 32};
      d = random_operands(OpDraftLoad, 1, WeightFromDraft);
      d.block_lanes = 6'(lanes);
      d.k = '{indirect: 1'b0, value: SizeW'(256)};
      d.n = '{indirect: 1'b0, value: SizeW'(128)};
      words.push_back(encode(OpDraftLoad, '0, '0, d));
      words.push_back(encode(OpMatmul, '0, '0, random_operands(OpMatmul, 1, WeightFromDraft)));
      directed_step(1, words, legal ? 0 : FaultIllegalOperand);
    end
  endtask

  // One ROTATE under the given settings. The verdict comes from the reference rules, and the
  // intended one is checked against it so that a slip in the case table shows.
  task automatic rotate_case(int c, rot_cfg_t rot, size_op_t length, int layer_size, tb_addr_t work,
                             int intended);
    rotate_ops_t r;
    logic [InstrW-1:0] words[$];
    int resolved, cause;
    pending_cfg[c].rot = rot;
    pending_cfg[c].layer_size[0] = SizeW'(layer_size);
    resolved = length.indirect ? layer_size : int'(length.value);
    if (!rotation_legal(rot, resolved)) cause = FaultIllegalOperand;
    else if (int'(work) + resolved > int'(pending_cfg[c].tb_win_limit)) cause = FaultTbWindow;
    else cause = 0;
    if (cause != intended) begin
      fail(
          $sformatf(
          "rotate case n %0d length %0d: reference %0d, table %0d", rot.n, resolved, cause, intended
          ));
    end
    r = '0;
    r.src = 15'd0;
    r.dest = 15'd8192;
    r.work = work;
    r.length = length;
    words.push_back(encode(OpRotate, '0, '0, r));
    directed_step(c, words, cause);
  endtask

  function automatic rot_cfg_t rotation(int n, rot_pass_t upper, rot_pass_t lower);
    rot_cfg_t rot;
    rot = '0;
    rot.n = 15'(n);
    rot.upper = upper;
    rot.lower = lower;
    return rot;
  endfunction

  function automatic size_op_t immediate(int value);
    return '{indirect: 1'b0, value: SizeW'(value)};
  endfunction

  task automatic rotate_cases(int c);
    rot_cfg_t rot;
    size_op_t layer;
    int n;
    layer = '{indirect: 1'b1, value: SizeW'(0)};
    n = rotate_channels(c);

    // Length against n, as an immediate and as a layer size
    rot = random_rotation(n);
    rotate_case(c, rot, immediate(n), 1, 15'd16384, 0);
    rotate_case(c, rot, immediate(n + 64), 1, 15'd16384, FaultIllegalOperand);
    rotate_case(c, rot, immediate(n - 64), 1, 15'd16384, FaultIllegalOperand);
    rotate_case(c, rot, immediate(n - 1), 1, 15'd16384, FaultIllegalOperand);
    rotate_case(c, rot, layer, n, 15'd16384, 0);
    rotate_case(c, rot, layer, n + 32, 15'd16384, FaultIllegalOperand);

    // ROT_N 0 stands for 16,384, and n must be a multiple of 64 and at most 16,384
    rotate_case(c, rotation(0, make_pass(6, 32, 8), make_pass(1, 1, 0)), immediate(16384), 1,
                15'd16384, 0);
    rotate_case(c, rotation(16384, make_pass(6, 32, 8), make_pass(1, 1, 0)), immediate(16384), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1000, make_pass(3, 1, 125), make_pass(1, 1, 0)), immediate(1000), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(1920, make_pass(5, 15, 4), make_pass(1, 1, 0)), immediate(1920), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1736, make_pass(3, 31, 7), make_pass(1, 1, 0)), immediate(1736), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(16448, make_pass(6, 1, 255), make_pass(6, 1, 2)), immediate(16448), 1,
                15'd16384, FaultIllegalOperand);

    // Passes within n and covering it, a pass of no blocks skipped
    rotate_case(c, rotation(1792, make_pass(6, 28, 1), make_pass(6, 1, 0)), immediate(1792), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1792, make_pass(6, 29, 1), make_pass(6, 1, 0)), immediate(1792), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(1792, make_pass(6, 28, 1), make_pass(6, 29, 1)), immediate(1792), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(1792, make_pass(6, 16, 1), make_pass(6, 11, 1)), immediate(1792), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(1792, make_pass(6, 16, 1), make_pass(6, 12, 1)), immediate(1792), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1792, make_pass(6, 16, 1), make_pass(6, 16, 1)), immediate(1792), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1792, make_pass(6, 16, 0), make_pass(1, 28, 32)), immediate(1792), 1,
                15'd16384, 0);
    rotate_case(c, rotation(1792, make_pass(6, 16, 0), make_pass(6, 28, 0)), immediate(1792), 1,
                15'd16384, FaultIllegalOperand);
    rotate_case(c, rotation(1792, make_pass(4, 7, 16), make_pass(1, 1, 0)), immediate(1792), 1,
                15'd16384, 0);

    // The work area holds length words
    rot = rotation(1792, make_pass(6, 28, 1), make_pass(6, 1, 0));
    rotate_case(c, rot, immediate(1792), 1, 15'(TbWords - 1792), 0);
    rotate_case(c, rot, immediate(1792), 1, 15'(TbWords - 1791), FaultTbWindow);
    rotate_case(c, rot, immediate(1792), 1, 15'(TbWords - 2), FaultTbWindow);
  endtask

  // Words of the rows a VECTOR function reads at src_a (operand 0) and src_b (1) and writes at
  // dest (2), as the interface specification lists them, and 0 for an operand it does not use
  function automatic int vector_words(vector_ops_t v, int k, int operand);
    int size, channel, tokens, head;
    size = v.elem == ElemInt8 ? 1 : v.elem == ElemFp16 ? 2 : 4;
    channel = (k * size + 3) / 4;
    tokens = 8 * ((k * size + 31) / 32);
    head = int'(v.imm[8:0]);
    case (v.func)
      VecRmsNorm: return operand == 1 ? (k + 7) / 8 : k;
      VecRope: return operand == 1 ? (k >= head ? head : (k + head + 1) / 2) : k;
      VecSwiglu, VecAdd: return k;
      VecQuantize: return operand == 1 ? 0 : operand == 2 ? (k + 3) / 4 + 1 : k;
      VecRequant: return operand == 1 ? 0 : operand == 2 ? (k + 3) / 4 : k;
      VecToFp16: return operand == 1 ? 0 : operand == 2 ? (k + 1) / 2 : k;
      VecToFp32: return operand == 1 ? 0 : operand == 0 ? (k + 1) / 2 : k;
      VecTranspose: return operand == 1 ? 0 : ((operand == 0) == v.imm[0]) ? channel : tokens;
      VecCopy: return operand == 1 ? 0 : channel;
      default: return operand == 1 ? 0 : k;
    endcase
  endfunction

  // VECTOR rows against a TB window of [1024, 4096): each operand the function uses is put so
  // that its last row ends at the limit, which is legal, and one word further, which faults
  // with cause 4. The others stay inside, and an unused src_b lies below the window.
  task automatic vector_window_cases(int c);
    int Base, Limit;
    Base = 1024;
    Limit = 4096;
    pending_cfg[c].tb_win_base = 15'(Base);
    pending_cfg[c].tb_win_limit = 16'(Limit);
    for (int func = 0; func <= int'(VecScale); func++) begin
      for (int variant = 0; variant < 6; variant++) begin
        vector_ops_t v;
        int k;
        if (variant >= (func == int'(VecTranspose) ? 6 : func == int'(VecCopy) ? 3 : 1)) break;
        v = '0;
        v.func = vec_func_e'(func);
        v.elem = elem_type_e'(func inside {VecTranspose, VecCopy} ? variant % 3 : $urandom % 3);
        v.imm = func == int'(VecTranspose) ? 32'(variant / 3) : $urandom;
        k = random_range(1, 300);
        if (func == int'(VecRope)) begin
          v.imm = 32'(1) << random_range(1, 8);
          k = 2 * random_range(1, 150);
        end
        v.length = immediate(k);
        for (int operand = 0; operand < 3; operand++) begin
          int words;
          words = vector_words(v, k, operand);
          if (words == 0) continue;
          for (int past = 0; past < 2; past++) begin
            logic [InstrW-1:0] vector_program[$];
            vector_ops_t placed;
            int start;
            placed = v;
            placed.src_a = 15'(Base);
            placed.src_b = vector_words(v, k, 1) == 0 ? 15'(Base - 1) : 15'(Base + 800);
            placed.dest = 15'(Base + 1600);
            start = Limit - words + past;
            case (operand)
              0: placed.src_a = 15'(start);
              1: placed.src_b = 15'(start);
              default: placed.dest = 15'(start);
            endcase
            vector_program.push_back(encode(OpVector, '0, '0, placed));
            directed_step(c, vector_program, past ? FaultTbWindow : 0);
          end
        end
      end
    end
    pending_cfg[c].tb_win_base  = '0;
    pending_cfg[c].tb_win_limit = 16'(TbWords);
  endtask

  // Test sequence
  initial begin
    logic [InstrW-1:0] words[$];
    int seed;

    #0.5 rst_n = 1'b0;
    // The simulator seeds the random generator, and +seed overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    region_steps = $test$plusargs("region");
    moved_windows = 0;

    cfg = '0;
    prog_load_valid = '0;
    prog_load = '0;
    prog_rd_ready = 1'b0;
    prog_data_valid = 1'b0;
    prog_data = '0;
    launch_request = '0;
    bank_hold = '0;
    launch = '0;
    squash_req = '0;
    host_abort = '0;
    fault_abort = '0;
    squash_epoch = '0;
    host_epoch = '0;
    fault_epoch = '0;
    dma_wr_busy = '0;
    engine_busy = '0;
    ld_ready = '0;
    st_ready = '0;
    dwl_ready = '0;
    cmp_ready = '0;
    ld_cpl_valid = '0;
    st_cpl_valid = '0;
    dwl_cpl_valid = '0;
    cmp_cpl_valid = '0;
    ld_cpl = '0;
    st_cpl = '0;
    dwl_cpl = '0;
    cmp_cpl = '0;
    for (int c = 0; c < NumCtx; c++) begin
      model_epoch[c] = '0;
      draining[c] = 1'b0;
      running[c] = 1'b0;
      drain_start[c] = -10;
      current_jobs[c] = 0;
      write_tail[c] = 0;
      tail_armed[c] = 1'b0;
      first_pending[c] = 1'b0;
      first_issue_cycle[c] = -10;
      done_cycle[c] = 0;
      end_ready_count[c] = 0;
      fault_expected[c] = 1'b0;
      abort_countdown[c] = 0;
      pending_squash[c] = 1'b0;
      pending_abort[c] = 1'b0;
      model_fault[c] = 1'b0;
      switch_expected[c] = 1'b0;
      switch_held[c] = 1'b0;
      hold_next[c] = 1'b0;
      load_error_armed[c] = 1'b0;
      markers[c] = 0;
      streams[c] = '{default: 0};
      matmuls[c] = '{default: 0};
      for (int i = 0; i < 4; i++) begin
        busy_history[c][i]  = 1'b0;
        write_history[c][i] = 1'b0;
      end
      for (int q = 0; q < NumQueues; q++) begin
        last_due_port[c][q] = 0;
        for (int p = 0; p < NumQueues; p++) counter[c][q][p] = 0;
      end
      pending_cfg[c] = '0;
      random_config(c);
    end
    for (int e = 0; e < NumCmpEngines; e++) last_due_engine[e] = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (bank_valid != '0) fail("banks valid after reset");

    // Programs for both contexts
    for (int c = 0; c < NumCtx; c++) begin
      random_program(c, 40, words);
      load_program(c, words, 40'h1000 + ExtAddrW'(c * 40'h8000), words.size(), 1'b0);
    end

    // Steps on both contexts at once
    fork
      for (int i = 0; i < 6; i++) begin
        random_config(0);
        run_step(0);
      end
      for (int i = 0; i < 6; i++) begin
        random_config(1);
        run_step(1);
      end
    join

    // Squash at every stage of the first cycles and at random points, other context busy
    for (int delay = 0; delay < 16; delay++) begin
      fork
        squash_step(delay % 2, delay, delay % 4);
        run_step(1 - delay % 2);
      join
    end
    for (int i = 0; i < 10; i++) begin
      fork
        squash_step(0, int'($urandom % 150), int'($urandom % 4));
        squash_step(1, int'($urandom % 150), int'($urandom % 4));
      join
    end

    // Abort while idle
    host_epoch[1] <= model_epoch[1];
    host_abort[1] <= 1'b1;
    @(posedge clk);
    host_abort[1] <= 1'b0;
    repeat (2) @(posedge clk);
    wait_idle(1);

    // Background load during a step, which keeps its bank
    ready_percent = 30;
    random_program(1, 30, words);
    fork
      run_step(1);
      begin
        while (first_pending[1] || !running[1]) @(posedge clk);
        load_program(1, words, 40'h4_0000, words.size(), 1'b0);
        if (!running[1]) $display("note: the step ended before the background load did");
      end
    join
    ready_percent = 70;
    run_step(1);

    // A program loaded while the context is between steps waits for its launch. A second load
    // before that launch keeps the waiting bank and fills the other, which the context ran last:
    // a launch during the second load runs the first program, and the launch after the second
    // load has completed runs the second one. With both loads complete before the launch, the
    // launch runs the second program.
    begin
      logic [InstrW-1:0] first_words[$];
      logic [InstrW-1:0] second_words[$];
      bit second_done;
      bit launched_in_load;
      random_program(1, 20, first_words);
      random_program(1, 200, second_words);
      load_program(1, first_words, 40'h8_0000, first_words.size(), 1'b0);
      load_program_start(1, second_words, 40'h9_0000, second_words.size(), 1'b0);
      second_done = 1'b0;
      launched_in_load = 1'b0;
      fork
        begin
          launch_step(1, -1);
          launched_in_load = !second_done;
        end
        begin
          load_program_finish(1, second_words, 1'b0);
          second_done = 1'b1;
        end
      join
      if (!launched_in_load) fail("ctx 1 launch not taken during the second program load");
      wait_idle(1);
      run_step(1);
      random_program(1, 20, first_words);
      random_program(1, 30, second_words);
      load_program(1, first_words, 40'hA_0000, first_words.size(), 1'b0);
      load_program(1, second_words, 40'hB_0000, second_words.size(), 1'b0);
      run_step(1);
    end

    // Held launches, as in a tree of the draft, run the old program and keep the loaded bank
    // waiting, and the first launch that is not held takes it
    random_program(1, 30, words);
    load_program(1, words, 40'hC_0000, words.size(), 1'b0);
    hold_next[1] = 1'b1;
    run_step(1);
    run_step(1);
    hold_next[1] = 1'b0;
    if (!bank_valid[1] || !switch_expected[1])
      fail("ctx 1 loaded bank not waiting after held launches");
    run_step(1);
    if (switch_expected[1]) fail("ctx 1 loaded bank not taken by the launch after the held ones");
    if (held_switches != 2)
      fail($sformatf("%0d held launches with a bank waiting, expected 2", held_switches));

    // A failed load leaves the running program in place
    random_program(0, 20, words);
    load_program(0, words, 40'h5_0000, words.size(), 1'b1);
    run_step(0);

    // New programs on both contexts, then faults of every decode and counter cause
    for (int c = 0; c < NumCtx; c++) begin
      random_program(c, 60, words);
      load_program(c, words, 40'h6_0000 + ExtAddrW'(c * 40'h8000), words.size(), 1'b0);
      run_step(c);
    end
    for (int cause = 1; cause <= 8; cause++) begin
      fault_step(cause % 2, cause);
    end

    // Directed operand rules, then the random settings again
    for (int c = 0; c < NumCtx; c++) begin
      nms_copy_cases(c);
      rotate_cases(c);
      vector_window_cases(c);
      reserved_operand_cases(c);
    end
    block_lane_cases();
    for (int c = 0; c < NumCtx; c++) random_config(c);
    for (int c = 0; c < NumCtx; c++) begin
      random_program(c, 40, words);
      load_program(c, words, 40'h7_0000 + ExtAddrW'(c * 40'h8000), words.size(), 1'b0);
      run_step(c);
    end

    if ($test$plusargs("squash_fault")) begin
      for (int c = 0; c < NumCtx; c++) squash_fault_sweep(c);
      $display(
          "tb_fn_sched: squash sweep: fault sent before the squash %0d, never %0d, after the squash started %0d",
          sweep_outcomes[0], sweep_outcomes[1], sweep_outcomes[2]);
      if (sweep_outcomes[0] == 0 || sweep_outcomes[1] == 0)
        fail("the squash sweep did not reach both sides of the fault");
      if (sweep_outcomes[2] == 0) fail("no fault found by the time its squash started was sent");
    end

    for (int c = 0; c < NumCtx; c++) withdrawn_launch(c);
    probe_copy();
    $display("tb_fn_sched: %0d launches withdrawn under an abort, plain hold check fired %0d times",
             withdrawals, plain_hold_fired);

    repeat (50) @(posedge clk);
    $display("tb_fn_sched: %0d cycles, %0d issues, %0d faults, %0d old completions", cycle, issues,
             faults_seen, stray_completions);
    $display("tb_fn_sched: %0d restarts, worst restart %0d cycles", restarts, worst_restart);
    $display("tb_fn_sched: %0d directed operand cases, %0d of them faulting", directed_cases,
             directed_faults);
    if (directed_cases == 0) fail("no directed operand cases ran");
    $display("tb_fn_sched: %0d drain status checks, drained low for %0d and %0d cycles",
             drain_checks, drained_low[0], drained_low[1]);
    if (drain_checks == 0 || drained_low[0] == 0 || drained_low[1] == 0) begin
      fail("drain status never checked or never low");
    end
    if (issues == 0) fail("nothing issued");
    if (region_steps) begin
      $display("tb_fn_sched: %0d steps with the window start moved by the region", moved_windows);
      if (moved_windows == 0) fail("no region moved the window start");
    end
    if (errors == 0) begin
      $display("PASS tb_fn_sched");
    end else begin
      $display("FAIL tb_fn_sched: %s", first_error);
    end
    $finish;
  end

endmodule
