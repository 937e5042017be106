// Scratchpad testbench: random traffic on all 21 lanes against a model of the words
`timescale 1ns / 1ps

module tb_fn_spad;
  import fn_pkg::*;

  localparam longint WatchdogCycles = 400000;
  localparam int MaxReports = 30;
  localparam int MaxHeadWait = 200;
  localparam int NumBanks = TbBanks + 2 * WbBanksPerHalf + 2 * KvbBanksPerHalf;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;

  always #1.3 clk = ~clk;
  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReports) $error("[%0d] %s", cycle, message);
  endfunction

  // Lanes
  localparam logic [NumSpadLanes-1:0] WriteLanes =
      (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1) |
      (NumSpadLanes'(1) << LaneDraftWrite0) | (NumSpadLanes'(1) << LaneDraftWrite1) |
      (NumSpadLanes'(1) << LaneTensorOut) | (NumSpadLanes'(1) << LaneVecWrite0) |
      (NumSpadLanes'(1) << LaneVecWrite1) | (NumSpadLanes'(1) << LaneRotWrite0) |
      (NumSpadLanes'(1) << LaneRotWrite1);
  localparam logic [NumSpadLanes-1:0] RingReadLanes =
      (NumSpadLanes'(1) << LaneTensorW0) | (NumSpadLanes'(1) << LaneTensorW1) |
      (NumSpadLanes'(1) << LaneTensorW2) | (NumSpadLanes'(1) << LaneTensorW3);
  localparam logic [NumSpadLanes-1:0] DmaLanes =
      (NumSpadLanes'(1) << LaneDmaWrite0) | (NumSpadLanes'(1) << LaneDmaWrite1);

  logic [NumSpadLanes-1:0] req_valid, req_ready, rsp_valid, wr_done;
  spad_req_t [NumSpadLanes-1:0] req;
  spad_rsp_t [NumSpadLanes-1:0] rsp;

  fn_spad u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .wr_done_o  (wr_done)
  );

  // Arbitration, checked on the request stages
  logic [NumSpadLanes-1:0][6:0] head_bank;

  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_head
    assign head_bank[lane] = u_dut.head_place[lane].bank;
  end

  fn_spad_arb_check u_arb_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .head_valid_i(u_dut.head_valid),
      .head_bank_i (head_bank),
      .granted_i   (u_dut.granted)
  );

  // Word model
  typedef struct {
    int lane;
    spad_addr_t addr;
    word_t data;
    longint taken;
  } write_t;

  typedef struct {
    spad_addr_t addr;
    longint taken;
    bit known;
    word_t committed;
  } read_t;

  word_t committed[spad_addr_t];
  write_t pending_writes[NumSpadLanes][$];
  write_t open_writes[spad_addr_t][$];
  word_t uncertain[spad_addr_t][$];
  read_t pending_reads[NumSpadLanes][$];
  int unsigned taken_count[NumSpadLanes];
  int unsigned answered[NumSpadLanes];
  int unsigned reported[NumSpadLanes];
  int unsigned waited[NumSpadLanes];
  int unsigned read_checks = 0, new_word_reads = 0, fresh_reads = 0;

  // Traffic: each lane offers into a window of its regions, at its own rate
  int unsigned offer_pct = 50;
  int unsigned window = 96;
  bit [NumSpadLanes-1:0] enabled = '1;
  bit stream_mode = 1'b0;
  spad_addr_t stream_next[NumSpadLanes];

  function automatic spad_addr_t random_addr(int lane);
    int unsigned offset = $urandom_range(0, window - 1);
    if (RingReadLanes[lane]) begin
      return $urandom_range(0, 1) ? SpadWbBase + spad_addr_t'(offset) :
          SpadKvbBase + spad_addr_t'(offset);
    end
    if (DmaLanes[lane] && $urandom_range(0, 2) == 0) return SpadWbBase + spad_addr_t'(offset);
    return spad_addr_t'(offset);
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < WordW / 32; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
    end else begin
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        // A request offered stays unchanged until taken
        if (!req_valid[lane] || req_ready[lane]) begin
          if (enabled[lane] && $urandom_range(99) < offer_pct) begin
            spad_req_t next;
            next.write = WriteLanes[lane];
            next.addr  = stream_mode ? stream_next[lane] : random_addr(lane);
            next.wdata = WriteLanes[lane] ? random_word() : '0;
            stream_next[lane] <= stream_mode ? stream_next[lane] + 1'b1 : stream_next[lane];
            req[lane] <= next;
            req_valid[lane] <= 1'b1;
          end else begin
            req_valid[lane] <= 1'b0;
            req[lane] <= 'x;
          end
        end
      end
    end
  end

  // Checks at every clock edge, on the values of the cycle that ends
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pending_writes[lane]) pending_writes[lane].delete();
      foreach (pending_reads[lane]) pending_reads[lane].delete();
      foreach (open_writes[addr]) begin
        for (int i = 0; i < open_writes[addr].size(); i++) begin
          uncertain[addr].push_back(open_writes[addr][i].data);
        end
      end
      open_writes.delete();
      if (req_ready !== '0 || rsp_valid !== '0 || wr_done !== '0) begin
        fail("ready, answer or report high in reset");
      end
    end else begin
      // Answers of reads
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (rsp_valid[lane]) begin
          read_t read;
          if (WriteLanes[lane]) begin
            fail($sformatf("write lane %0d answers a read", lane));
          end else if (pending_reads[lane].size() == 0) begin
            fail($sformatf("lane %0d answers a read it was not asked", lane));
          end else begin
            bit allowed;
            read = pending_reads[lane].pop_front();
            if (cycle < read.taken + 3) begin
              fail($sformatf(
                   "lane %0d answered %0d cycles after taking the read", lane, cycle - read.taken));
            end
            // A word never written before the read was taken holds whatever the RAM held
            allowed = !read.known || read.committed === rsp[lane].rdata;
            if (allowed) begin
              if (read.known) fresh_reads++;
            end else begin
              // A write reported after the read was taken may have been made before its grant
              if (committed[read.addr] === rsp[lane].rdata) begin
                allowed = 1'b1;
                new_word_reads++;
              end
              if (open_writes.exists(read.addr)) begin
                for (int i = 0; i < open_writes[read.addr].size(); i++) begin
                  if (open_writes[read.addr][i].data === rsp[lane].rdata) allowed = 1'b1;
                end
              end
              if (uncertain.exists(read.addr)) begin
                for (int i = 0; i < uncertain[read.addr].size(); i++) begin
                  if (uncertain[read.addr][i] === rsp[lane].rdata) allowed = 1'b1;
                end
              end
            end
            if (!allowed) begin
              fail($sformatf(
                   "lane %0d read of word %h taken in cycle %0d gave %h, committed then %h",
                   lane,
                   read.addr,
                   read.taken,
                   rsp[lane].rdata,
                   read.committed
                   ));
            end
            read_checks++;
            answered[lane]++;
          end
        end
      end

      // Reports of writes made in the cycle before: the word is committed now
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (wr_done[lane]) begin
          write_t write;
          if (!WriteLanes[lane]) begin
            fail($sformatf("read lane %0d reports a write", lane));
          end else if (pending_writes[lane].size() == 0) begin
            fail($sformatf("lane %0d reports a write it has not made", lane));
          end else begin
            write = pending_writes[lane].pop_front();
            if (cycle < write.taken + 2) begin
              fail($sformatf(
                   "lane %0d reported a write %0d cycles after taking it", lane, cycle - write.taken
                   ));
            end
            committed[write.addr] = write.data;
            uncertain.delete(write.addr);
            for (int i = 0; i < open_writes[write.addr].size(); i++) begin
              if (open_writes[write.addr][i].lane == lane &&
                  open_writes[write.addr][i].taken == write.taken) begin
                open_writes[write.addr].delete(i);
                break;
              end
            end
            reported[lane]++;
          end
        end
      end

      // Requests taken in the cycle that ends
      for (int lane = 0; lane < NumSpadLanes; lane++) begin
        if (req_valid[lane] && req_ready[lane]) begin
          taken_count[lane]++;
          if (WriteLanes[lane]) begin
            automatic
            write_t
            write = '{lane: lane, addr: req[lane].addr, data: req[lane].wdata, taken: cycle};
            pending_writes[lane].push_back(write);
            open_writes[req[lane].addr].push_back(write);
            if (pending_writes[lane].size() > 3) begin
              fail($sformatf(
                   "lane %0d has %0d writes taken and not reported",
                   lane,
                   pending_writes[lane].size()
                   ));
            end
          end else begin
            pending_reads[lane].push_back(
                '{addr: req[lane].addr, taken: cycle, known: committed.exists(req[lane].addr),
                committed: committed.exists(req[lane].addr) ? committed[req[lane].addr] : 'x});
          end
        end
        // A request waits a bounded time
        if (req_valid[lane] && !req_ready[lane]) waited[lane]++;
        else waited[lane] = 0;
        if (waited[lane] == MaxHeadWait)
          fail($sformatf("lane %0d waits %0d cycles", lane, MaxHeadWait));
      end
      checks++;
    end
  end

  // Ready comes from flops: a change of valid in the middle of a cycle never moves it. The main
  // block can assert reset at this same negedge after the check has started, and the reset
  // clears ready, so the result only counts while reset stays high.
  always @(negedge clk) begin
    if (rst_n && !stream_mode) begin
      automatic logic [NumSpadLanes-1:0] ready_seen = req_ready;
      automatic logic [NumSpadLanes-1:0] saved = req_valid;
      req_valid = ~saved;
      #0.1;
      if (rst_n && req_ready !== ready_seen) fail("req_ready_o moved with req_valid_i");
      req_valid = saved;
      #0.1;
    end
  end

  // Phases
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    enabled = '0;
    run(200);
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      if (pending_writes[lane].size() != 0 || pending_reads[lane].size() != 0) begin
        fail($sformatf(
             "lane %0d still has %0d writes and %0d reads open after the drain",
             lane,
             pending_writes[lane].size(),
             pending_reads[lane].size()
             ));
      end
    end
    enabled = '1;
  endtask

  initial begin
    int unsigned taken_before;
    req_valid = '0;
    req = '0;
    #0.5 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // Nothing is taken in the first cycle after reset, before the out-of-reset flag is set
    #0.1;
    if (req_ready !== '0) fail("a lane is ready in the first cycle after reset");
    @(posedge clk);
    #0.1;
    if (req_ready !== '1) fail("a lane is not ready in the second cycle after reset");

    // Random traffic into small windows, light and heavy
    offer_pct = 25;
    run(20000);
    offer_pct = 60;
    run(20000);
    window = 24;
    offer_pct = 90;
    run(20000);
    drain();

    // One lane alone moves one request a cycle
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      enabled = '0;
      enabled[lane] = 1'b1;
      run(10);
      stream_mode = 1'b1;
      offer_pct = 100;
      stream_next[lane] = RingReadLanes[lane] ? SpadWbBase : '0;
      taken_before = taken_count[lane];
      run(200);
      stream_mode = 1'b0;
      if (taken_count[lane] - taken_before < 198) begin
        fail(
            $sformatf(
            "lane %0d alone took %0d requests in 200 cycles", lane, taken_count[lane] - taken_before
            ));
      end
      enabled = '0;
      run(20);
    end
    enabled = '1;

    // All lanes on one bank
    window = 1;
    offer_pct = 100;
    run(5000);
    drain();

    // Reset in mid-traffic, then traffic again
    window = 64;
    offer_pct = 70;
    run(3000);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    offer_pct = 50;
    run(10000);
    drain();

    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      if (taken_count[lane] == 0) fail($sformatf("lane %0d never took a request", lane));
    end
    errors += u_arb_check.errors;
    $display("%0d reads checked, %0d of a committed word, %0d of a word written after taken",
             read_checks, fresh_reads, new_word_reads);
    $display("%0d contended bank grants checked", u_arb_check.checks);
    if (u_arb_check.checks == 0) fail("no contended bank grant");
    if (fresh_reads == 0 || new_word_reads == 0) fail("the reads never met a write in flight");
    if (errors == 0) $display("PASS tb_fn_spad");
    else $display("FAIL tb_fn_spad: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_fn_spad: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
