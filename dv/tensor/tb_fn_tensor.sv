// Testbench of the tensor engine against the C model, with scratchpad, ring and draft stream models

module tb_fn_tensor;
  import fn_pkg::*;

  import "DPI-C" function int tm_case(
    input int id,
    input int seed,
    input int src,
    input int fmt,
    input int group_mode,
    input int scale_mode,
    input int k,
    input int n,
    input int immediate
  );
  import "DPI-C" function int tm_stream_length(input int id);
  import "DPI-C" function void tm_stream_word(
    input int id,
    input int index,
    output bit [255:0] word
  );
  import "DPI-C" function void tm_draft_beat(
    input int id,
    input int beat,
    output bit [512:0] bits
  );
  import "DPI-C" function void tm_act_word(
    input int id,
    input int index,
    output bit [255:0] word
  );
  import "DPI-C" function void tm_ascale_word(
    input int id,
    output bit [255:0] word
  );
  import "DPI-C" function int tm_table_length(input int id);
  import "DPI-C" function void tm_table_word(
    input int id,
    input int index,
    output bit [255:0] word
  );
  import "DPI-C" function void tm_expect(
    input int id,
    input int j,
    output bit [255:0] row
  );
  import "DPI-C" function int tm_mac_cycles(input int id);

  localparam int MaxReports = 30;
  localparam int WatchdogCycles = 3_000_000;
  localparam int ProgressCycles = 200_000;
  localparam int AbortDrainLimit = 5_000;
  localparam int Regions = 4;
  localparam int RegionWords = 8192;
  localparam int ScaleOffset = 3600;
  localparam int TableOffset = 3616;
  localparam int DestOffset = 4600;
  localparam int ModelCases = 256;
  localparam int NumRingsTb = 3;
  localparam int ReadLanes = 5;
  localparam int WbHalfWords = WbWords / 2;
  localparam int KvbSlotWords = KvbCtxWords / 2;

  class Job;
    int index;
    int model;
    int ctx;
    int epoch;
    weight_src_e src;
    weight_fmt_e fmt;
    group_mode_e group_mode;
    scale_mode_e scale_mode;
    out_mode_e out_mode;
    int k;
    int n;
    int region;
    int act_addr;
    int scale_addr;
    int table_addr;
    int dest_addr;
    int immediate;
    int ring;
    int stream_words;
    int unsigned stream_end;
    int abort_after;
    longint issue_cycle;
    bit issued;
    bit aborted;
    bit finished;
    bit seen[];
    int seen_count;
  endclass

  typedef struct {
    longint due;
    word_t  data;
  } response_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  // DUT ports
  logic cmd_valid, cmd_ready, cpl_valid;
  cmd_t cmd;
  cpl_t cpl;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] abort, busy, ring_reset;
  ring_ptr_t wb_landed, wb_release;
  ring_ptr_t [NumCtx-1:0] kvb_landed, kvb_release;
  logic draft_valid, draft_ready;
  draft_beat_t draft;
  logic act_valid, act_ready, act_rsp_valid;
  spad_req_t act_req;
  spad_rsp_t act_rsp;
  logic [3:0] w_valid, w_ready, w_rsp_valid;
  spad_req_t [3:0] w_req;
  spad_rsp_t [3:0] w_rsp;
  logic out_valid, out_ready, out_done;
  spad_req_t out_req;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic mac_busy;

  // Every token lane of a row carries data, so every lane is checked
  step_t [NumCtx-1:0] ctx_step;

  always_comb begin
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      ctx_step[context_index] = '0;
      ctx_step[context_index].tokens = 4'(TokenLanes);
    end
  end

  fn_tensor dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .epoch_i             (epoch),
      .abort_i             (abort),
      .busy_o              (busy),
      .step_i              (ctx_step),
      .wb_landed_i         (wb_landed),
      .wb_release_o        (wb_release),
      .kvb_landed_i        (kvb_landed),
      .kvb_release_o       (kvb_release),
      .ring_reset_i        (ring_reset),
      .draft_valid_i       (draft_valid),
      .draft_ready_o       (draft_ready),
      .draft_i             (draft),
      .spad_act_valid_o    (act_valid),
      .spad_act_ready_i    (act_ready),
      .spad_act_o          (act_req),
      .spad_act_rsp_valid_i(act_rsp_valid),
      .spad_act_rsp_i      (act_rsp),
      .spad_w_valid_o      (w_valid),
      .spad_w_ready_i      (w_ready),
      .spad_w_o            (w_req),
      .spad_w_rsp_valid_i  (w_rsp_valid),
      .spad_w_rsp_i        (w_rsp),
      .spad_out_valid_o    (out_valid),
      .spad_out_ready_i    (out_ready),
      .spad_out_o          (out_req),
      .spad_out_done_i     (out_done),
      .argmax_valid_o      (argmax_valid),
      .argmax_o            (argmax),
      .mac_busy_o          (mac_busy)
  );

  // Scratchpad contents
  word_t tb_mem[TbWords];
  word_t wb_mem[WbWords];
  word_t kvb_mem[KvbWords];
  int unsigned wb_ptr[WbWords];
  int unsigned kvb_ptr[KvbWords];
  bit wb_written[WbWords];
  bit kvb_written[KvbWords];

  // Rings: WB, KVB of context 0, KVB of context 1
  int unsigned ring_written[NumRingsTb];
  int unsigned ring_landed[NumRingsTb];
  int unsigned ring_release_seen[NumRingsTb];
  Job ring_jobs[NumRingsTb][$];
  int ring_index[NumRingsTb];
  int unsigned ring_end[NumRingsTb];
  int unsigned stream_ends[NumRingsTb][$];

  // Knobs
  int ready_pct = 80;
  // Read latency beyond the scratchpad's least, three cycles from the request to its answer
  int max_latency = 4;
  int dma_pct = 60;
  int dma_burst = 6;
  int landed_pct = 50;
  // Chance that the output lane's stage head is written in a cycle
  int out_ready_pct = 75;

  // Output lane as the scratchpad serves it: a request stage of two entries whose head is written
  // at random, and the written report one cycle later. A word counts as written when the DUT has
  // seen its report.
  spad_req_t out_stage[$], out_written[$];
  spad_req_t out_granted;
  bit out_granted_valid = 1'b0;
  int draft_pct = 70;
  int gap_max = 30;

  // Test state
  Job plan[$];
  int next_job = 0;
  Job region_job[Regions];
  Job cpl_queue[NumCtx][$];
  Job grace_queue[NumCtx][$];
  longint grace_until[NumCtx];
  Job draft_jobs[$];
  int draft_beat_index = 0;
  response_t responses[ReadLanes][$];
  Job presenting;
  int gap = 0;
  int abort_state[NumCtx];
  longint abort_cycle[NumCtx];
  longint last_progress = 0;
  longint mac_busy_cycles = 0;
  longint overlap_cycles = 0;
  int completed = 0;
  int aborted_jobs = 0;
  int rows_checked = 0;
  int beats_checked = 0;
  int ring_reset_pulse[NumCtx];
  int ring_settle[NumCtx];

  // Scale-table reads held back on the activation lane until the job is aborted
  Job held_job;
  int held_rows = 0;
  int held_wait = 0;
  int held_wait_limit = 16;
  int scale_wait_aborts = 0;
  int scale_only_aborts = 0;

  // WB stream of one job held back until the job is aborted, so that the issue stage waits for
  // the job's first scale words
  Job stream_job;
  bit stream_scale_read = 1'b0;
  int stream_wait = 0;
  int stream_wait_limit = 16;
  int stream_wait_aborts = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReports) $error("%s", message);
  endfunction

  function automatic bit earlier(int unsigned a, int unsigned b);
    int unsigned difference = a - b;
    return difference[31];
  endfunction

  function automatic int ring_size(int ring);
    return ring == 0 ? WbWords : KvbCtxWords;
  endfunction

  function automatic int ring_owner(int ring);
    return ring == 0 ? 0 : ring - 1;
  endfunction

  // A ring is released a half at a time, or up to the end of a command's stream
  function automatic bit release_allowed(int ring, int unsigned released);
    int unsigned half = ring == 0 ? WbHalfWords : KvbSlotWords;
    if (released % half == 0) return 1'b1;
    foreach (stream_ends[ring][i]) begin
      if (stream_ends[ring][i] == released) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Job construction
  function automatic Job make_job(int index, int abort_pct);
    Job job = new();
    int pick = $urandom_range(99);
    job.index = index;
    job.model = index % ModelCases;
    if (pick < 35) job.src = WeightFromWb;
    else if (pick < 55) job.src = WeightFromKvKeys;
    else if (pick < 70) job.src = WeightFromKvVals;
    else job.src = WeightFromDraft;
    case (job.src)
      WeightFromWb: job.ctx = 0;
      WeightFromDraft: job.ctx = 1;
      default: job.ctx = $urandom_range(1);
    endcase
    job.fmt = job.src == WeightFromWb ?
        weight_fmt_e'($urandom_range(1)) : (job.src == WeightFromDraft ? WeightInt4 : WeightInt8);
    job.group_mode = group_mode_e'($urandom_range(1));
    pick = $urandom_range(99);
    case (job.src)
      WeightFromKvKeys: begin
        job.k = $urandom_range(1) != 0 ? 64 : 128;
        job.n = $urandom_range(1, 300);
      end
      WeightFromKvVals: begin
        job.n = $urandom_range(1) != 0 ? 64 : 128;
        job.k = $urandom_range(1, 600);
      end
      default: begin
        if (pick < 20) job.k = $urandom_range(1, 12);
        else if (pick < 55) job.k = $urandom_range(120, 136);
        else if (pick < 85) job.k = $urandom_range(250, 400);
        else job.k = $urandom_range(500, 700);
        job.n = $urandom_range(1, 300);
      end
    endcase
    pick = $urandom_range(99);
    if (job.src == WeightFromWb) begin
      job.scale_mode = pick < 50 ? ScaleInStream : (pick < 75 ? ScaleTable : ScaleImmediate);
    end else begin
      job.scale_mode = pick < 60 ? ScaleTable : ScaleImmediate;
    end
    job.out_mode  = $urandom_range(99) < 75 ? OutToTb : OutToArgmax;
    job.immediate = int'({1'($urandom_range(1)), 5'($urandom_range(10, 20)), 10'($urandom)});
    // Two in five aborts come within three cycles of the issue, while the command is still in
    // the first stages of the engine
    if ($urandom_range(99) < abort_pct) begin
      job.abort_after = $urandom_range(0, 2499);
      job.abort_after = job.abort_after < 1000 ? job.abort_after % 3 : job.abort_after - 1000;
    end else begin
      job.abort_after = -1;
    end
    return job;
  endfunction

  function automatic Job fixed_job(int index, weight_src_e src, weight_fmt_e fmt,
                                   group_mode_e group_mode, scale_mode_e scale_mode, int k, int n);
    Job job = new();
    job.index = index;
    job.model = index % ModelCases;
    job.src = src;
    job.ctx = src == WeightFromDraft ? 1 : 0;
    job.fmt = fmt;
    job.group_mode = group_mode;
    job.scale_mode = scale_mode;
    job.out_mode = OutToTb;
    job.k = k;
    job.n = n;
    job.immediate = int'(16'h3C00);
    job.abort_after = -1;
    return job;
  endfunction

  // Lays out the job's TB words and streams, and builds its command
  function automatic bit held_table_read(spad_req_t request);
    int address = int'(request.addr);
    if (held_job == null || held_job.scale_mode != ScaleTable) return 1'b0;
    return address >= held_job.table_addr && address < held_job.table_addr + tm_table_length(
        held_job.model
    );
  endfunction

  function automatic bit held_rows_home();
    return held_rows >= (held_job.k + 3) / 4;
  endfunction

  function automatic bit held_stream_landed();
    return held_job.ring < 0 || !earlier(ring_landed[held_job.ring], held_job.stream_end);
  endfunction

  task automatic prepare(Job job);
    matmul_ops_t ops;
    word_t word;
    int base;
    void'(tm_case(
        job.model,
        int'($urandom),
        int'(job.src),
        int'(job.fmt),
        int'(job.group_mode),
        int'(job.scale_mode),
        job.k,
        job.n,
        job.immediate
    ));
    job.region = job.index % Regions;
    base = job.region * RegionWords;
    job.act_addr = base;
    job.scale_addr = base + ScaleOffset;
    job.table_addr = base + TableOffset;
    job.dest_addr = base + DestOffset;
    if ((job.k + 3) / 4 > ScaleOffset || DestOffset + job.n > RegionWords ||
        (job.scale_mode == ScaleTable &&
         job.table_addr + tm_table_length(
            job.model
        ) > job.dest_addr)) begin
      $fatal(1, "FAIL tb_fn_tensor: job %0d does not fit its region", job.index);
    end
    for (int w = 0; w < (job.k + 3) / 4; w++) begin
      tm_act_word(job.model, w, word);
      tb_mem[job.act_addr+w] = word;
    end
    tm_ascale_word(job.model, word);
    tb_mem[job.scale_addr] = word;
    if (job.scale_mode == ScaleTable) begin
      for (int w = 0; w < tm_table_length(job.model); w++) begin
        tm_table_word(job.model, w, word);
        tb_mem[job.table_addr+w] = word;
      end
    end
    job.seen = new[job.n];
    job.seen_count = 0;
    job.epoch = int'(epoch[job.ctx]);
    job.ring = job.src == WeightFromWb ? 0 : (job.src == WeightFromDraft ? -1 : 1 + job.ctx);
    job.stream_words = tm_stream_length(job.model);
    region_job[job.region] = job;

    ops = '0;
    ops.act_addr = tb_addr_t'(job.act_addr);
    ops.act_scale_addr = tb_addr_t'(job.scale_addr);
    ops.dest_addr = tb_addr_t'(job.dest_addr);
    ops.scale = job.scale_mode == ScaleTable ? 16'(job.table_addr) : 16'(job.immediate);
    ops.k.value = size_t'(job.k);
    ops.n.value = size_t'(job.n);
    ops.weight_src = job.src;
    ops.weight_fmt = job.fmt;
    ops.group_mode = job.group_mode;
    ops.scale_mode = job.scale_mode;
    ops.out_mode = job.out_mode;
    cmd.ctx <= ctx_t'(job.ctx);
    cmd.epoch <= epoch[job.ctx];
    cmd.opcode <= OpMatmul;
    cmd.operands <= ops;
    cmd.ext_addr <= '0;
    cmd.size_a <= size_t'(job.k);
    cmd.size_b <= size_t'(job.n);

    if (job.ring >= 0) begin
      ring_jobs[job.ring].push_back(job);
    end else begin
      draft_jobs.push_back(job);
    end
  endtask

  // Checks of outputs
  task automatic check_write(spad_req_t request);
    Job job;
    int region, channel;
    word_t expected;
    if (!request.write || request.addr >= SpadWbBase) begin
      fail($sformatf("output lane request at %h is not a TB write", request.addr));
      return;
    end
    region = int'(request.addr) / RegionWords;
    job = region_job[region];
    if (job == null || job.finished || job.out_mode != OutToTb) begin
      fail($sformatf("write to %h belongs to no running job", request.addr));
      return;
    end
    channel = (int'(request.addr) - job.dest_addr) & (TbWords - 1);
    if (channel >= job.n) begin
      fail($sformatf("job %0d writes row %0d of %0d", job.index, channel, job.n));
      return;
    end
    tm_expect(job.model, channel, expected);
    if (request.wdata !== expected) begin
      fail($sformatf(
           "job %0d (%s %s k=%0d n=%0d) row %0d: got %h expected %h",
           job.index,
           job.src.name(),
           job.scale_mode.name(),
           job.k,
           job.n,
           channel,
           request.wdata,
           expected
           ));
    end
    if (job.seen[channel]) fail($sformatf("job %0d row %0d written twice", job.index, channel));
    job.seen[channel] = 1'b1;
    job.seen_count++;
    rows_checked++;
  endtask

  task automatic check_argmax(argmax_upd_t beat);
    Job job;
    word_t expected;
    int channel = int'(beat.channel);
    foreach (plan[i]) begin
      if (plan[i].issued && !plan[i].finished && plan[i].out_mode == OutToArgmax &&
          plan[i].ctx == int'(beat.ctx) && plan[i].epoch == int'(beat.epoch) &&
          channel < plan[i].n && !plan[i].seen[channel]) begin
        job = plan[i];
        break;
      end
    end
    if (job == null) begin
      fail($sformatf(
           "argmax update ctx %0d epoch %0d channel %0d belongs to no job",
           beat.ctx,
           beat.epoch,
           channel
           ));
      return;
    end
    tm_expect(job.model, channel, expected);
    if (beat.logits !== expected) begin
      fail($sformatf(
           "job %0d argmax channel %0d: got %h expected %h",
           job.index,
           channel,
           beat.logits,
           expected
           ));
    end
    job.seen[channel] = 1'b1;
    job.seen_count++;
    beats_checked++;
  endtask

  task automatic check_completion(cpl_t done);
    Job job;
    int c = int'(done.ctx);
    if (cpl_queue[c].size() != 0) begin
      job = cpl_queue[c].pop_front();
    end else if (grace_queue[c].size() != 0 && cycle <= grace_until[c]) begin
      job = grace_queue[c].pop_front();
    end else begin
      fail($sformatf("completion for context %0d epoch %0d with none expected", c, done.epoch));
      return;
    end
    if (int'(done.epoch) != job.epoch) begin
      fail($sformatf(
           "completion epoch %0d for job %0d of epoch %0d", done.epoch, job.index, job.epoch));
    end
    if (job.seen_count != job.n) begin
      fail($sformatf("job %0d completed with %0d of %0d outputs", job.index, job.seen_count, job.n
           ));
    end
    if (job.ring >= 0 && earlier(ring_release_seen[job.ring], job.stream_end)) begin
      fail($sformatf(
           "job %0d completed before releasing its stream (%0d < %0d)",
           job.index,
           ring_release_seen[job.ring],
           job.stream_end
           ));
    end
    job.finished = 1'b1;
    completed++;
    last_progress = cycle;
  endtask

  task automatic check_read(int lane, spad_req_t request, output word_t data);
    int unsigned address = int'(request.addr);
    int ring, index;
    int unsigned pointer;
    bit written;
    data = '0;
    if (request.write) begin
      fail($sformatf("read lane %0d writes", lane));
      return;
    end
    if (lane == 0) begin
      if (address >= SpadWbBase) fail($sformatf("activation read outside the TB at %h", address));
      else data = tb_mem[address];
      return;
    end
    if (address >= SpadWbBase && address < SpadKvbBase) begin
      ring = 0;
      index = address - int'(SpadWbBase);
      pointer = wb_ptr[index];
      written = wb_written[index];
      data = wb_mem[index];
    end else if (address >= SpadKvbBase && address < SpadEnd) begin
      index = address - int'(SpadKvbBase);
      ring = 1 + index / KvbCtxWords;
      pointer = kvb_ptr[index];
      written = kvb_written[index];
      data = kvb_mem[index];
    end else begin
      fail($sformatf("weight lane %0d reads %h outside the rings", lane - 1, address));
      return;
    end
    if (!written || !earlier(
            pointer, ring_landed[ring]
        ) || earlier(
            pointer, ring_release_seen[ring]
        )) begin
      fail($sformatf(
           "weight lane %0d reads ring %0d word %0d not landed or already released",
           lane - 1,
           ring,
           pointer
           ));
    end
    if (pointer[1:0] != 2'(lane - 1)) begin
      fail($sformatf("ring word %0d read on lane %0d", pointer, lane - 1));
    end
  endtask

  // Ring producer
  task automatic dma_step(int ring);
    word_t word;
    int burst;
    if (ring_jobs[ring].size() == 0 || $urandom_range(99) >= dma_pct) return;
    burst = $urandom_range(1, dma_burst);
    for (int i = 0; i < burst && ring_jobs[ring].size() != 0; i++) begin
      Job job = ring_jobs[ring][0];
      int unsigned pointer = ring_written[ring];
      int slot_index;
      if (job == stream_job) break;
      if (pointer - ring_release_seen[ring] >= ring_size(ring)) break;
      tm_stream_word(job.model, ring_index[ring], word);
      slot_index = int'(pointer % ring_size(ring));
      if (ring == 0) begin
        wb_mem[slot_index] = word;
        wb_ptr[slot_index] = pointer;
        wb_written[slot_index] = 1'b1;
      end else begin
        slot_index += (ring - 1) * KvbCtxWords;
        kvb_mem[slot_index] = word;
        kvb_ptr[slot_index] = pointer;
        kvb_written[slot_index] = 1'b1;
      end
      ring_written[ring]++;
      ring_index[ring]++;
      if (ring_index[ring] == job.stream_words) begin
        void'(ring_jobs[ring].pop_front());
        ring_index[ring] = 0;
      end
    end
  endtask

  task automatic clear_ring(int ring);
    ring_written[ring] = 0;
    ring_landed[ring]  = 0;
    ring_jobs[ring].delete();
    ring_index[ring] = 0;
    ring_end[ring]   = 0;
    stream_ends[ring].delete();
    if (ring == 0) begin
      foreach (wb_written[i]) wb_written[i] = 1'b0;
    end else begin
      for (int i = 0; i < KvbCtxWords; i++) kvb_written[(ring-1)*KvbCtxWords+i] = 1'b0;
    end
  endtask

  // Abort of every running job of a context
  task automatic start_abort(int c);
    abort[c] <= 1'b1;
    abort_state[c] = 1;
    abort_cycle[c] = cycle;
    foreach (plan[i]) begin
      if (plan[i].issued && !plan[i].finished && plan[i].ctx == c) begin
        plan[i].aborted = 1'b1;
        aborted_jobs++;
      end
    end
    grace_queue[c] = cpl_queue[c];
    grace_until[c] = cycle + 1;
    cpl_queue[c].delete();
    for (int ring = 0; ring < NumRingsTb; ring++) begin
      if (ring_owner(ring) == c) ring_jobs[ring].delete();
    end
    if (c == 1) begin
      draft_jobs.delete();
      draft_beat_index = 0;
      draft_valid <= 1'b0;
    end
  endtask

  task automatic finish_abort(int c);
    foreach (plan[i]) begin
      if (plan[i].issued && plan[i].ctx == c && plan[i].aborted) plan[i].finished = 1'b1;
    end
    for (int ring = 0; ring < NumRingsTb; ring++) begin
      if (ring_owner(ring) == c) clear_ring(ring);
    end
    ring_reset_pulse[c] = 1;
    ring_settle[c] = 3;
    abort_state[c] = 0;
    last_progress = cycle;
  endtask

  // Every model back to its reset state
  task automatic reset_models();
    foreach (plan[i]) plan[i].finished = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      cpl_queue[c].delete();
      grace_queue[c].delete();
      abort_state[c] = 0;
    end
    for (int ring = 0; ring < NumRingsTb; ring++) begin
      clear_ring(ring);
      ring_release_seen[ring] = 0;
    end
    for (int lane = 0; lane < ReadLanes; lane++) responses[lane].delete();
    draft_jobs.delete();
    draft_beat_index = 0;
    presenting = null;
    out_stage.delete();
    out_written.delete();
    out_granted_valid = 1'b0;
  endtask

  // One clock edge of the environment
  task automatic step();
    bit [512:0] beat_bits;
    response_t response;
    word_t data;
    logic [3:0] ready_next;

    // Handshakes of the cycle that just ended
    if (cmd_valid && cmd_ready) begin
      presenting.issued = 1'b1;
      presenting.issue_cycle = cycle;
      if (presenting.ring >= 0) begin
        ring_end[presenting.ring] += presenting.stream_words;
        presenting.stream_end = ring_end[presenting.ring];
        stream_ends[presenting.ring].push_back(presenting.stream_end);
      end
      cpl_queue[presenting.ctx].push_back(presenting);
      presenting = null;
      // About a quarter of the commands follow the previous one at once
      gap = $urandom_range(0, gap_max + gap_max / 3);
      if (gap > gap_max) gap = 0;
    end
    if (act_valid && act_ready) begin
      if (held_job != null && held_table_read(act_req)) begin
        fail($sformatf(
             "held scale-table word %h of job %0d was granted", act_req.addr, held_job.index));
      end
      if (held_job != null && held_job.issued && int'(act_req.addr) >= held_job.act_addr &&
          int'(act_req.addr) < held_job.act_addr + (held_job.k + 3) / 4) begin
        held_rows++;
      end
      if (stream_job != null && stream_job.issued && int'(act_req.addr) == stream_job.scale_addr)
        stream_scale_read = 1'b1;
      check_read(0, act_req, data);
      response.due = cycle + 2 + longint'($urandom_range(0, max_latency - 1));
      if (responses[0].size() != 0 && response.due < responses[0][$].due) begin
        response.due = responses[0][$].due;
      end
      response.data = data;
      responses[0].push_back(response);
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (w_valid[lane] && w_ready[lane]) begin
        check_read(lane + 1, w_req[lane], data);
        response.due = cycle + 2 + longint'($urandom_range(0, max_latency - 1));
        if (responses[lane+1].size() != 0 && response.due < responses[lane+1][$].due) begin
          response.due = responses[lane+1][$].due;
        end
        response.data = data;
        responses[lane+1].push_back(response);
      end
    end
    if (out_valid && out_ready) out_stage.push_back(out_req);
    if (draft_valid && draft_ready) begin
      draft_beat_index++;
      if (draft_beat_index == tm_mac_cycles(draft_jobs[0].model)) begin
        void'(draft_jobs.pop_front());
        draft_beat_index = 0;
      end
    end
    if (argmax_valid) check_argmax(argmax);
    if (cpl_valid) check_completion(cpl);
    if (out_done) check_write(out_written.pop_front());
    if (mac_busy) begin
      int running = 0;
      mac_busy_cycles++;
      foreach (plan[i]) begin
        if (plan[i].issued && !plan[i].finished && !plan[i].aborted) running++;
      end
      if (running > 1) overlap_cycles++;
    end
    for (int ring = 0; ring < NumRingsTb; ring++) begin
      int unsigned released = ring == 0 ? wb_release : kvb_release[ring-1];
      if (ring_settle[ring_owner(ring)] != 0) begin
        if (ring_settle[ring_owner(ring)] == 1 && released != 0) begin
          fail($sformatf("ring %0d release %0d after its reset", ring, released));
        end
        ring_release_seen[ring] = released;
        continue;
      end
      if (earlier(released, ring_release_seen[ring])) begin
        fail($sformatf(
             "ring %0d release moved back from %0d to %0d", ring, ring_release_seen[ring], released
             ));
      end
      if (earlier(ring_landed[ring], released)) begin
        fail($sformatf("ring %0d released %0d past landed %0d", ring, released, ring_landed[ring]));
      end
      if (released != ring_release_seen[ring] && !release_allowed(ring, released)) begin
        fail($sformatf(
             "ring %0d released %0d, inside a half and not at a stream end", ring, released));
      end
      ring_release_seen[ring] = released;
    end

    // Aborts
    for (int c = 0; c < NumCtx; c++) begin
      if (ring_settle[c] != 0) ring_settle[c]--;
    end
    abort <= '0;
    ring_reset <= '0;

    // Abort of the held job once its table word has waited long enough. It is raised after the
    // default above, so that its nonblocking write wins.
    if (held_job != null && held_job.issued && act_valid && held_table_read(
            act_req
        ) && abort_state[held_job.ctx] == 0) begin
      held_wait++;
      if (held_wait >= held_wait_limit && (presenting == null || presenting.ctx != held_job.ctx))
      begin
        scale_wait_aborts++;
        if (held_rows_home() && held_stream_landed()) scale_only_aborts++;
        $display(
            "%0d: job %0d aborted after its scale-table read waited %0d cycles, rows %s, stream %s",
            cycle, held_job.index, held_wait, held_rows_home() ? "home" : "not home",
            held_stream_landed() ? "landed" : "not landed");
        start_abort(held_job.ctx);
        held_job  = null;
        held_wait = 0;
        held_rows = 0;
      end
    end

    // Abort of the stream job once its activation scales have been read and it has waited long
    // enough for them to come home
    if (stream_job != null && stream_job.issued && abort_state[stream_job.ctx] == 0 &&
        stream_scale_read) begin
      stream_wait++;
      if (stream_wait >= stream_wait_limit &&
          (presenting == null || presenting.ctx != stream_job.ctx)) begin
        bit none_written = ring_written[stream_job.ring] ==
            stream_job.stream_end - stream_job.stream_words;
        if (none_written) stream_wait_aborts++;
        $display("%0d: job %0d aborted %0d cycles after its scale read, %s", cycle,
                 stream_job.index, stream_wait,
                 none_written ? "no stream word written" : "stream words written");
        start_abort(stream_job.ctx);
        stream_job = null;
        stream_wait = 0;
        stream_scale_read = 1'b0;
      end
    end

    for (int c = 0; c < NumCtx; c++) begin
      if (abort_state[c] == 1 && cycle == abort_cycle[c] + 1) begin
        epoch[c] <= epoch[c] + 1'b1;
      end
      if (ring_reset_pulse[c] != 0) begin
        ring_reset[c] <= 1'b1;
        ring_reset_pulse[c] = 0;
      end
      if (abort_state[c] == 1 && cycle > abort_cycle[c] + 2 && !busy[c]) begin
        finish_abort(c);
      end else if (abort_state[c] == 1 && cycle > abort_cycle[c] + longint'(AbortDrainLimit)) begin
        fail($sformatf("context %0d still busy %0d cycles after its abort", c, AbortDrainLimit));
        finish_abort(c);
      end
      if (abort_state[c] == 0 && (presenting == null || presenting.ctx != c)) begin
        foreach (plan[i]) begin
          if (plan[i].issued && !plan[i].finished && !plan[i].aborted && plan[i].ctx == c &&
              plan[i].abort_after >= 0 && cycle >= plan[i].issue_cycle + longint'(plan[i].abort_after)) begin
            start_abort(c);
            break;
          end
        end
      end
    end

    // Scratchpad responses and grants
    act_rsp_valid <= 1'b0;
    if (responses[0].size() != 0 && responses[0][0].due <= cycle) begin
      response = responses[0].pop_front();
      act_rsp_valid <= 1'b1;
      act_rsp.rdata <= response.data;
    end
    for (int lane = 0; lane < 4; lane++) begin
      w_rsp_valid[lane] <= 1'b0;
      if (responses[lane+1].size() != 0 && responses[lane+1][0].due <= cycle) begin
        response = responses[lane+1].pop_front();
        w_rsp_valid[lane] <= 1'b1;
        w_rsp[lane].rdata <= response.data;
      end
      ready_next[lane] = $urandom_range(99) < ready_pct;
    end
    w_ready <= ready_next;
    if (held_job != null && held_job.issued) begin
      // A request shown for the first time could be a held table word, so the lane grants only
      // a request it has already seen and knows to be something else
      act_ready <= $urandom_range(
          99
      ) < ready_pct && act_valid && !act_ready && !held_table_read(
          act_req
      );
    end else begin
      act_ready <= $urandom_range(99) < ready_pct;
    end
    out_done <= out_granted_valid;
    if (out_granted_valid) out_written.push_back(out_granted);
    out_granted_valid = 1'b0;
    out_ready <= out_stage.size() < 2;
    if (out_stage.size() != 0 && $urandom_range(99) < out_ready_pct) begin
      out_granted = out_stage.pop_front();
      out_granted_valid = 1'b1;
    end

    // Rings
    for (int ring = 0; ring < NumRingsTb; ring++) begin
      dma_step(ring);
      if ($urandom_range(99) < landed_pct) ring_landed[ring] = ring_written[ring];
    end
    wb_landed <= ring_landed[0];
    kvb_landed[0] <= ring_landed[1];
    kvb_landed[1] <= ring_landed[2];

    // Draft stream: a beat once shown stays until taken
    if (!(draft_valid && !draft_ready) && abort_state[1] == 0) begin
      draft_valid <= 1'b0;
      if (draft_jobs.size() != 0 && $urandom_range(99) < draft_pct) begin
        tm_draft_beat(draft_jobs[0].model, draft_beat_index, beat_bits);
        draft <= beat_bits;
        draft_valid <= 1'b1;
      end
    end

    // Commands
    if (presenting == null) begin
      cmd_valid <= 1'b0;
      if (gap > 0) begin
        gap--;
      end else if (next_job < plan.size()) begin
        Job job = plan[next_job];
        Job previous = region_job[job.index%Regions];
        if ((previous == null || previous.finished) && abort_state[job.ctx] == 0 &&
            ring_reset_pulse[job.ctx] == 0 && !ring_reset[job.ctx]) begin
          prepare(job);
          presenting = job;
          next_job++;
          cmd_valid <= 1'b1;
        end
      end
    end
  endtask

  // Completed jobs by source and mode
  task automatic report_mix();
    int by_source[4], by_scale[3], by_group[2], by_format[2], argmax_jobs, multi_tile;
    by_source = '{default: 0};
    by_scale = '{default: 0};
    by_group = '{default: 0};
    by_format = '{default: 0};
    argmax_jobs = 0;
    multi_tile = 0;
    foreach (plan[i]) begin
      if (plan[i].finished && !plan[i].aborted && plan[i].seen_count == plan[i].n &&
          plan[i].issued) begin
        by_source[int'(plan[i].src)]++;
        by_scale[int'(plan[i].scale_mode)]++;
        by_group[int'(plan[i].group_mode)]++;
        by_format[int'(plan[i].fmt)]++;
        if (plan[i].out_mode == OutToArgmax) argmax_jobs++;
        if (plan[i].n > WeightLanes) multi_tile++;
      end
    end
    $display(
        "mix: WB %0d, K tiles %0d, V rows %0d, draft %0d; stream %0d, table %0d, immediate %0d",
        by_source[0], by_source[1], by_source[2], by_source[3], by_scale[0], by_scale[1],
        by_scale[2]);
    $display(
        "mix: groups of 128 %0d, whole K %0d; INT4 %0d, INT8 %0d; argmax %0d; several tiles %0d",
        by_group[0], by_group[1], by_format[0], by_format[1], argmax_jobs, multi_tile);
  endtask

  // Runs the plan from next_job to its end
  task automatic run_plan(string name);
    longint start = cycle;
    while (1) begin
      bit all_done = next_job == plan.size() && presenting == null;
      foreach (plan[i]) begin
        if (!plan[i].finished) all_done = 0;
      end
      if (all_done) break;
      @(posedge clk);
      cycle++;
      step();
      if (cycle - last_progress > longint'(ProgressCycles)) begin
        $display("FAIL tb_fn_tensor: no progress in %s for %0d cycles", name, ProgressCycles);
        $fatal(1, "stuck");
      end
    end
    $display("%s: %0d cycles, %0d completed, %0d aborted", name, cycle - start, completed,
             aborted_jobs);
  endtask

  // V rows of every width up to 128 channels (one to four words per input channel), K tiles and
  // INT8 WB rows, then table-mode commands aborted while their scale reads are held back
  int widths[] = '{1, 32, 33, 64, 65, 71, 80, 95, 96, 97, 110, 127, 128};
  task automatic limits_suite(ref int jobs);
    Job job;
    int rows_before;
    foreach (widths[i]) begin
      job = fixed_job(
          jobs++,
          WeightFromKvVals,
          WeightInt8,
          group_mode_e'($urandom_range(
              1
          )),
          $urandom_range(
              1
          ) != 0 ? ScaleTable : ScaleImmediate,
          $urandom_range(
              1, 300
          ),
          widths[i]
      );
      job.ctx = $urandom_range(1);
      job.immediate = int'({1'b0, 5'($urandom_range(12, 18)), 10'($urandom)});
      plan.push_back(job);
    end
    for (int i = 0; i < 4; i++) begin
      job = fixed_job(
          jobs++,
          WeightFromKvKeys,
          WeightInt8,
          group_mode_e'(i % 2),
          i < 2 ? ScaleTable : ScaleImmediate,
          i % 2 != 0 ? 128 : 64,
          $urandom_range(
              1, 300)
      );
      job.ctx = $urandom_range(1);
      plan.push_back(job);
    end
    for (int i = 0; i < 3; i++) begin
      plan.push_back(fixed_job(
                     jobs++,
                     WeightFromWb,
                     WeightInt8,
                     group_mode_e'(i % 2),
                     scale_mode_e'(i),
                     $urandom_range(
                         120, 400
                     ),
                     $urandom_range(
                         1, 300)
                     ));
    end
    rows_before = rows_checked;
    run_plan("widths");
    if (rows_checked == rows_before) fail("no rows of the width jobs were checked");

    // Each round: a long WB job of context 0 so that the next command's rows are read ahead, then
    // a short V-row job of context 1 in table mode whose scale words are held, then one that must
    // run normally after the abort
    ready_pct = 90;
    dma_pct = 100;
    dma_burst = 8;
    landed_pct = 100;
    for (int round = 0; round < 8; round++) begin
      plan.push_back(fixed_job(
                     jobs++,
                     WeightFromWb,
                     WeightInt4,
                     Group128,
                     ScaleInStream,
                     $urandom_range(
                         300, 600
                     ),
                     $urandom_range(
                         1, 128)
                     ));
      job = fixed_job(
          jobs++,
          WeightFromKvVals,
          WeightInt8,
          group_mode_e'(round % 2),
          ScaleTable,
          $urandom_range(
              2, 28
          ),
          round < 4 ? $urandom_range(
              65, 96
          ) : $urandom_range(
              1, 128)
      );
      job.ctx = 1;
      plan.push_back(job);
      held_job = job;
      held_rows = 0;
      held_wait = 0;
      held_wait_limit = $urandom_range(4, 40);
      job = fixed_job(
          jobs++,
          WeightFromKvVals,
          WeightInt8,
          GroupAllK,
          ScaleTable,
          $urandom_range(
              2, 200
          ),
          $urandom_range(
              65, 96)
      );
      job.ctx = 1;
      plan.push_back(job);
      run_plan($sformatf("held scales %0d", round));
      if (held_job != null) begin
        fail($sformatf("round %0d: the held job's scale-table read never waited", round));
        held_job = null;
      end
    end
    $display(
        "aborts while a scale-table read waited: %0d, %0d of them with rows home and the stream landed",
        scale_wait_aborts, scale_only_aborts);
    if (scale_only_aborts == 0) fail("no abort came while only the scales were missing");

    // Each round: a WB job whose stream is held back, aborted once its activation scales are
    // home, so that the issue stage waits for the stream's first scale words, then a job of the
    // other context
    for (int round = 0; round < 6; round++) begin
      job = fixed_job(
          jobs++,
          WeightFromWb,
          weight_fmt_e'(round % 2),
          group_mode_e'(round / 3),
          scale_mode_e'(round % 3),
          $urandom_range(
              120, 400
          ),
          $urandom_range(
              1, 128)
      );
      plan.push_back(job);
      stream_job = job;
      stream_scale_read = 1'b0;
      stream_wait = 0;
      stream_wait_limit = max_latency + $urandom_range(4, 40);
      job = fixed_job(
          jobs++,
          WeightFromKvVals,
          WeightInt8,
          GroupAllK,
          ScaleImmediate,
          $urandom_range(
              2, 200
          ),
          $urandom_range(
              65, 96)
      );
      job.ctx = 1;
      plan.push_back(job);
      run_plan($sformatf("held stream %0d", round));
      if (stream_job != null) begin
        fail($sformatf("round %0d: the held stream's job never read its scales", round));
        stream_job = null;
      end
    end
    $display("aborts while the issue stage waited for a held stream: %0d", stream_wait_aborts);
    if (stream_wait_aborts == 0) fail("no abort came while a WB stream was held back");
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    cmd_valid <= 1'b0;
    abort <= '0;
    ring_reset <= '0;
    draft_valid <= 1'b0;
    act_rsp_valid <= 1'b0;
    w_rsp_valid <= '0;
    out_ready <= 1'b0;
    out_done <= 1'b0;
    wb_landed <= '0;
    kvb_landed <= '0;
    reset_models();
    ring_end = '{default: 0};
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    cycle++;
    last_progress = cycle;
  endtask

  // Reset outputs
  always @(posedge clk) begin
    if (!rst_n && (cmd_ready || cpl_valid || act_valid || w_valid != '0 || out_valid ||
                   argmax_valid || draft_ready)) begin
      fail("a valid or ready output is high during reset");
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_fn_tensor: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial begin
    automatic bit long_run = $test$plusargs("long");
    automatic string suite = "main";
    automatic int jobs = 0;
    cmd_valid = 1'b0;
    cmd = '0;
    epoch = '0;
    abort = '0;
    ring_reset = '0;
    draft_valid = 1'b0;
    draft = '0;
    act_ready = 1'b0;
    act_rsp_valid = 1'b0;
    act_rsp = '0;
    w_ready = '0;
    w_rsp_valid = '0;
    w_rsp = '0;
    out_ready = 1'b0;
    out_done = 1'b0;
    wb_landed = '0;
    kvb_landed = '0;
    abort_state = '{default: 0};
    ring_reset_pulse = '{default: 0};
    ring_settle = '{default: 0};
    apply_reset(5);
    void'($value$plusargs("suite=%s", suite));

    if (suite == "limits") begin
      limits_suite(jobs);
    end else if (!long_run) begin
      // Random jobs with aborts
      repeat (24) plan.push_back(make_job(jobs++, 8));
      run_plan("random");

      // Reset in the middle of work, then more jobs from the state it leaves behind
      repeat (3) plan.push_back(make_job(jobs++, 0));
      for (int i = 0; i < 400 + $urandom_range(600); i++) begin
        @(posedge clk);
        cycle++;
        step();
      end
      apply_reset(3);
      next_job = plan.size();
      repeat (20) plan.push_back(make_job(jobs++, 10));
      run_plan("after reset");
      $display("MAC cycles with more than one command in the engine: %0d", overlap_cycles);
      if (overlap_cycles == 0) fail("no two commands ever overlapped");
    end else begin
      Job job;
      longint start, busy_start;

      // One long matrix of each kind, with stalls
      plan.push_back(fixed_job(jobs++, WeightFromWb, WeightInt4, Group128, ScaleInStream, 14336, 130
                     ));
      plan.push_back(fixed_job(
                     jobs++, WeightFromKvVals, WeightInt8, GroupAllK, ScaleImmediate, 8183, 128));
      plan.push_back(fixed_job(jobs++, WeightFromDraft, WeightInt4, Group128, ScaleTable, 2050, 200
                     ));
      run_plan("long");

      // MAC busy on a long K with no stalls
      ready_pct = 100;
      max_latency = 1;
      dma_pct = 100;
      dma_burst = 8;
      landed_pct = 100;
      out_ready_pct = 100;
      gap_max = 0;
      job = fixed_job(jobs++, WeightFromWb, WeightInt4, Group128, ScaleInStream, 4096, 512);
      plan.push_back(job);
      busy_start = mac_busy_cycles;
      start = cycle;
      run_plan("measure");
      if (mac_busy_cycles - busy_start != longint'(tm_mac_cycles(job.model))) begin
        fail($sformatf(
             "MAC busy for %0d cycles, expected %0d",
             mac_busy_cycles - busy_start,
             tm_mac_cycles(
                 job.model
             )
             ));
      end
      $display("MEASURE tensor_mac_busy %0.4f",
               real'(mac_busy_cycles - busy_start) / real'(cycle - job.issue_cycle));
    end

    $display("checked %0d rows and %0d argmax updates, %0d jobs completed, %0d aborted",
             rows_checked, beats_checked, completed, aborted_jobs);
    report_mix();
    if (completed == 0 || rows_checked == 0) fail("nothing was checked");
    if (errors == 0) $display("PASS tb_fn_tensor");
    else $display("FAIL tb_fn_tensor: %0d errors", errors);
    $finish;
  end

endmodule
