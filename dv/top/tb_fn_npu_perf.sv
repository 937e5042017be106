// Top-level rate runs: the target's verify layer (MAC busy) or a draft layer (decompression)
`timescale 1ns / 1ps

module tb_fn_npu_perf;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  // Memory conditions of the requirement: 400 ns is 154 cycles
  localparam int unsigned ReadLatency = 154;
  localparam int unsigned LatencySpread = 40;
  localparam int unsigned BackpressurePct = 10;
  localparam int unsigned NmsLatencyMin = 32;
  localparam int unsigned NmsLatencyMax = 256;

  localparam real MacBusyTarget = 0.85;
  localparam real DraftRateTarget = 0.9 * 128;
  localparam int unsigned NumRdPorts = 2;
  localparam int unsigned BeatBytes = LpDataW / 8;
  localparam int unsigned RunLimit = 400_000;
  localparam int unsigned DefaultWatchdog = 1_000_000;

  localparam string TbName = "tb_fn_npu_perf";

  function automatic string run_label();
    return "";
  endfunction

  `include "npu_tb_harness.svh"
  `include "npu_tb_case.svh"

  // Case

  int unsigned data_seed = 1;
  int unsigned expected_committed;
  int unsigned expected_generated;
  int unsigned expected_steps;
  longint unsigned expected_mac_cycles;
  addr_t weight_base;
  longint unsigned weight_bytes;
  addr_t output_base;
  longint unsigned output_bytes;
  bit draft_mode = 1'b0;
  int unsigned expected_accepted;
  int unsigned expected_rejected;
  longint unsigned draft_weights;
  int unsigned draft_blocks;
  addr_t index_base;
  longint unsigned index_bytes;
  addr_t codebook_base;
  longint unsigned codebook_bytes;
  int unsigned draft_step_tokens[$];

  task automatic load_case(output bit ok);
    int fd;
    string options;
    string key;
    ok = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR for the generated case");
      return;
    end
    void'($value$plusargs("data_seed=%d", data_seed));
    options = $sformatf("--seed %0d", data_seed);
    if ($value$plusargs("case_args=%s", key)) options = {options, ",", key};
    make_case(options, "gen_layer_case.py");
    if (errors != 0) return;
    if (u_lpddr.load_image({case_dir, "/lpddr.img"}) <= 0) begin
      fail("no LPDDR image");
      return;
    end
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/expect.txt"});
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", key) != 1) break;
      case (key)
        "committed": void'($fscanf(fd, "%d", expected_committed));
        "generated": void'($fscanf(fd, "%d", expected_generated));
        "steps": void'($fscanf(fd, "%d", expected_steps));
        "mac_cycles": void'($fscanf(fd, "%d", expected_mac_cycles));
        "weights": void'($fscanf(fd, "%h %d", weight_base, weight_bytes));
        "output": void'($fscanf(fd, "%h %d", output_base, output_bytes));
        "mode": begin
          void'($fscanf(fd, "%s", key));
          draft_mode = key == "draft";
        end
        "accepted": void'($fscanf(fd, "%d", expected_accepted));
        "rejected": void'($fscanf(fd, "%d", expected_rejected));
        "draft_weights": void'($fscanf(fd, "%d", draft_weights));
        "blocks": void'($fscanf(fd, "%d", draft_blocks));
        "indices": void'($fscanf(fd, "%h %d", index_base, index_bytes));
        "codebooks": void'($fscanf(fd, "%h %d", codebook_base, codebook_bytes));
        "draft_step": begin
          int unsigned tokens;
          void'($fscanf(fd, "%d", tokens));
          draft_step_tokens.push_back(tokens);
        end
        default: fail({"unknown key in expect.txt: ", key});
      endcase
    end
    $fclose(fd);
    if (draft_mode) begin
      ok = draft_weights != 0 && index_bytes != 0 && codebook_bytes != 0 && output_bytes != 0 &&
          draft_step_tokens.size() != 0;
      if (ok && u_nms.load_image({case_dir, "/nms.img"}) <= 0) begin
        fail("no NMS image");
        ok = 1'b0;
      end
      if (ok) load_expected_output();
    end else begin
      ok = weight_bytes != 0 && output_bytes != 0 && expected_mac_cycles != 0;
    end
    if (!ok) fail("expect.txt lacks the stream, the output or the MAC cycles");
  endtask

  // Read ports while the weight stream flows

  typedef struct {
    longint unsigned weight_bursts;
    longint unsigned weight_beats;
    longint unsigned other_beats;
    longint unsigned r_offered;
    longint unsigned r_refused;
    longint unsigned ar_stalled;
    longint unsigned ar_idle;
    longint unsigned outstanding_sum;
    longint unsigned full_cycles;
    int outstanding_max;
  } port_stats_t;

  port_stats_t stats[NumRdPorts];
  int outstanding[NumRdPorts];
  bit weight_id[NumRdPorts][2**LpIdW];
  longint unsigned weight_beats_seen = 0;
  longint first_weight_ar = -1;
  longint last_weight_beat = -1;
  longint first_store_aw = -1;

  function automatic bit in_weights(addr_t addr);
    return addr >= weight_base && addr < weight_base + weight_bytes;
  endfunction

  always @(posedge clk) begin
    if (rst_n && weight_bytes != 0) begin
      bit streaming;

      // Stream start
      for (int p = 0; p < NumRdPorts; p++) begin
        automatic bit ar_taken = lpr_req[p].ar_valid && lpr_rsp[p].ar_ready;
        if (ar_taken && in_weights(lpr_req[p].ar.addr) && first_weight_ar < 0) begin
          first_weight_ar = longint'(cycle);
        end
      end
      streaming = first_weight_ar >= 0 && last_weight_beat < 0;

      for (int p = 0; p < NumRdPorts; p++) begin
        automatic lp_rd_req_t req = lpr_req[p];
        automatic lp_rd_rsp_t rsp = lpr_rsp[p];

        // Port occupancy
        if (streaming) begin
          stats[p].outstanding_sum += outstanding[p];
          if (outstanding[p] >= MaxOutstanding) stats[p].full_cycles++;
          if (rsp.r_valid) stats[p].r_offered++;
          if (rsp.r_valid && !req.r_ready) stats[p].r_refused++;
          if (req.ar_valid && !rsp.ar_ready) stats[p].ar_stalled++;
          if (!req.ar_valid && outstanding[p] < MaxOutstanding) stats[p].ar_idle++;
        end
        if (outstanding[p] > stats[p].outstanding_max) stats[p].outstanding_max = outstanding[p];

        // Bursts and beats
        if (req.ar_valid && rsp.ar_ready) begin
          weight_id[p][req.ar.id] = in_weights(req.ar.addr);
          outstanding[p]++;
          if (in_weights(req.ar.addr)) stats[p].weight_bursts++;
        end
        if (rsp.r_valid && req.r_ready) begin
          if (weight_id[p][rsp.r.id]) begin
            stats[p].weight_beats++;
            weight_beats_seen++;
            if (weight_beats_seen == weight_bytes / BeatBytes) last_weight_beat = longint'(cycle);
          end else if (streaming) begin
            stats[p].other_beats++;
          end
          if (rsp.r.last) outstanding[p]--;
        end
      end

      // The output store issues only once the MATMUL has completed
      if (lpw_req.aw_valid && lpw_rsp.aw_ready && first_store_aw < 0 &&
          lpw_req.aw.addr >= output_base && lpw_req.aw.addr < output_base + output_bytes) begin
        first_store_aw = longint'(cycle);
      end
    end
  end


  // Draft layer: every DLOAD and MATMUL pair is a window from its first NMS burst to the first
  // burst of the output store, which issues once the MATMUL has completed

  typedef struct {
    longint first_ar;
    longint output_aw;
    longint last_beat;
    longint unsigned bursts;
    longint unsigned index_beats;
    longint unsigned codebook_beats;
    longint unsigned outstanding_sum;
    longint unsigned r_refused;
    int outstanding_max;
    int output_beats;
    int output_errors;
  } window_t;

  typedef struct {
    addr_t addr;
    int beats;
    bit is_output;
    int window;
  } aw_entry_t;

  window_t windows[$];
  int open_window = -1;
  int nm_outstanding = 0;
  addr_t nm_burst_addr[int];
  int nm_burst_sent[int];
  logic [LpDataW-1:0] expected_out[addr_t];
  aw_entry_t aw_queue[$];
  lp_w_t w_queue[$];
  int w_beat = 0;

  task automatic load_expected_output();
    int fd;
    string token;
    addr_t addr = '0;
    logic [LpDataW-1:0] data;
    fd = $fopen({case_dir, "/out.img"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/out.img"});
      return;
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.substr(0, 0) == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", addr));
      end else begin
        void'($sscanf(token, "%h", data));
        expected_out[addr] = data;
        addr += BeatBytes;
      end
    end
    $fclose(fd);
  endtask

  function automatic bit in_region(addr_t addr, addr_t base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  function automatic bit in_output(addr_t addr);
    return in_region(addr, output_base, output_bytes);
  endfunction

  // Output rows of the step's token lanes against the model
  function automatic void check_output_beat(addr_t addr, lp_w_t w, int window);
    int unsigned lanes;
    if (window < 0 || window >= draft_step_tokens.size()) begin
      fail($sformatf("output store at 0x%010h outside a draft window", addr));
      return;
    end
    lanes = draft_step_tokens[window];
    windows[window].output_beats++;
    if (!expected_out.exists(addr)) begin
      fail($sformatf("output store at 0x%010h has no model word", addr));
      return;
    end
    for (int lane = 0; lane < int'(lanes); lane++) begin
      if (w.strb[lane*4+:4] !== 4'hF || w.data[lane*32+:32] !== expected_out[addr][lane*32+:32])
          begin
        if (windows[window].output_errors++ < 8) begin
          fail($sformatf(
               "step %0d output row 0x%0h lane %0d is 0x%08h, model 0x%08h",
               window,
               (addr - output_base) / BeatBytes,
               lane,
               w.data[lane*32+:32],
               expected_out[addr][lane*32+:32]
               ));
        end
      end
    end
  endfunction

  // Each word of the matrix must have been read exactly once per window so far
  function automatic void check_reads_once(int window);
    int count = window + 1;
    int wrong = 0;
    for (addr_t a = codebook_base; a < codebook_base + codebook_bytes; a += 64) begin
      if (u_nms.beat_reads(a) != count) wrong++;
      if (u_nms.beat_reads(a) != count && wrong <= 4) begin
        fail($sformatf(
             "step %0d: codebook word 0x%010h read %0d times in %0d steps",
             window,
             a,
             u_nms.beat_reads(
                 a
             ),
             count
             ));
      end
    end
    for (addr_t a = index_base; a < index_base + index_bytes; a += 64) begin
      if (u_nms.beat_reads(a) != count) wrong++;
      if (u_nms.beat_reads(a) != count && wrong <= 8) begin
        fail($sformatf(
             "step %0d: index word 0x%010h read %0d times in %0d steps",
             window,
             a,
             u_nms.beat_reads(
                 a
             ),
             count
             ));
      end
    end
    if (wrong != 0)
      fail($sformatf("step %0d: %0d NMS words not read once per step", window, wrong));
  endfunction

  always @(posedge clk) begin
    if (rst_n && draft_mode) begin
      automatic bit ar_taken = nm_req.ar_valid && nm_rsp.ar_ready;
      automatic bit r_taken = nm_rsp.r_valid && nm_req.r_ready;

      // NMS bursts
      if (ar_taken) begin
        automatic addr_t addr = nm_req.ar.addr;
        automatic addr_t last = addr + (int'(nm_req.ar.len) + 1) * 64;
        if (open_window < 0) begin
          window_t fresh;
          fresh = '{default: 0};
          fresh.first_ar = longint'(cycle);
          fresh.output_aw = -1;
          windows.push_back(fresh);
          open_window = windows.size() - 1;
        end
        if (!(in_region(
                addr, index_base, index_bytes
            ) && last <= index_base + index_bytes) && !(in_region(
                addr, codebook_base, codebook_bytes
            ) && last <= codebook_base + codebook_bytes)) begin
          fail($sformatf(
               "NMS burst at 0x%010h of %0d beats outside the draft matrix",
               addr,
               int'(nm_req.ar.len) + 1
               ));
        end
        nm_burst_addr[int'(nm_req.ar.id)] = addr;
        nm_burst_sent[int'(nm_req.ar.id)] = 0;
        windows[open_window].bursts++;
      end
      if (open_window >= 0) begin
        windows[open_window].outstanding_sum += nm_outstanding;
        if (nm_rsp.r_valid && !nm_req.r_ready) windows[open_window].r_refused++;
      end
      if (r_taken && nm_burst_addr.exists(int'(nm_rsp.r.id))) begin
        automatic int id = int'(nm_rsp.r.id);
        automatic addr_t beat_addr = nm_burst_addr[id] + nm_burst_sent[id] * 64;
        if (nm_rsp.r.resp != RespOkay) fail($sformatf("NMS beat at 0x%010h not OKAY", beat_addr));
        if (windows.size() != 0) begin
          automatic int w = windows.size() - 1;
          if (in_region(beat_addr, codebook_base, codebook_bytes)) windows[w].codebook_beats++;
          else windows[w].index_beats++;
          windows[w].last_beat = longint'(cycle);
        end
        nm_burst_sent[id]++;
        if (nm_rsp.r.last) nm_burst_addr.delete(id);
      end
      if (ar_taken) nm_outstanding++;
      if (r_taken && nm_rsp.r.last) nm_outstanding--;
      if (open_window >= 0 && nm_outstanding > windows[open_window].outstanding_max) begin
        windows[open_window].outstanding_max = nm_outstanding;
      end

      // Output store: its first burst closes the window
      if (lpw_req.aw_valid && lpw_rsp.aw_ready) begin
        aw_entry_t entry;
        entry.addr = lpw_req.aw.addr;
        entry.beats = int'(lpw_req.aw.len) + 1;
        entry.is_output = in_output(lpw_req.aw.addr);
        entry.window = entry.is_output ? open_window : -1;
        if (entry.is_output && open_window < 0) entry.window = windows.size() - 1;
        aw_queue.push_back(entry);
        if (entry.is_output && open_window >= 0) begin
          windows[open_window].output_aw = longint'(cycle);
          check_reads_once(open_window);
          open_window = -1;
        end
      end

      // Write data may lead its address, so beats wait for their AW
      if (lpw_req.w_valid && lpw_rsp.w_ready) w_queue.push_back(lpw_req.w);
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic lp_w_t beat = w_queue.pop_front();
        if (aw_queue[0].is_output) begin
          check_output_beat(aw_queue[0].addr + w_beat * BeatBytes, beat, aw_queue[0].window);
        end
        w_beat++;
        if (w_beat == aw_queue[0].beats) begin
          w_beat = 0;
          void'(aw_queue.pop_front());
        end
      end
    end
  end

  task automatic check_draft(longint unsigned run_cycles);
    longint unsigned weights;
    longint unsigned cb_reads;
    longint unsigned mac_busy;
    int steps = draft_step_tokens.size();
    host.read_expect(RegAccepted, expected_accepted, '1, RespOkay, "ACCEPTED at done");
    host.read_expect(RegRejected, expected_rejected, '1, RespOkay, "REJECTED at done");
    read_counter(RegWeightsLo, weights);
    read_counter(RegCbReadsLo, cb_reads);
    read_counter(RegMacBusyLo, mac_busy);
    $display("MEASURE draft_run_weights %0d", weights);
    $display("MEASURE draft_run_cb_reads %0d", cb_reads);
    $display("MEASURE draft_run_weights_per_cycle %0.2f", real'(weights) / real'(run_cycles));
    if (weights != draft_weights * steps) begin
      fail($sformatf(
           "WEIGHTS %0d, expected %0d for %0d steps", weights, draft_weights * steps, steps));
    end
    if (cb_reads != longint'(draft_blocks) * steps) begin
      fail($sformatf(
           "CB_READS %0d, expected one per block and step, %0d", cb_reads, draft_blocks * steps));
    end
    if (mac_busy != expected_mac_cycles) begin
      fail($sformatf("MAC_BUSY %0d, expected %0d", mac_busy, expected_mac_cycles));
    end
    if (windows.size() != steps) begin
      fail($sformatf("%0d DLOAD windows seen, expected %0d", windows.size(), steps));
    end
    foreach (windows[w]) begin
      automatic longint cycles = windows[w].output_aw - windows[w].first_ar;
      automatic real rate;
      automatic
      string
      tag = $sformatf(
          "draft_step%0d_tokens%0d", w, w < steps ? draft_step_tokens[w] : 0
      );
      if (windows[w].output_aw < 0) begin
        fail($sformatf("step %0d: no output store after the DLOAD", w));
        continue;
      end
      rate = real'(draft_weights) / real'(cycles);
      $display("MEASURE %s_window_cycles %0d", tag, cycles);
      $display("MEASURE %s_weights_per_cycle %0.2f", tag, rate);
      $display("MEASURE %s_rate_fraction %0.4f", tag, rate / 128.0);
      $display("MEASURE %s_cb_reads_port %0d", tag, windows[w].codebook_beats / 8);
      $display("MEASURE %s_nms_bursts %0d", tag, windows[w].bursts);
      $display("MEASURE %s_nms_bytes_per_cycle %0.2f", tag,
               real'((windows[w].index_beats + windows[w].codebook_beats) * 64) / real'(cycles));
      $display("MEASURE %s_nms_outstanding_mean %0.2f", tag,
               real'(windows[w].outstanding_sum) / real'(cycles));
      $display("MEASURE %s_nms_outstanding_max %0d", tag, windows[w].outstanding_max);
      $display("MEASURE %s_nms_r_refused %0.4f", tag, real'(windows[w].r_refused) / real'(cycles));
      if (windows[w].codebook_beats != codebook_bytes / 64 ||
          windows[w].index_beats != index_bytes / 64) begin
        fail($sformatf(
             "step %0d: %0d codebook and %0d index beats, expected %0d and %0d",
             w,
             windows[w].codebook_beats,
             windows[w].index_beats,
             codebook_bytes / 64,
             index_bytes / 64
             ));
      end
      if (windows[w].output_beats != output_bytes / BeatBytes) begin
        fail($sformatf(
             "step %0d: %0d output rows stored of %0d",
             w,
             windows[w].output_beats,
             output_bytes / BeatBytes
             ));
      end
      if (rate < DraftRateTarget) begin
        fail($sformatf("step %0d: %0.2f weights per cycle, below %0.1f", w, rate, DraftRateTarget));
      end
    end
  endtask

  // Run

  task automatic read_counter(logic [11:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    host.read_value(addr, low);
    host.read_value(addr + 12'h4, high);
    value = {high, low};
  endtask

  task automatic run_layer();
    logic [31:0] seen;
    bit raised;
    bit done = 1'b0;
    bit ok;
    longint unsigned start;
    longint unsigned mac_busy;
    longint unsigned run_cycles;
    longint unsigned layer_cycles;
    longint unsigned stream_cycles;
    real layer_busy;
    real run_busy;

    load_case(ok);
    if (!ok) return;
    apply_host_writes("host.txt");
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(RegIrqEnable, 32'hFF);
    start = cycle;
    host.write_ok(RegRunCtrl, 32'h1);
    while (!done && cycle - start < RunLimit) begin
      host.service_irq(RegIrqStatus, int'(RunLimit), seen, raised);
      if (!raised) break;
      if (seen[IrqFault0] || seen[IrqFault1]) fail($sformatf("fault interrupt 0x%02h", seen));
      if (seen[IrqDone]) done = 1'b1;
    end
    if (!draft_mode) begin
      $display("cycles from the START write: first weight burst %0d, last weight beat %0d, %s %0d",
               first_weight_ar - longint'(start), last_weight_beat - longint'(start),
               "first output burst", first_store_aw - longint'(start));
    end
    if (!done) begin
      fail($sformatf("run not done after %0d cycles", cycle - start));
      return;
    end

    // Result and run state. The draft's outputs are checked as they are stored, because its
    // steps store to the same rows with different token counts.
    if (!draft_mode && u_lpddr.compare_image({case_dir, "/out.img"}) != 0) begin
      fail("MATMUL output differs from the reference model");
    end
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from the reference model");
    end
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegSteps, expected_steps, '1, RespOkay, "STEPS at done");
    host.read_expect(RegStatus, 32'h0, 32'h771, RespOkay, "STATUS at done");
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                       "no fault recorded");
    end

    // Counters over the run, from START to done
    read_counter(RegMacBusyLo, mac_busy);
    read_counter(RegCyclesLo, run_cycles);
    if (draft_mode) begin
      check_draft(run_cycles);
      return;
    end
    if (mac_busy != expected_mac_cycles) begin
      fail($sformatf("MAC_BUSY %0d, expected %0d", mac_busy, expected_mac_cycles));
    end
    if (first_weight_ar < 0 || last_weight_beat < 0 || first_store_aw < 0) begin
      fail("stream start, stream end or output store not seen at the ports");
      return;
    end

    // Layer window: first weight burst accepted to first output burst accepted
    layer_cycles = longint'(first_store_aw - first_weight_ar);
    stream_cycles = longint'(last_weight_beat - first_weight_ar + 1);
    layer_busy = real'(mac_busy) / real'(layer_cycles);
    run_busy = real'(mac_busy) / real'(run_cycles);
    $display("MEASURE mac_busy_verify_layer %0.4f", layer_busy);
    $display("MEASURE mac_busy_run %0.4f", run_busy);
    $display("MEASURE mac_busy_cycles %0d", mac_busy);
    $display("MEASURE verify_layer_cycles %0d", layer_cycles);
    $display("MEASURE run_cycles %0d", run_cycles);
    $display("MEASURE weight_stream_cycles %0d", stream_cycles);
    $display("MEASURE weight_stream_bytes_per_cycle %0.2f",
             real'(weight_beats_seen * BeatBytes) / real'(stream_cycles));
    for (int p = 0; p < NumRdPorts; p++) begin
      automatic string port = $sformatf("lpr%0d", p);
      automatic real   window = real'(stream_cycles);
      $display("MEASURE %s_weight_bytes_per_cycle %0.2f", port,
               real'(stats[p].weight_beats * BeatBytes) / window);
      $display("MEASURE %s_other_bytes_per_cycle %0.2f", port,
               real'(stats[p].other_beats * BeatBytes) / window);
      $display("MEASURE %s_weight_bursts %0d", port, stats[p].weight_bursts);
      $display("MEASURE %s_outstanding_mean %0.2f", port, real'(stats[p].outstanding_sum) / window);
      $display("MEASURE %s_outstanding_max %0d", port, stats[p].outstanding_max);
      $display("MEASURE %s_outstanding_full %0.4f", port, real'(stats[p].full_cycles) / window);
      $display("MEASURE %s_r_valid %0.4f", port, real'(stats[p].r_offered) / window);
      $display("MEASURE %s_r_refused %0.4f", port, real'(stats[p].r_refused) / window);
      $display("MEASURE %s_ar_stalled %0.4f", port, real'(stats[p].ar_stalled) / window);
      $display("MEASURE %s_ar_idle_with_free_slot %0.4f", port, real'(stats[p].ar_idle) / window);
    end
    if (weight_beats_seen != weight_bytes / BeatBytes) begin
      fail($sformatf("%0d weight beats read of %0d", weight_beats_seen, weight_bytes / BeatBytes));
    end
    if (layer_busy < MacBusyTarget) begin
      fail($sformatf("MAC busy %0.4f over the layer, below %0.2f", layer_busy, MacBusyTarget));
    end
  endtask

  // Main

  initial begin
    int unsigned value;
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    u_lpddr.set_latency(ReadLatency, LatencySpread);
    u_lpddr.set_backpressure(BackpressurePct);
    u_nms.set_latency(NmsLatencyMin, NmsLatencyMax);
    u_nms.set_backpressure(BackpressurePct);
    start_host();
    run_layer();
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
