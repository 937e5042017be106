// LPDDR behind the two AXI4 read managers and the write manager of the block
`timescale 1ns / 1ps

module fn_lpddr_model
  import fn_axi_pkg::*;
  import fn_mem_pkg::*;
#(
    parameter int unsigned MeanLatency = 154,
    parameter int unsigned LatencySpread = 40,
    parameter int unsigned WriteLatency = 60,
    parameter int unsigned BackpressurePct = 10,
    parameter int unsigned RefreshPeriod = 1498,
    parameter int unsigned RefreshCycles = 30,
    parameter int unsigned AcceptLimit = 32,
    parameter string Name = "lpddr"
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  lp_rd_req_t rd0_req_i,
    output lp_rd_rsp_t rd0_rsp_o,
    input  lp_rd_req_t rd1_req_i,
    output lp_rd_rsp_t rd1_rsp_o,
    input  lp_wr_req_t wr_req_i,
    output lp_wr_rsp_t wr_rsp_o
);

  localparam int unsigned NumRdPorts = 2;
  localparam int unsigned BeatBytes = LpDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned IdCount = 2 ** LpIdW;
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [3:0] ExpectedCache = 4'b0011;

  typedef logic [LpDataW-1:0] word_t;
  typedef logic [BeatBytes-1:0] strb_t;

  typedef struct {
    lp_id_t id;
    addr_t addr;
    int unsigned beats;
    resp_e resp;
  } aw_entry_t;

  typedef struct {
    word_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  typedef struct {
    longint unsigned serial;
    lp_id_t id;
    resp_e resp;
    longint unsigned ready_at;
    addr_t addr;
    word_t data[$];
    strb_t strb[$];
    bit applied;
  } b_entry_t;

  // Knobs
  int unsigned latency_mean = MeanLatency;
  int unsigned latency_spread = LatencySpread;
  int unsigned write_latency = WriteLatency;
  int unsigned bp_ar_pct = BackpressurePct;
  int unsigned bp_r_pct = BackpressurePct;
  int unsigned bp_aw_pct = BackpressurePct;
  int unsigned bp_w_pct = BackpressurePct;
  int unsigned bp_b_pct = BackpressurePct;
  int unsigned refresh_period = RefreshPeriod;
  int unsigned refresh_cycles = RefreshCycles;
  int unsigned accept_limit = AcceptLimit;
  bit interleave = 1'b1;
  bit reorder = 1'b1;
  bit write_at_b = 1'b0;
  bit fill_pattern = 1'b1;
  bit ids_unique_across_ports = 1'b0;
  bit check_reset_outputs = 1'b1;
  bit trace = 1'b0;

  // Error and hold rules, and the read bursts of each port
  fn_mem_rules rules = new();
  fn_rd_queue rd_q0 = new(BeatBytes, rules);
  fn_rd_queue rd_q1 = new(BeatBytes, rules);

  // Memory
  word_t mem[addr_t];

  // State
  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  aw_entry_t aw_q[$];
  w_beat_t w_q[$];
  b_entry_t b_q[$];
  longint unsigned b_shown;
  bit wr_id_busy[IdCount];
  int unsigned wr_outstanding = 0;

  // Statistics
  longint unsigned rd_bursts = 0;
  longint unsigned rd_beats = 0;
  longint unsigned wr_bursts = 0;
  longint unsigned wr_beats = 0;
  longint unsigned unwritten_reads = 0;
  int unsigned protocol_errors = 0;

  // Outputs, updated once per edge
  lp_rd_rsp_t rd_rsp_now[NumRdPorts];
  lp_rd_rsp_t rd_rsp_q[NumRdPorts];
  lp_wr_rsp_t wr_rsp_now;
  lp_wr_rsp_t wr_rsp_q;
  lp_rd_req_t rd_req_prev[NumRdPorts];
  lp_wr_req_t wr_req_prev;
  bit ar_waiting[NumRdPorts];
  bit aw_waiting;
  bit w_waiting;
  bit prev_valid = 1'b0;

  assign rd0_rsp_o = rd_rsp_q[0];
  assign rd1_rsp_o = rd_rsp_q[1];
  assign wr_rsp_o  = wr_rsp_q;

  // Plusarg overrides
  initial begin
    int unsigned value;
    if ($value$plusargs("lpddr_latency=%d", value)) latency_mean = value;
    if ($value$plusargs("lpddr_spread=%d", value)) latency_spread = value;
    if ($value$plusargs("lpddr_write_latency=%d", value)) write_latency = value;
    if ($value$plusargs("lpddr_bp=%d", value)) set_backpressure(value);
    if ($value$plusargs("lpddr_refresh_period=%d", value)) refresh_period = value;
    if ($value$plusargs("lpddr_refresh_cycles=%d", value)) refresh_cycles = value;
    if ($value$plusargs("lpddr_error_permille=%d", value)) rules.error_permille = value;
    if ($test$plusargs("lpddr_write_at_b")) write_at_b = 1'b1;
    if ($test$plusargs("lpddr_no_interleave")) interleave = 1'b0;
    if ($test$plusargs("lpddr_in_order")) reorder = 1'b0;
    if ($test$plusargs("lpddr_trace")) trace = 1'b1;
    for (int p = 0; p < NumRdPorts; p++) begin
      rd_rsp_now[p] = '0;
      rd_rsp_q[p]   = '0;
    end
    wr_rsp_now = '0;
    wr_rsp_q   = '0;
  end

  // Run-time knobs

  task automatic set_latency(int unsigned mean, int unsigned spread);
    latency_mean   = mean;
    latency_spread = spread;
  endtask

  task automatic set_backpressure(int unsigned percent);
    bp_ar_pct = percent;
    bp_r_pct  = percent;
    bp_aw_pct = percent;
    bp_w_pct  = percent;
    bp_b_pct  = percent;
  endtask

  task automatic set_refresh(int unsigned period, int unsigned cycles);
    refresh_period = period;
    refresh_cycles = cycles;
  endtask

  task automatic set_random_errors(int unsigned permille, resp_e resp);
    rules.error_permille = permille;
    rules.random_resp = resp;
  endtask

  // Bursts touching [lo, hi) answer resp, count times (0 for ever)
  task automatic add_error_range(addr_t lo, addr_t hi, resp_e resp, bit on_read, bit on_write,
                                 int count);
    rules.add_error_range(lo, hi, resp, on_read, on_write, count);
  endtask

  task automatic clear_error_ranges();
    rules.clear_error_ranges();
  endtask

  // After skip more read bursts whose ID equals value under mask, count such bursts answer resp,
  // delay cycles later than the others
  task automatic fail_reads_of(mem_id_t value, mem_id_t mask, resp_e resp, int unsigned count,
                               int unsigned skip = 0, int unsigned delay = 0);
    rules.fail_reads_of(value, mask, resp, count, skip, delay);
  endtask

  // Bursts touching [lo, hi) get no read data or write response until the range is released
  task automatic add_hold_range(addr_t lo, addr_t hi, bit on_read, bit on_write);
    rules.add_hold_range(lo, hi, on_read, on_write);
  endtask

  task automatic release_hold_range(addr_t lo, addr_t hi);
    rules.release_hold_range(lo, hi);
  endtask

  // Memory access

  function automatic word_t fill_word(addr_t word_addr);
    word_t word;
    for (int lane = 0; lane < LpDataW / 32; lane++) begin
      word[lane*32+:32] = fill_pattern ? (32'hA5C3_0000 ^ (word_addr[31:0] * 8 + lane)) : '0;
    end
    return word;
  endfunction

  function automatic word_t read_word(addr_t addr);
    addr_t key = addr >> BeatShift;
    return mem.exists(key) ? mem[key] : fill_word(key);
  endfunction

  function automatic bit word_written(addr_t addr);
    return mem.exists(addr >> BeatShift);
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    word_t word = read_word(addr);
    return word[addr[BeatShift-1:0]*8+:8];
  endfunction

  function automatic void write_word(addr_t addr, word_t data, strb_t strb = '1);
    addr_t key = addr >> BeatShift;
    word_t word = mem.exists(key) ? mem[key] : fill_word(key);
    for (int b = 0; b < BeatBytes; b++) begin
      if (strb[b]) word[b*8+:8] = data[b*8+:8];
    end
    mem[key] = word;
  endfunction

  task automatic write_byte(addr_t addr, logic [7:0] value);
    word_t data = '0;
    strb_t strb = '0;
    data[addr[BeatShift-1:0]*8+:8] = value;
    strb[addr[BeatShift-1:0]] = 1'b1;
    write_word(addr, data, strb);
  endtask

  task automatic clear_memory();
    mem.delete();
  endtask

  // An image holds "@ADDR" lines (byte address in hex), each followed by hex
  // words of 32 bytes, most significant byte first, at consecutive addresses.
  // Returns the number of words read, or -1 if the file cannot be opened.
  function automatic int load_image(string path);
    int fd;
    int words = 0;
    string token;
    addr_t addr = '0;
    word_t data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("%s: cannot open image %s", Name, path);
      return -1;
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.substr(0, 0) == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", addr));
      end else begin
        void'($sscanf(token, "%h", data));
        write_word(addr, data);
        addr += BeatBytes;
        words++;
      end
    end
    $fclose(fd);
    return words;
  endfunction

  // Compares memory with an image; returns the number of differing words
  function automatic int compare_image(string path, int max_reports = 10);
    int fd;
    int differ = 0;
    string token;
    addr_t addr = '0;
    word_t expected;
    word_t seen;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("%s: cannot open image %s", Name, path);
      return 1;
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.substr(0, 0) == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", addr));
      end else begin
        void'($sscanf(token, "%h", expected));
        seen = read_word(addr);
        if (seen !== expected) begin
          if (differ < max_reports) begin
            $display("%s: word at 0x%010h is %h, expected %h", Name, addr, seen, expected);
          end
          differ++;
        end
        addr += BeatBytes;
      end
    end
    $fclose(fd);
    return differ;
  endfunction

  // Helpers

  function automatic bit chance(int unsigned percent);
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  function automatic longint unsigned sample_latency(int unsigned mean, int unsigned spread);
    int low = int'(mean) - int'(spread);
    if (low < 1) low = 1;
    return longint'($urandom_range(mean + spread, low));
  endfunction

  function automatic bit in_refresh();
    return refresh_period != 0 && (cycle % refresh_period) < refresh_cycles;
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("%s: %s", Name, what);
  endfunction

  function automatic void check_ax(string channel, lp_ax_t ax);
    int unsigned beats = int'(ax.len) + 1;
    if (ax.len > LpBurstBeats - 1) begin
      protocol_error($sformatf("%s len %0d over %0d beats", channel, ax.len, LpBurstBeats));
    end
    if (ax.size != BeatSize) protocol_error($sformatf("%s size %0d", channel, ax.size));
    if (ax.burst != BurstIncr) protocol_error($sformatf("%s burst type %0d", channel, ax.burst));
    if (ax.addr[BeatShift-1:0] != '0) begin
      protocol_error($sformatf("%s address 0x%010h not 32-byte aligned", channel, ax.addr));
    end
    if (int'(ax.addr[11:0]) + beats * BeatBytes > PageBytes) begin
      protocol_error($sformatf(
                     "%s burst at 0x%010h of %0d beats crosses 4 KB", channel, ax.addr, beats));
    end
    if (ax.cache != ExpectedCache) protocol_error($sformatf("%s cache 0x%0h", channel, ax.cache));
    if (ax.prot != '0) protocol_error($sformatf("%s prot 0x%0h", channel, ax.prot));
  endfunction

  function automatic fn_rd_queue rd_q(int p);
    return p == 0 ? rd_q0 : rd_q1;
  endfunction

  function automatic bit id_busy_any(lp_id_t id);
    for (int p = 0; p < NumRdPorts; p++) begin
      if (rd_q(p).busy(mem_id_t'(id))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read port

  task automatic step_read_port(int p, lp_rd_req_t req);
    fn_rd_queue queue = rd_q(p);
    int pick;

    // Stable request while waiting
    if (prev_valid && ar_waiting[p]) begin
      if (!req.ar_valid) protocol_error($sformatf("read %0d: ar_valid dropped before ready", p));
      else if (req.ar !== rd_req_prev[p].ar) begin
        protocol_error($sformatf("read %0d: AR changed while waiting", p));
      end
    end
    if ($isunknown(req.ar_valid) || $isunknown(req.r_ready)) begin
      protocol_error($sformatf("read %0d: unknown valid or ready", p));
    end

    // R handshake
    if (rd_rsp_now[p].r_valid && req.r_ready) begin
      queue.taken();
      rd_beats++;
      rd_rsp_now[p].r_valid = 1'b0;
    end

    // AR handshake
    ar_waiting[p] = req.ar_valid && !rd_rsp_now[p].ar_ready;
    if (req.ar_valid && rd_rsp_now[p].ar_ready) begin
      rd_burst_t burst;
      check_ax($sformatf("read %0d AR", p), req.ar);
      if (queue.busy(mem_id_t'(req.ar.id))) begin
        protocol_error($sformatf("read %0d: ID 0x%0h already outstanding", p, req.ar.id));
      end else if (ids_unique_across_ports && id_busy_any(req.ar.id)) begin
        protocol_error($sformatf("read %0d: ID 0x%0h outstanding on the other port", p, req.ar.id));
      end
      if (queue.size() >= MaxOutstanding) begin
        protocol_error($sformatf("read %0d: more than %0d bursts outstanding", p, MaxOutstanding));
      end
      burst = queue.accept(
          mem_id_t'(req.ar.id),
          req.ar.addr,
          int'(req.ar.len) + 1,
          cycle + sample_latency(
              latency_mean, latency_spread)
      );
      rd_bursts++;
      if (trace) begin
        $display("%t %s: read %0d AR id 0x%0h addr 0x%010h len %0d ready at %0d resp %s", $time,
                 Name, p, req.ar.id, req.ar.addr, req.ar.len, burst.ready_at, burst.resp.name());
      end
    end

    // Next R beat
    if (!rd_rsp_now[p].r_valid && !in_refresh() && !chance(bp_r_pct)) begin
      queue.interleave = interleave;
      queue.reorder = reorder;
      pick = queue.pick(cycle);
      if (pick >= 0) begin
        addr_t beat_addr = queue.show(pick);
        if (!word_written(beat_addr)) unwritten_reads++;
        rd_rsp_now[p].r_valid = 1'b1;
        rd_rsp_now[p].r.id = lp_id_t'(queue.bursts[pick].id);
        rd_rsp_now[p].r.data = read_word(beat_addr);
        rd_rsp_now[p].r.resp = queue.bursts[pick].resp;
        rd_rsp_now[p].r.last = queue.last_beat(pick);
      end
    end
    if (!rd_rsp_now[p].r_valid) rd_rsp_now[p].r = '0;

    rd_rsp_now[p].ar_ready = queue.size() < accept_limit && !chance(bp_ar_pct);
  endtask

  // Write port

  // Failed bursts leave memory unchanged
  task automatic apply_write(int index);
    if (b_q[index].applied) return;
    b_q[index].applied = 1'b1;
    if (b_q[index].resp != RespOkay) return;
    for (int i = 0; i < b_q[index].data.size(); i++) begin
      write_word(b_q[index].addr + i * BeatBytes, b_q[index].data[i], b_q[index].strb[i]);
    end
  endtask

  task automatic step_write_port(lp_wr_req_t req);
    int candidates[$];
    int pick;

    // Stable requests while waiting
    if (prev_valid && aw_waiting) begin
      if (!req.aw_valid) protocol_error("write: aw_valid dropped before ready");
      else if (req.aw !== wr_req_prev.aw) protocol_error("write: AW changed while waiting");
    end
    if (prev_valid && w_waiting) begin
      if (!req.w_valid) protocol_error("write: w_valid dropped before ready");
      else if (req.w !== wr_req_prev.w) protocol_error("write: W changed while waiting");
    end
    if ($isunknown(req.aw_valid) || $isunknown(req.w_valid) || $isunknown(req.b_ready)) begin
      protocol_error("write: unknown valid or ready");
    end

    // B handshake
    if (wr_rsp_now.b_valid && req.b_ready) begin
      foreach (b_q[i]) begin
        if (b_q[i].serial == b_shown) begin
          apply_write(i);
          wr_id_busy[b_q[i].id] = 1'b0;
          b_q.delete(i);
          break;
        end
      end
      wr_outstanding--;
      wr_rsp_now.b_valid = 1'b0;
    end

    // AW handshake
    aw_waiting = req.aw_valid && !wr_rsp_now.aw_ready;
    if (req.aw_valid && wr_rsp_now.aw_ready) begin
      aw_entry_t entry;
      check_ax("write AW", req.aw);
      if (wr_id_busy[req.aw.id]) begin
        protocol_error($sformatf("write: ID 0x%0h already outstanding", req.aw.id));
      end
      if (wr_outstanding >= MaxOutstanding) begin
        protocol_error($sformatf("write: more than %0d bursts outstanding", MaxOutstanding));
      end
      entry.id = req.aw.id;
      entry.addr = req.aw.addr;
      entry.beats = int'(req.aw.len) + 1;
      entry.resp =
          rules.burst_resp(mem_id_t'(req.aw.id), req.aw.addr, entry.beats, BeatBytes, 1'b0);
      aw_q.push_back(entry);
      wr_id_busy[req.aw.id] = 1'b1;
      wr_outstanding++;
      wr_bursts++;
      if (trace) begin
        $display("%t %s: AW id 0x%0h addr 0x%010h len %0d resp %s", $time, Name, req.aw.id,
                 req.aw.addr, req.aw.len, entry.resp.name());
      end
    end

    // W handshake
    w_waiting = req.w_valid && !wr_rsp_now.w_ready;
    if (req.w_valid && wr_rsp_now.w_ready) begin
      w_beat_t beat;
      beat.data = req.w.data;
      beat.strb = req.w.strb;
      beat.last = req.w.last;
      w_q.push_back(beat);
      wr_beats++;
    end

    // Bursts whose data is complete
    while (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
      b_entry_t entry;
      entry.serial = ++serial;
      entry.id = aw_q[0].id;
      entry.resp = aw_q[0].resp;
      entry.addr = aw_q[0].addr;
      entry.ready_at = cycle + sample_latency(write_latency, write_latency / 4);
      entry.applied = 1'b0;
      for (int beat = 0; beat < aw_q[0].beats; beat++) begin
        bit last_expected = (beat == aw_q[0].beats - 1);
        if (w_q[0].last !== last_expected) begin
          protocol_error($sformatf(
                         "write: WLAST %0b on beat %0d of %0d at 0x%010h",
                         w_q[0].last,
                         beat,
                         aw_q[0].beats,
                         aw_q[0].addr
                         ));
        end
        entry.data.push_back(w_q[0].data);
        entry.strb.push_back(w_q[0].strb);
        void'(w_q.pop_front());
      end
      void'(aw_q.pop_front());
      b_q.push_back(entry);
      if (!write_at_b) apply_write(b_q.size() - 1);
    end

    // Next B
    if (!wr_rsp_now.b_valid && !in_refresh() && !chance(bp_b_pct)) begin
      foreach (b_q[i]) begin
        bit older_same_id = 1'b0;
        if (rules.held(
                b_q[i].addr, b_q[i].data.size() * BeatBytes, 1'b0
            ) || b_q[i].ready_at > cycle) begin
          if (!reorder) break;
          continue;
        end
        for (int j = 0; j < i; j++) begin
          if (b_q[j].id == b_q[i].id) older_same_id = 1'b1;
        end
        if (!older_same_id) candidates.push_back(i);
        if (!reorder) break;
      end
      if (candidates.size() != 0) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        b_shown = b_q[pick].serial;
        wr_rsp_now.b_valid = 1'b1;
        wr_rsp_now.b.id = b_q[pick].id;
        wr_rsp_now.b.resp = b_q[pick].resp;
      end
    end
    if (!wr_rsp_now.b_valid) wr_rsp_now.b = '0;

    wr_rsp_now.aw_ready = aw_q.size() < accept_limit && !chance(bp_aw_pct);
    wr_rsp_now.w_ready  = w_q.size() < accept_limit * LpBurstBeats && !chance(bp_w_pct);
  endtask

  // Reset drops bursts in flight. Write data that was complete stays applied.
  task automatic reset_state();
    foreach (b_q[i]) apply_write(i);
    for (int p = 0; p < NumRdPorts; p++) begin
      rd_q(p).clear();
      rd_rsp_now[p] = '0;
    end
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    for (int id = 0; id < IdCount; id++) wr_id_busy[id] = 1'b0;
    wr_outstanding = 0;
    wr_rsp_now = '0;
    prev_valid = 1'b0;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
    end else begin
      cycle++;
      step_read_port(0, rd0_req_i);
      step_read_port(1, rd1_req_i);
      step_write_port(wr_req_i);
      rd_req_prev[0] = rd0_req_i;
      rd_req_prev[1] = rd1_req_i;
      wr_req_prev = wr_req_i;
      prev_valid = 1'b1;
    end
    for (int p = 0; p < NumRdPorts; p++) rd_rsp_q[p] <= rd_rsp_now[p];
    wr_rsp_q <= wr_rsp_now;
  end

  // Manager outputs during reset. A simulation that starts with reset already low gives the
  // asynchronous reset no edge, so flops from a random start state are cleared only by the first
  // clock edge; the check starts at the second edge of each reset.
  bit reset_seen = 1'b0;
  always @(posedge clk_i) reset_seen <= !rst_ni;

  always @(posedge clk_i) begin
    if (!rst_ni && reset_seen && check_reset_outputs && (rd0_req_i.ar_valid === 1'b1 ||
        rd0_req_i.r_ready === 1'b1 || rd1_req_i.ar_valid === 1'b1 || rd1_req_i.r_ready === 1'b1 ||
        wr_req_i.aw_valid === 1'b1 || wr_req_i.w_valid === 1'b1 || wr_req_i.b_ready === 1'b1)) begin
      protocol_error("valid or ready high during reset");
    end
  end

  function automatic int unsigned outstanding_reads();
    return rd_q0.size() + rd_q1.size();
  endfunction

  function automatic int unsigned outstanding_writes();
    return wr_outstanding;
  endfunction

  function automatic void report();
    $display(
        "%s: %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d errors injected, %0d reads of unwritten words, %0d protocol errors",
        Name, rd_bursts, rd_beats, wr_bursts, wr_beats, rules.errors_injected, unwritten_reads,
        protocol_errors);
  endfunction

endmodule
