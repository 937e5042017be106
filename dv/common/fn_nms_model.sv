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
  import fn_mem_pkg::*;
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
  localparam logic [2:0] BeatSize = 3'(BeatShift);
  localparam logic [3:0] ExpectedCache = 4'b0011;

  typedef logic [NmDataW-1:0] word_t;

  // Knobs
  int unsigned latency_min = MinLatency;
  int unsigned latency_max = MaxLatency;
  int unsigned bp_ar_pct = BackpressurePct;
  int unsigned bp_r_pct = BackpressurePct;
  int unsigned accept_limit = AcceptLimit;
  bit trace = 1'b0;

  fn_mem_rules rules = new();
  fn_rd_queue queue = new(BeatBytes, rules);

  word_t mem[addr_t];
  int unsigned read_count[addr_t];

  longint unsigned cycle = 0;
  nm_rd_rsp_t rsp_now;
  nm_rd_rsp_t rsp_q;
  nm_rd_req_t req_prev;
  bit ar_waiting;
  bit prev_valid = 1'b0;

  longint unsigned bursts = 0;
  longint unsigned beats_sent = 0;
  longint unsigned unwritten_reads = 0;
  longint unsigned errors_injected = 0;
  int unsigned protocol_errors = 0;

  assign rd_rsp_o = rsp_q;

  // Plusarg overrides
  initial begin
    int unsigned value;
    if ($value$plusargs("nms_latency_min=%d", value)) latency_min = value;
    if ($value$plusargs("nms_latency_max=%d", value)) latency_max = value;
    if ($value$plusargs("nms_bp=%d", value)) set_backpressure(value);
    if ($test$plusargs("nms_in_order")) queue.reorder = 1'b0;
    if ($test$plusargs("nms_no_interleave")) queue.interleave = 1'b0;
    if ($test$plusargs("nms_trace")) trace = 1'b1;
    rsp_now = '0;
    rsp_q   = '0;
  end

  // Run-time knobs

  // Latency of each burst, drawn evenly from [minimum, maximum]
  task automatic set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = maximum;
  endtask

  task automatic set_backpressure(int unsigned percent);
    bp_ar_pct = percent;
    bp_r_pct  = percent;
  endtask

  // Bursts touching [lo, hi) answer resp, count times (0 for ever)
  task automatic add_error_range(addr_t lo, addr_t hi, resp_e resp, int count);
    rules.add_error_range(lo, hi, resp, 1'b1, 1'b0, count);
  endtask

  task automatic clear_error_ranges();
    rules.clear_error_ranges();
  endtask

  // After skip more bursts, the next count bursts accepted answer resp
  task automatic fail_next_bursts(resp_e resp, int unsigned count = 1, int unsigned skip = 0);
    rules.fail_next_reads(resp, count, skip);
  endtask

  // Held bursts of [lo, hi) that have not started answer resp; returns how many
  function automatic int unsigned fail_held(addr_t lo, addr_t hi, resp_e resp);
    return queue.fail_held(lo, hi, resp);
  endfunction

  // Bursts touching [lo, hi) get no read data until the range is released
  task automatic add_hold_range(addr_t lo, addr_t hi);
    rules.add_hold_range(lo, hi, 1'b1, 1'b0);
  endtask

  task automatic release_hold_range(addr_t lo, addr_t hi);
    rules.release_hold_range(lo, hi);
  endtask

  // The next count bursts accepted get no read data until release_held
  task automatic hold_next_bursts(int unsigned count);
    queue.hold_next(count);
  endtask

  task automatic release_held();
    queue.release_held();
  endtask

  function automatic int unsigned outstanding();
    return queue.size();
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
    int pick;

    if (prev_valid && ar_waiting) begin
      if (!req.ar_valid) protocol_error("ar_valid dropped before ready");
      else if (req.ar !== req_prev.ar) protocol_error("AR changed while waiting");
    end
    if ($isunknown(req.ar_valid) || $isunknown(req.r_ready)) begin
      protocol_error("unknown valid or ready");
    end

    // R handshake
    if (rsp_now.r_valid && req.r_ready) begin
      queue.taken();
      beats_sent++;
      rsp_now.r_valid = 1'b0;
    end

    // AR handshake
    ar_waiting = req.ar_valid && !rsp_now.ar_ready;
    if (req.ar_valid && rsp_now.ar_ready) begin
      rd_burst_t burst;
      check_ar(req.ar);
      if (queue.busy(mem_id_t'(req.ar.id))) begin
        protocol_error($sformatf("ID 0x%0h already outstanding", req.ar.id));
      end
      if (queue.size() >= MaxOutstanding) begin
        protocol_error($sformatf("more than %0d bursts outstanding", MaxOutstanding));
      end
      burst = queue.accept(
          mem_id_t'(req.ar.id),
          req.ar.addr,
          int'(req.ar.len) + 1,
          cycle + $urandom_range(
              latency_max, latency_min)
      );
      bursts++;
      errors_injected = rules.errors_injected;
      if (trace) begin
        $display("%t %s: AR id 0x%0h addr 0x%010h len %0d ready at %0d resp %s%s", $time, Name,
                 req.ar.id, req.ar.addr, req.ar.len, burst.ready_at, burst.resp.name(),
                 burst.held ? ", held" : "");
      end
    end

    // Next R beat
    if (!rsp_now.r_valid && !chance(bp_r_pct)) begin
      pick = queue.pick(cycle);
      if (pick >= 0) begin
        addr_t beat_addr = queue.show(pick);
        addr_t key = beat_addr >> BeatShift;
        if (!mem.exists(key)) unwritten_reads++;
        if (read_count.exists(key)) read_count[key]++;
        else read_count[key] = 1;
        rsp_now.r_valid = 1'b1;
        rsp_now.r.id = NmIdW'(queue.bursts[pick].id);
        rsp_now.r.data = read_word(beat_addr);
        rsp_now.r.resp = queue.bursts[pick].resp;
        rsp_now.r.last = queue.last_beat(pick);
      end
    end
    if (!rsp_now.r_valid) rsp_now.r = '0;

    rsp_now.ar_ready = queue.size() < accept_limit && !chance(bp_ar_pct);
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.clear();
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
