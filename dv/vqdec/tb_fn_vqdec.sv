// Draft decompressor testbench: model-decoded draft matrices, copies, errors and aborts

`timescale 1ns / 1ps

module tb_fn_vqdec;
  import fn_pkg::*;
  import fn_axi_pkg::*;

  localparam int unsigned TimeoutCycles = 3_000_000;
  localparam int unsigned BusyDropCycles = 40;
  localparam real RateTarget = 0.90;
  localparam addr_t CopyBase = 40'h1_0000_0000;
  localparam int unsigned QueueMatrices = 5;
  localparam int unsigned QueueHold = 3000;

  logic clk_i = 1'b0;
  logic rst_ni;
  always #1.3 clk_i = ~clk_i;

  // DUT ports
  nm_rd_req_t nm_req;
  nm_rd_rsp_t nm_rsp;
  epoch_t [NumCtx-1:0] epoch = '0;
  logic [NumCtx-1:0] abort = '0;
  logic [NumCtx-1:0] busy;
  logic [NumCtx-1:0] cmd_valid = '0;
  logic [NumCtx-1:0] cmd_ready;
  cmd_t [NumCtx-1:0] cmd = '0;
  logic [NumCtx-1:0] cpl_valid;
  cpl_t [NumCtx-1:0] cpl;
  logic draft_valid;
  logic draft_ready = 1'b0;
  draft_beat_t draft;
  logic [1:0] spad_valid;
  logic [1:0] spad_ready = '0;
  logic [1:0] spad_done = '0;
  spad_req_t [1:0] spad;
  logic fault_valid;
  fault_t fault;
  logic [NumCtx-1:0] stale_error;
  logic cb_read;
  logic [7:0] weights;

  fn_vqdec dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_nm_req_o (nm_req),
      .m_axi_nm_rsp_i (nm_rsp),
      .epoch_i        (epoch),
      .abort_i        (abort),
      .busy_o         (busy),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .draft_valid_o  (draft_valid),
      .draft_ready_i  (draft_ready),
      .draft_o        (draft),
      .spad_wr_valid_o(spad_valid),
      .spad_wr_ready_i(spad_ready),
      .spad_wr_o      (spad),
      .spad_wr_done_i (spad_done),
      .fault_valid_o  (fault_valid),
      .fault_o        (fault),
      .stale_error_o  (stale_error),
      .cb_read_o      (cb_read),
      .weights_o      (weights)
  );

  fn_nms_model #(
      .MinLatency(16),
      .MaxLatency(320),
      .BackpressurePct(10),
      .Name("nms")
  ) u_nms (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .rd_req_i(nm_req),
      .rd_rsp_o(nm_rsp)
  );

  // Bookkeeping
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  string test_name = "random";
  string case_dir;
  int unsigned seed = 1;

  always @(posedge clk_i) cycle++;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Matrices from the case
  typedef struct {
    addr_t base;
    int unsigned book_offset;
    int unsigned k;
    int unsigned n;
    int unsigned lanes;
    int unsigned span_log2;
    int unsigned beats;
    int unsigned books;
    int unsigned first;
  } matrix_t;

  matrix_t matrices[$];
  logic [511:0] stream[$];

  task automatic load_case();
    string command;
    int fd, status;
    matrix_t m;
    logic [511:0] word;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR for the generated case");
    end
    command = $sformatf(
        "python3 dv/vqdec/gen_vqdec_case.py %s --seed %0d%s",
        case_dir,
        seed,
        test_name == "random" ? "" : {" --", test_name}
    );
    status = $system(command);
    if (status != 0) $fatal(1, "case generator exited with %0d", status);
    if (u_nms.load_image({case_dir, "/nms.img"}) <= 0) $fatal(1, "empty NMS image");
    fd = $fopen({case_dir, "/matrices.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/matrices.txt", case_dir);
    while ($fscanf(
        fd,
        "%h %h %d %d %d %d %d %d",
        m.base,
        m.book_offset,
        m.k,
        m.n,
        m.lanes,
        m.span_log2,
        m.beats,
        m.books
    ) == 8) begin
      int wf;
      m.first = stream.size();
      wf = $fopen($sformatf("%s/weights%0d.hex", case_dir, matrices.size()), "r");
      if (wf == 0) $fatal(1, "cannot open the weights of matrix %0d", matrices.size());
      for (int beat = 0; beat < m.beats; beat++) begin
        if ($fscanf(wf, "%h", word) != 1) $fatal(1, "short weight file");
        stream.push_back(word);
      end
      $fclose(wf);
      matrices.push_back(m);
    end
    $fclose(fd);
    $display("case %s: %0d matrices, %0d beats", case_dir, matrices.size(), stream.size());
  endtask

  // Jobs
  typedef enum {
    JobDraft,
    JobCopy
  } job_kind_e;

  typedef enum {
    PlanNone,
    PlanAbortMidStream,
    PlanError,
    PlanStaleError,
    PlanOldEpoch
  } plan_e;

  typedef struct {
    int id;
    job_kind_e kind;
    int unsigned matrix;
    addr_t addr;
    int unsigned words;
    int unsigned tb_addr;
    plan_e plan;
    int unsigned abort_at;
    resp_e resp;
    addr_t error_lo;
  } job_t;

  int next_job = 0;

  function automatic cmd_t make_cmd(int ctx, job_t job);
    cmd_t c;
    c = '0;
    c.ctx = ctx_t'(ctx);
    c.epoch = job.plan == PlanOldEpoch ? epoch_t'(epoch[ctx] - 1) : epoch[ctx];
    if (job.kind == JobDraft) begin
      draft_load_ops_t ops;
      matrix_t m = matrices[job.matrix];
      ops = '0;
      ops.codebook_offset = 24'(m.book_offset);
      ops.k = '{indirect: 1'b0, value: SizeW'(m.k)};
      ops.n = '{indirect: 1'b0, value: SizeW'(m.n)};
      ops.block_lanes = 6'(m.lanes);
      ops.block_span_log2 = 5'(m.span_log2);
      c.opcode = OpDraftLoad;
      c.operands = OperandW'(ops);
      c.ext_addr = m.base;
      c.size_a = SizeW'(m.k);
      c.size_b = SizeW'(m.n);
    end else begin
      nms_copy_ops_t ops;
      ops = '0;
      ops.tb_addr = tb_addr_t'(job.tb_addr);
      ops.words = 16'(job.words);
      c.opcode = OpNmsCopy;
      c.operands = OperandW'(ops);
      c.ext_addr = job.addr;
    end
    return c;
  endfunction

  // Expected completions, draft beats, faults and TB words
  typedef struct {
    epoch_t epoch;
    job_t   job;
  } expect_cpl_t;

  expect_cpl_t expect_cpl[NumCtx][$];
  int unsigned expect_beats[$];
  int unsigned expect_last[$];
  job_t expect_fault[NumCtx][$];
  logic [255:0] tb_expect[int];
  logic [255:0] tb_mem[int];
  int unsigned consumed = 0;
  int unsigned flushed = 0;
  bit handshake_before = 1'b0;
  int unsigned cb_reads = 0;
  longint unsigned weight_count = 0;
  int unsigned stale_errors = 0;
  int unsigned stale_planned = 0;
  int unsigned books_clean = 0;
  int unsigned books_started = 0;
  int unsigned completions[NumCtx] = '{0, 0};
  bit aborting[NumCtx] = '{0, 0};
  bit abort_request[NumCtx] = '{0, 0};
  int unsigned draft_ready_pct = 80;
  int unsigned spad_ready_pct = 85;
  int unsigned matrix_cpl = 0;

  // Accepted command
  int trace_word = -1;
  task automatic accepted(int ctx, job_t job, cmd_t c);
    if ($test$plusargs("trace")) begin
      $display("%0d: context %0d takes job %0d plan %s epoch %0d words %0d tb %0d addr %h", cycle,
               ctx, job.id, job.plan.name(), c.epoch, job.words, job.tb_addr, job.addr);
    end
    if (job.plan == PlanOldEpoch) return;
    expect_cpl[ctx].push_back('{epoch: c.epoch, job: job});
    if (job.plan == PlanError) expect_fault[ctx].push_back(job);
    if (job.kind == JobDraft) begin
      matrix_t m = matrices[job.matrix];
      for (int beat = 0; beat < m.beats; beat++) begin
        expect_beats.push_back(m.first + beat);
        expect_last.push_back(beat == m.beats - 1);
      end
      books_started += m.books;
    end else begin
      for (int w = 0; w < job.words; w++) begin
        automatic logic [511:0] beat = u_nms.read_word(job.addr + addr_t'((w / 2) * 64));
        tb_expect[(job.tb_addr+w)%TbWords] = (w % 2) ? beat[511:256] : beat[255:0];
      end
    end
  endtask

  // Command offer of one context, given up when the context aborts
  task automatic offer(int ctx, job_t job, output bit taken);
    cmd_t c;
    taken = 1'b0;
    @(negedge clk_i);
    while (aborting[ctx]) @(negedge clk_i);
    c = make_cmd(ctx, job);
    cmd[ctx] = c;
    cmd_valid[ctx] = 1'b1;
    forever begin
      @(posedge clk_i);
      if (abort[ctx]) break;
      if (cmd_ready[ctx]) begin
        taken = 1'b1;
        accepted(ctx, job, c);
        break;
      end
    end
    @(negedge clk_i);
    cmd_valid[ctx] = 1'b0;
  endtask

  // Abort of one context: the pulse and the epoch step share a cycle, as the scheduler makes them
  task automatic do_abort(int ctx);
    int unsigned waited = 0;
    aborting[ctx] = 1'b1;
    @(negedge clk_i);
    if ($test$plusargs("trace")) $display("%0d: abort of context %0d", cycle, ctx);
    abort[ctx] = 1'b1;
    epoch[ctx] = epoch[ctx] + 1'b1;
    expect_cpl[ctx].delete();
    expect_fault[ctx].delete();
    if (ctx == 1) begin
      expect_beats.delete();
      expect_last.delete();
    end
    @(negedge clk_i);
    abort[ctx] = 1'b0;
    while (busy[ctx]) begin
      @(negedge clk_i);
      waited++;
      if (waited == BusyDropCycles) fail($sformatf("busy of context %0d still high", ctx));
    end
    aborting[ctx] = 1'b0;
  endtask

  always @(posedge clk_i) begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (abort_request[ctx] && !aborting[ctx]) begin
        abort_request[ctx] = 1'b0;
        fork
          automatic int c = ctx;
          do_abort(c);
        join_none
      end
    end
  end

  // Completions
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (cpl_valid[ctx]) begin
          if (expect_cpl[ctx].size() == 0) begin
            fail($sformatf("unexpected completion of context %0d", ctx));
          end else begin
            automatic expect_cpl_t e = expect_cpl[ctx].pop_front();
            completions[ctx]++;
            if (cpl[ctx].ctx != ctx_t'(ctx) || cpl[ctx].epoch != e.epoch) begin
              fail($sformatf(
                   "completion of context %0d with epoch %0d, expected %0d",
                   ctx,
                   cpl[ctx].epoch,
                   e.epoch
                   ));
            end
            if (e.job.plan == PlanError) fail("completion of a command with an error");
            check_done(ctx, e.job);
          end
        end
      end
    end
  end

  // A completed copy has every word in the TB, a completed DLOAD every beat read exactly once
  function automatic void check_done(int ctx, job_t job);
    if (job.kind == JobCopy) begin
      for (int w = 0; w < job.words; w++) begin
        automatic int a = (job.tb_addr + w) % TbWords;
        automatic logic [511:0] beat = u_nms.read_word(job.addr + addr_t'((w / 2) * 64));
        if (!tb_mem.exists(a) || tb_mem[a] !== ((w % 2) ? beat[511:256] : beat[255:0])) begin
          fail($sformatf(
               "copy %0d of context %0d (%0d words at %0d): TB word %0d %s",
               job.id,
               ctx,
               job.words,
               job.tb_addr,
               a,
               tb_mem.exists(
                   a
               ) ? "wrong" : "missing"
               ));
          break;
        end
      end
    end else begin
      matrix_t m = matrices[job.matrix];
      int unsigned index_beats = (m.beats + 1) / 2;
      matrix_cpl++;
      for (int beat = 0; beat < index_beats; beat++) begin
        automatic int unsigned reads = u_nms.beat_reads(m.base + addr_t'(beat * 64));
        if (reads != 1) begin
          fail($sformatf("matrix %0d: index beat %0d read %0d times", job.matrix, beat, reads));
          break;
        end
      end
      for (int beat = 0; beat < m.books * 8; beat++) begin
        automatic
        int unsigned
        reads = u_nms.beat_reads(
            m.base + addr_t'(m.book_offset + beat * 64)
        );
        if (reads != 1) begin
          fail($sformatf("matrix %0d: codebook beat %0d read %0d times", job.matrix, beat, reads));
          break;
        end
      end
    end
  endfunction

  // Tensor side
  always @(negedge clk_i) draft_ready <= chance(draft_ready_pct);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (draft_valid && draft_ready && abort[1]) begin
        flushed++;
      end else if (draft_valid && draft_ready) begin
        if (expect_beats.size() == 0) begin
          fail("draft beat with none expected");
        end else begin
          automatic int unsigned index = expect_beats.pop_front();
          automatic int unsigned last = expect_last.pop_front();
          if (draft.weights !== stream[index]) begin
            fail($sformatf(
                 "draft beat %0d wrong: %h expected %h", index, draft.weights, stream[index]));
          end
          if (draft.last !== last[0])
            fail($sformatf("draft beat %0d: last %0b", index, draft.last));
          consumed++;
        end
      end
      if (weights != (handshake_before ? 8'd128 : 8'd0)) fail("weights count");
      handshake_before = draft_valid && draft_ready;
      weight_count += weights;
      if (cb_read) cb_reads++;
      stale_errors += $countones(stale_error);
    end
  end

  // Scratchpad lanes as the scratchpad serves them: a request stage of two entries, ready while it
  // holds at most one, whose head is written at random in the middle of a cycle and reported
  // written at the end of it. A completion is checked against the words written so far.
  spad_req_t spad_stage[2][$];
  logic [1:0] spad_granted = '0;

  always @(negedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_ni && spad_stage[lane].size() != 0 && chance(spad_ready_pct)) begin
        automatic spad_req_t request = spad_stage[lane].pop_front();
        automatic int a = int'(request.addr);
        tb_mem[a] = request.wdata;
        spad_granted[lane] = 1'b1;
        if ($test$plusargs("trace") && a == trace_word) begin
          $display("%0d: lane %0d writes TB word %0d", cycle, lane, a);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (spad_stage[lane]) spad_stage[lane].delete();
      spad_granted = '0;
      spad_done  <= '0;
      spad_ready <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (spad_valid[lane] && spad_ready[lane]) begin
          automatic int a = int'(spad[lane].addr);
          if (!spad[lane].write || spad[lane].addr >= SpadWbBase) begin
            fail($sformatf("lane %0d: bad TB write at 0x%0h", lane, spad[lane].addr));
          end else if (!tb_expect.exists(a) || spad[lane].wdata !== tb_expect[a]) begin
            fail($sformatf("lane %0d: TB word %0d written with wrong data", lane, a));
          end
          spad_stage[lane].push_back(spad[lane]);
        end
        spad_done[lane] <= spad_granted[lane];
        spad_granted[lane] = 1'b0;
        spad_ready[lane] <= spad_stage[lane].size() < 2;
      end
    end
  end

  // Faults
  always @(posedge clk_i) begin
    if (rst_ni && fault_valid) begin
      automatic int ctx = int'(fault.ctx);
      if (expect_fault[ctx].size() == 0 || fault.epoch != epoch[ctx]) begin
        fail($sformatf("unexpected fault of context %0d cause %0d", ctx, fault.cause));
      end else begin
        automatic job_t job = expect_fault[ctx].pop_front();
        automatic fault_cause_e cause = job.resp == RespSlverr ? FaultAxiSlverr : FaultAxiDecerr;
        if (fault.cause != cause)
          fail($sformatf("fault cause %0d expected %0d", fault.cause, cause));
        if (fault.addr > job.error_lo || fault.addr + 1024 <= job.error_lo || fault.addr[5:0] != 0)
        begin
          fail($sformatf("fault address 0x%0h for an error at 0x%0h", fault.addr, job.error_lo));
        end
        abort_request[ctx] = 1'b1;
      end
    end
  end

  // AXI checks beyond the model's: ID bit 4, lengths, no ID reuse while outstanding
  bit id_out[32];
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (nm_rsp.r_valid && nm_req.r_ready && nm_rsp.r.last) id_out[nm_rsp.r.id] = 1'b0;
      if (nm_req.ar_valid && nm_rsp.ar_ready) begin
        if (id_out[nm_req.ar.id]) fail($sformatf("ID %0d reused while outstanding", nm_req.ar.id));
        if (nm_req.ar.len > 15) fail("burst longer than 16 beats");
        if (nm_req.ar.addr[11:0] + (nm_req.ar.len + 1) * 64 > 4096) fail("burst crosses 4 KB");
        id_out[nm_req.ar.id] = 1'b1;
      end
    end
  end

  // Jobs
  function automatic job_t copy_job(int ctx);
    job_t job;
    job.id = next_job++;
    job.kind = JobCopy;
    job.matrix = 0;
    job.addr = CopyBase + addr_t'(ctx) * 40'h1000_0000 + addr_t'(job.id) * 40'h4000 +
        addr_t'($urandom_range(31) * 64);
    job.words = chance(20) ? $urandom_range(4) + 1 : $urandom_range(400) + 1;
    job.tb_addr = ctx * 16384 + $urandom_range(15000);
    job.plan = PlanNone;
    job.abort_at = 0;
    job.resp = chance(50) ? RespSlverr : RespDecerr;
    job.error_lo = job.addr + addr_t'($urandom_range((job.words - 1) / 2) * 64);
    return job;
  endfunction

  function automatic job_t draft_job(int unsigned matrix);
    job_t job;
    job.id = next_job++;
    job.kind = JobDraft;
    job.matrix = matrix;
    job.addr = matrices[matrix].base;
    job.words = 0;
    job.tb_addr = 0;
    job.plan = PlanNone;
    job.abort_at = $urandom_range(matrices[matrix].beats - 1);
    job.resp = chance(50) ? RespSlverr : RespDecerr;
    job.error_lo = matrices[matrix].base +
        addr_t'($urandom_range((matrices[matrix].beats + 1) / 2 - 1) * 64);
    return job;
  endfunction

  // Runs one job of a context, with its planned error or abort
  task automatic run_job(int ctx, job_t job);
    bit taken;
    if (job.plan inside {PlanError, PlanStaleError}) begin
      u_nms.add_error_range(job.error_lo, job.error_lo + 64, job.resp, 1);
    end
    offer(ctx, job, taken);
    if (!taken) return;
    if (job.plan == PlanStaleError) begin
      // Abort once the failing burst is out, so its error comes back to an old epoch
      bit seen = 1'b0;
      while (!seen && !aborting[ctx]) begin
        @(posedge clk_i);
        seen = nm_req.ar_valid && nm_rsp.ar_ready && nm_req.ar.addr <= job.error_lo &&
            nm_req.ar.addr + (nm_req.ar.len + 1) * 64 > job.error_lo;
      end
      if (seen) begin
        stale_planned++;
        abort_request[ctx] = 1'b1;
        @(posedge clk_i);
        while (aborting[ctx] || abort_request[ctx]) @(posedge clk_i);
      end
    end
    if (job.plan == PlanAbortMidStream) begin
      int unsigned target = consumed + job.abort_at;
      fork
        begin
          while (consumed < target && !aborting[ctx]) @(posedge clk_i);
          if (!aborting[ctx]) abort_request[ctx] = 1'b1;
        end
      join_none
    end
  endtask

  task automatic run_context0(int count, bit plans = 1'b1);
    for (int index = 0; index < count; index++) begin
      automatic job_t job = copy_job(0);
      if (!plans) job.plan = PlanNone;
      else if (chance(8)) job.plan = PlanError;
      else if (chance(6)) job.plan = PlanStaleError;
      else if (chance(4)) job.plan = PlanOldEpoch;
      repeat ($urandom_range(30)) @(posedge clk_i);
      run_job(0, job);
    end
  endtask

  task automatic run_context1();
    foreach (matrices[matrix]) begin
      automatic job_t job = draft_job(matrix);
      if (chance(15)) job.plan = PlanAbortMidStream;
      else if (chance(8)) job.plan = PlanError;
      if (chance(25)) begin
        automatic job_t copy = copy_job(1);
        if (chance(10)) copy.plan = PlanError;
        run_job(1, copy);
      end
      repeat ($urandom_range(3) == 0 ? $urandom_range(200) : 0) @(posedge clk_i);
      run_job(1, job);
    end
  endtask

  // Waits until both contexts are idle and nothing is expected
  task automatic drain();
    int unsigned idle = 0;
    while (idle < 400) begin
      @(posedge clk_i);
      if (busy == '0 && cmd_valid == '0 && !aborting[0] && !aborting[1] &&
          !abort_request[0] && !abort_request[1]) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (expect_cpl[ctx].size() != 0) begin
        fail($sformatf("context %0d: %0d completions missing", ctx, expect_cpl[ctx].size()));
      end
      if (expect_fault[ctx].size() != 0) begin
        fail($sformatf("context %0d: %0d faults missing", ctx, expect_fault[ctx].size()));
      end
    end
    if (expect_beats.size() != 0) fail($sformatf("%0d draft beats missing", expect_beats.size()));
  endtask

  // Rate: one matrix at a time, the tensor always ready
  task automatic measure_rate();
    draft_ready_pct = 100;
    u_nms.set_latency(32, 256);
    foreach (matrices[matrix]) begin
      automatic job_t job = draft_job(matrix);
      longint unsigned start;
      int unsigned target;
      real rate;
      bit taken;
      int unsigned reads_before = cb_reads;
      offer(1, job, taken);
      start  = cycle;
      target = consumed + matrices[matrix].beats;
      while (consumed < target) @(posedge clk_i);
      rate = real'(matrices[matrix].beats) / real'(cycle - start);
      $display("MEASURE vqdec_rate_g%0d_span%0d %0.4f (%0d beats in %0d cycles)",
               matrices[matrix].lanes, 1 << matrices[matrix].span_log2, rate,
               matrices[matrix].beats, cycle - start);
      if (test_name == "rate" && rate < RateTarget) begin
        fail($sformatf("rate %0.4f below %0.2f", rate, RateTarget));
      end
      drain();
      if (cb_reads - reads_before != matrices[matrix].books) begin
        fail($sformatf(
             "%0d codebook reads for %0d codebooks", cb_reads - reads_before, matrices[matrix].books
             ));
      end
    end
  endtask

  // The case ends with five small matrices of different shapes. They are offered back to back
  // while the tensor engine takes nothing, until 3,000 cycles after the fourth has been taken, so
  // a DLOAD taken without room for its matrix spoils one that waits.
  task automatic queue_matrices();
    int unsigned first = matrices.size() - QueueMatrices;
    int unsigned completed_before = matrix_cpl;
    int unsigned taken_count = 0;
    u_nms.clear_read_counts();
    draft_ready_pct = 0;
    fork
      begin
        while (taken_count < QueueMatrices - 1) @(posedge clk_i);
        repeat (QueueHold) @(posedge clk_i);
        draft_ready_pct = 80;
      end
      for (int unsigned matrix = first; matrix < matrices.size(); matrix++) begin
        automatic job_t job = draft_job(matrix);
        run_job(1, job);
        taken_count++;
      end
    join
    drain();
    if (matrix_cpl - completed_before != QueueMatrices) begin
      fail($sformatf(
           "%0d of %0d queued matrices completed", matrix_cpl - completed_before, QueueMatrices));
    end
  endtask

  initial begin
    rst_ni = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("trace_word=%d", trace_word));
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("data_seed=%d", seed)) seed = $urandom_range(1000) + 1;
    load_case();

    repeat (5) @(posedge clk_i);
    if (nm_req.ar_valid !== 1'b0 || nm_req.r_ready !== 1'b0 || cmd_ready !== '0 ||
        draft_valid !== 1'b0 || spad_valid !== '0 || cpl_valid !== '0) begin
      fail("valid or ready high in reset");
    end
    @(negedge clk_i);
    rst_ni = 1'b1;

    fork
      begin
        #(TimeoutCycles * 2.6);
        $fatal(1, "time-out");
      end
    join_none

    if (test_name inside {"rate", "sweep"}) begin
      measure_rate();
    end else begin
      fork
        run_context0(40);
        run_context1();
      join
      drain();
      if (cb_reads > books_started)
        fail($sformatf("%0d codebook reads for at most %0d", cb_reads, books_started));
      if (stale_errors < stale_planned || stale_errors > u_nms.errors_injected) begin
        fail($sformatf(
             "%0d stale errors for %0d planned and %0d injected",
             stale_errors,
             stale_planned,
             u_nms.errors_injected
             ));
      end
      if (matrix_cpl == 0) fail("no matrix completed");

      // Every matrix again without errors or aborts: one read of each codebook, and no more
      $display("%0d matrices completed in the random phase", matrix_cpl);
      u_nms.clear_error_ranges();
      u_nms.clear_read_counts();
      cb_reads = 0;
      matrix_cpl = 0;
      books_started = 0;
      // The tensor engine stops taking weights while the copies of context 0 must still finish
      draft_ready_pct = 0;
      fork
        begin
          int unsigned waited = 0;
          run_context0(10, 1'b0);
          while (expect_cpl[0].size() != 0 && waited < 20000) begin
            @(posedge clk_i);
            waited++;
          end
          if (expect_cpl[0].size() != 0) fail("copies of context 0 wait for the draft stream");
          if (draft_valid !== 1'b1) fail("the draft stream was not held up");
          draft_ready_pct = 80;
        end
        foreach (matrices[matrix]) begin
          automatic job_t job = draft_job(matrix);
          run_job(1, job);
        end
      join
      drain();
      if (matrix_cpl != matrices.size() || cb_reads != books_started) begin
        fail($sformatf(
             "%0d of %0d matrices, %0d codebook reads for %0d codebooks",
             matrix_cpl,
             matrices.size(),
             cb_reads,
             books_started
             ));
      end
      queue_matrices();
    end

    if (weight_count != 128 * longint'(consumed + flushed))
      fail("weight count differs from the beats");
    if (u_nms.protocol_errors != 0) fail("NMS protocol errors");
    u_nms.report();
    $display("%0d draft beats, %0d codebook reads, completions %0d and %0d, %0d stale errors",
             consumed, cb_reads, completions[0], completions[1], stale_errors);
    if (errors == 0) $display("PASS tb_fn_vqdec");
    else $display("FAIL tb_fn_vqdec: %0d errors", errors);
    $finish;
  end

endmodule
