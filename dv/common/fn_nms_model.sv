// Near-memory store behind the block's 512-bit AXI4 read manager
`timescale 1ns / 1ps
//
// The store is read-only from the port. The testbench fills it with
// load_image (same format as the LPDDR model, 64-byte words), write_word or
// write_byte, and looks at it with read_word and read_byte, none of which
// count as port reads. Every beat read through the port is counted per word,
// so beat_reads(addr) tells how often the block fetched a word since the last
// clear_read_counts().

module fn_nms_model
  import fn_axi_pkg::*;
#(
    parameter int unsigned MinLatency = 32,
    parameter int unsigned MaxLatency = 256,
    parameter int unsigned BackpressurePct = 10,
    parameter int unsigned AcceptLimit = 32,
    parameter string Name = "nms"
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  nm_rd_req_t rd_req_i,
    output nm_rd_rsp_t rd_rsp_o
);

  localparam int unsigned BeatBytes = NmDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned IdCount = 2 ** NmIdW;
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [3:0] ExpectedCache = 4'b0011;

  typedef logic [NmDataW-1:0] word_t;

  typedef struct {
    longint unsigned serial;
    logic [NmIdW-1:0] id;
    addr_t addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    resp_e resp;
  } burst_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    resp_e resp;
    int remaining;
  } error_range_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
  } hold_range_t;

  // Knobs
  int unsigned latency_min = MinLatency;
  int unsigned latency_max = MaxLatency;
  int unsigned bp_ar_pct = BackpressurePct;
  int unsigned bp_r_pct = BackpressurePct;
  int unsigned accept_limit = AcceptLimit;
  bit interleave = 1'b1;
  bit reorder = 1'b1;
  bit trace = 1'b0;
  error_range_t error_ranges[$];
  hold_range_t hold_ranges[$];

  word_t mem[addr_t];
  int unsigned read_count[addr_t];

  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  burst_t rd_q[$];
  longint unsigned shown;
  bit id_busy[IdCount];
  nm_rd_rsp_t rsp_now;
  nm_rd_rsp_t rsp_q;
  nm_rd_req_t req_prev;
  bit ar_waiting;
  bit prev_valid = 1'b0;

  longint unsigned bursts = 0;
  longint unsigned beats_sent = 0;
  longint unsigned errors_injected = 0;
  longint unsigned unwritten_reads = 0;
  int unsigned protocol_errors = 0;

  assign rd_rsp_o = rsp_q;

  // Plusarg overrides
  initial begin
    int unsigned value;
    if ($value$plusargs("nms_latency_min=%d", value)) latency_min = value;
    if ($value$plusargs("nms_latency_max=%d", value)) latency_max = value;
    if ($value$plusargs("nms_bp=%d", value)) set_backpressure(value);
    if ($test$plusargs("nms_in_order")) reorder = 1'b0;
    if ($test$plusargs("nms_trace")) trace = 1'b1;
    rsp_now = '0;
    rsp_q   = '0;
  end

  task automatic set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = maximum;
  endtask

  task automatic set_backpressure(int unsigned percent);
    bp_ar_pct = percent;
    bp_r_pct  = percent;
  endtask

  task automatic add_error_range(addr_t lo, addr_t hi, resp_e resp, int count);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.remaining = (count == 0) ? -1 : count;
    error_ranges.push_back(range);
  endtask

  task automatic clear_error_ranges();
    error_ranges.delete();
  endtask

  // Bursts touching [lo, hi) get no read data until the range is released
  task automatic add_hold_range(addr_t lo, addr_t hi);
    hold_range_t range;
    range.lo = lo;
    range.hi = hi;
    hold_ranges.push_back(range);
  endtask

  task automatic release_hold_range(addr_t lo, addr_t hi);
    for (int i = hold_ranges.size() - 1; i >= 0; i--) begin
      if (hold_ranges[i].lo == lo && hold_ranges[i].hi == hi) hold_ranges.delete(i);
    end
  endtask

  function automatic int unsigned outstanding();
    return rd_q.size();
  endfunction

  // Memory access

  function automatic word_t fill_word(addr_t word_addr);
    word_t word;
    for (int lane = 0; lane < NmDataW / 32; lane++) begin
      word[lane*32+:32] = 32'h5A3C_0000 ^ (word_addr[31:0] * 16 + lane);
    end
    return word;
  endfunction

  function automatic word_t read_word(addr_t addr);
    addr_t key = addr >> BeatShift;
    return mem.exists(key) ? mem[key] : fill_word(key);
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    word_t word = read_word(addr);
    return word[addr[BeatShift-1:0]*8+:8];
  endfunction

  function automatic void write_word(addr_t addr, word_t data);
    mem[addr>>BeatShift] = data;
  endfunction

  task automatic write_byte(addr_t addr, logic [7:0] value);
    word_t word = read_word(addr);
    word[addr[BeatShift-1:0]*8+:8] = value;
    mem[addr>>BeatShift] = word;
  endtask

  task automatic clear_memory();
    mem.delete();
  endtask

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

  function automatic int unsigned beat_reads(addr_t addr);
    addr_t key = addr >> BeatShift;
    return read_count.exists(key) ? read_count[key] : 0;
  endfunction

  task automatic clear_read_counts();
    read_count.delete();
  endtask

  // Helpers

  function automatic bit chance(int unsigned percent);
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  function automatic resp_e pick_resp(addr_t addr, int unsigned beats);
    addr_t last = addr + beats * BeatBytes;
    foreach (error_ranges[i]) begin
      if (error_ranges[i].remaining != 0 && addr < error_ranges[i].hi &&
          last > error_ranges[i].lo) begin
        if (error_ranges[i].remaining > 0) error_ranges[i].remaining--;
        errors_injected++;
        return error_ranges[i].resp;
      end
    end
    return RespOkay;
  endfunction

  function automatic bit held(addr_t addr, int unsigned beats);
    addr_t last = addr + beats * BeatBytes;
    foreach (hold_ranges[i]) begin
      if (addr < hold_ranges[i].hi && last > hold_ranges[i].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("%s: %s", Name, what);
  endfunction

  function automatic void check_ar(nm_ar_t ar);
    int unsigned beats = int'(ar.len) + 1;
    if (ar.len > NmBurstBeats - 1) protocol_error($sformatf("AR len %0d", ar.len));
    if (ar.size != BeatSize) protocol_error($sformatf("AR size %0d", ar.size));
    if (ar.burst != BurstIncr) protocol_error($sformatf("AR burst type %0d", ar.burst));
    if (ar.addr[BeatShift-1:0] != '0) begin
      protocol_error($sformatf("AR address 0x%010h not 64-byte aligned", ar.addr));
    end
    if (int'(ar.addr[11:0]) + beats * BeatBytes > PageBytes) begin
      protocol_error($sformatf("AR burst at 0x%010h of %0d beats crosses 4 KB", ar.addr, beats));
    end
    if (ar.id[NmIdW-1] != 1'b0) protocol_error($sformatf("AR ID 0x%0h has bit 4 set", ar.id));
    if (ar.cache != ExpectedCache) protocol_error($sformatf("AR cache 0x%0h", ar.cache));
    if (ar.prot != '0) protocol_error($sformatf("AR prot 0x%0h", ar.prot));
  endfunction

  task automatic step(nm_rd_req_t req);
    int candidates[$];
    int pick;
    bit continuing = 1'b0;

    if (prev_valid && ar_waiting) begin
      if (!req.ar_valid) protocol_error("ar_valid dropped before ready");
      else if (req.ar !== req_prev.ar) protocol_error("AR changed while waiting");
    end
    if ($isunknown(req.ar_valid) || $isunknown(req.r_ready)) begin
      protocol_error("unknown valid or ready");
    end

    // R handshake
    if (rsp_now.r_valid && req.r_ready) begin
      foreach (rd_q[i]) begin
        if (rd_q[i].serial == shown) begin
          rd_q[i].sent++;
          beats_sent++;
          if (rd_q[i].sent == rd_q[i].beats) begin
            id_busy[rd_q[i].id] = 1'b0;
            rd_q.delete(i);
          end
          break;
        end
      end
      rsp_now.r_valid = 1'b0;
    end

    // AR handshake
    ar_waiting = req.ar_valid && !rsp_now.ar_ready;
    if (req.ar_valid && rsp_now.ar_ready) begin
      burst_t burst;
      check_ar(req.ar);
      if (id_busy[req.ar.id]) protocol_error($sformatf("ID 0x%0h already outstanding", req.ar.id));
      if (rd_q.size() >= MaxOutstanding) begin
        protocol_error($sformatf("more than %0d bursts outstanding", MaxOutstanding));
      end
      burst.serial = ++serial;
      burst.id = req.ar.id;
      burst.addr = req.ar.addr;
      burst.beats = int'(req.ar.len) + 1;
      burst.sent = 0;
      burst.ready_at = cycle + $urandom_range(latency_max, latency_min);
      burst.resp = pick_resp(req.ar.addr, burst.beats);
      rd_q.push_back(burst);
      id_busy[req.ar.id] = 1'b1;
      bursts++;
      if (trace) begin
        $display("%t %s: AR id 0x%0h addr 0x%010h len %0d", $time, Name, req.ar.id, req.ar.addr,
                 req.ar.len);
      end
    end

    // Next R beat
    if (!rsp_now.r_valid && !chance(bp_r_pct)) begin
      if (!interleave) begin
        foreach (rd_q[i]) begin
          if (rd_q[i].sent != 0) begin
            if (!held(rd_q[i].addr, rd_q[i].beats)) candidates.push_back(i);
            continuing = 1'b1;
            break;
          end
        end
      end
      if (!continuing) begin
        foreach (rd_q[i]) begin
          bit older_same_id = 1'b0;
          if (held(rd_q[i].addr, rd_q[i].beats) || rd_q[i].ready_at > cycle) begin
            if (!reorder) break;
            continue;
          end
          for (int j = 0; j < i; j++) begin
            if (rd_q[j].id == rd_q[i].id) older_same_id = 1'b1;
          end
          if (!older_same_id) candidates.push_back(i);
          if (!reorder) break;
        end
      end
      if (candidates.size() != 0) begin
        addr_t beat_addr;
        addr_t key;
        pick = candidates[$urandom_range(candidates.size()-1)];
        beat_addr = rd_q[pick].addr + rd_q[pick].sent * BeatBytes;
        key = beat_addr >> BeatShift;
        if (!mem.exists(key)) unwritten_reads++;
        if (read_count.exists(key)) read_count[key]++;
        else read_count[key] = 1;
        shown = rd_q[pick].serial;
        rsp_now.r_valid = 1'b1;
        rsp_now.r.id = rd_q[pick].id;
        rsp_now.r.data = read_word(beat_addr);
        rsp_now.r.resp = rd_q[pick].resp;
        rsp_now.r.last = (rd_q[pick].sent + 1 == rd_q[pick].beats);
      end
    end
    if (!rsp_now.r_valid) rsp_now.r = '0;

    rsp_now.ar_ready = rd_q.size() < accept_limit && !chance(bp_ar_pct);
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      for (int id = 0; id < IdCount; id++) id_busy[id] = 1'b0;
      rsp_now = '0;
      prev_valid = 1'b0;
    end else begin
      cycle++;
      step(rd_req_i);
      req_prev   = rd_req_i;
      prev_valid = 1'b1;
    end
    rsp_q <= rsp_now;
  end

  // Manager outputs during reset, checked from the second edge of each reset as in the LPDDR
  // model, because a start state taken at random is cleared only by the first edge
  bit reset_seen = 1'b0;
  always @(posedge clk_i) reset_seen <= !rst_ni;

  always @(posedge clk_i) begin
    if (!rst_ni && reset_seen && (rd_req_i.ar_valid === 1'b1 || rd_req_i.r_ready === 1'b1)) begin
      protocol_error("valid or ready high during reset");
    end
  end

  function automatic void report();
    $display(
        "%s: %0d bursts (%0d beats), %0d errors injected, %0d reads of unwritten words, %0d protocol errors",
        Name, bursts, beats_sent, errors_injected, unwritten_reads, protocol_errors);
  endfunction

endmodule
