// DMA and scratchpad testbench against the LPDDR model, with expected values from the move rules
`timescale 1ns / 1ps

module tb_fn_dma;
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;

  localparam longint WatchdogCycles = 600000;
  localparam int MaxReports = 30;
  localparam int NumRings = 3;
  localparam int RingWb = 0;
  localparam int ConsumerDepth = 4;
  localparam int StreamWords = 65536;
  localparam real MinBytesPerCycle = 57.0;
  localparam ext_addr_t StreamBase = 40'h01_0000_0000;
  localparam ext_addr_t LoadBase = 40'h00_2000_0000;
  localparam ext_addr_t StoreBase = 40'h00_3000_0000;
  localparam ext_addr_t KvBase = 40'h00_4000_0000;
  localparam ext_addr_t ProgBase = 40'h00_5000_0000;
  localparam ext_addr_t HistBase = 40'h00_6000_0000;
  localparam ext_addr_t ErrorBase = 40'h00_7000_0000;
  localparam spad_addr_t ScratchBase = 16'h7800;
  localparam int KvTileSlots = 128;
  localparam int RefreshPeriod = 1498;
  localparam int RefreshCycles = 30;
  localparam int StalledStreamWords = 131072;
  localparam int StallHoldCycles = 20000;
  localparam int OtherContextCycles = 40000;
  localparam int QueueDrainCycles = 16;

  typedef struct {
    word_t data;
    logic [WordBytes-1:0] mask;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.5 rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;

  always #1.3 clk = ~clk;
  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReports) $error("%s", message);
  endfunction

  // Design under test
  lp_rd_req_t lpr0_req, lpr1_req;
  lp_rd_rsp_t lpr0_rsp, lpr1_rsp;
  lp_wr_req_t lpw_req;
  lp_wr_rsp_t lpw_rsp;
  ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  step_t [NumCtx-1:0] step;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] abort, wr_busy, rd_busy;
  logic [NumCtx-1:0] ld_valid, ld_ready, ld_cpl_valid, st_valid, st_ready, st_cpl_valid;
  cmd_t [NumCtx-1:0] ld_cmd, st_cmd;
  cpl_t [NumCtx-1:0] ld_cpl, st_cpl;
  logic prog_valid, prog_ready, prog_data_valid;
  prog_rd_req_t prog_req;
  prog_data_t   prog_data;
  logic hist_valid, hist_ready, hist_rsp_valid;
  hist_req_t hist_req;
  hist_rsp_t hist_rsp;
  ring_ptr_t wb_landed, wb_release;
  ring_ptr_t [NumCtx-1:0] kvb_landed, kvb_release;
  logic [NumCtx-1:0] ring_reset;
  logic fault_valid;
  logic [NumCtx-1:0][1:0] stale_errors_out;
  fault_t fault;

  logic [NumSpadLanes-1:0] lane_valid, lane_ready, rsp_valid, wr_done;
  spad_req_t [NumSpadLanes-1:0] lane_req;
  spad_rsp_t [NumSpadLanes-1:0] rsp;
  logic tb_valid[NumSpadLanes];
  spad_req_t tb_req[NumSpadLanes];

  // A blocked DMA write lane neither asks for nor takes a bank, so its words wait in the DMA
  logic [1:0] dma_wr_valid;
  logic [1:0] lane_block = '0;

  assign lane_valid[1:0] = dma_wr_valid & ~lane_block;

  fn_dma u_dma (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .m_axi_lpr0_req_o   (lpr0_req),
      .m_axi_lpr0_rsp_i   (lpr0_rsp),
      .m_axi_lpr1_req_o   (lpr1_req),
      .m_axi_lpr1_rsp_i   (lpr1_rsp),
      .m_axi_lpw_req_o    (lpw_req),
      .m_axi_lpw_rsp_i    (lpw_rsp),
      .ctx_cfg_i          (ctx_cfg),
      .step_i             (step),
      .epoch_i            (epoch),
      .abort_i            (abort),
      .wr_busy_o          (wr_busy),
      .rd_busy_o          (rd_busy),
      .ld_cmd_valid_i     (ld_valid),
      .ld_cmd_ready_o     (ld_ready),
      .ld_cmd_i           (ld_cmd),
      .ld_cpl_valid_o     (ld_cpl_valid),
      .ld_cpl_o           (ld_cpl),
      .st_cmd_valid_i     (st_valid),
      .st_cmd_ready_o     (st_ready),
      .st_cmd_i           (st_cmd),
      .st_cpl_valid_o     (st_cpl_valid),
      .st_cpl_o           (st_cpl),
      .prog_rd_valid_i    (prog_valid),
      .prog_rd_ready_o    (prog_ready),
      .prog_rd_i          (prog_req),
      .prog_data_valid_o  (prog_data_valid),
      .prog_data_o        (prog_data),
      .hist_req_valid_i   (hist_valid),
      .hist_req_ready_o   (hist_ready),
      .hist_req_i         (hist_req),
      .hist_rsp_valid_o   (hist_rsp_valid),
      .hist_rsp_o         (hist_rsp),
      .wb_landed_o        (wb_landed),
      .wb_release_i       (wb_release),
      .kvb_landed_o       (kvb_landed),
      .kvb_release_i      (kvb_release),
      .ring_reset_i       (ring_reset),
      .spad_wr_valid_o    (dma_wr_valid),
      .spad_wr_ready_i    (lane_ready[1:0] & ~lane_block),
      .spad_wr_done_i     (wr_done[1:0]),
      .spad_wr_o          (lane_req[1:0]),
      .spad_rd_valid_o    (lane_valid[LaneDmaRead]),
      .spad_rd_ready_i    (lane_ready[LaneDmaRead]),
      .spad_rd_o          (lane_req[LaneDmaRead]),
      .spad_rd_rsp_valid_i(rsp_valid[LaneDmaRead]),
      .spad_rd_rsp_i      (rsp[LaneDmaRead]),
      .fault_valid_o      (fault_valid),
      .fault_o            (fault),
      .stale_errors_o     (stale_errors_out)
  );

  for (genvar lane = LaneDraftWrite0; lane < NumSpadLanes; lane++) begin : g_tb_lane
    assign lane_valid[lane] = tb_valid[lane];
    assign lane_req[lane]   = tb_req[lane];
  end

  fn_spad u_spad (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(lane_valid),
      .req_ready_o(lane_ready),
      .req_i      (lane_req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .wr_done_o  (wr_done)
  );

  fn_lpddr_model #(
      .RefreshPeriod(RefreshPeriod),
      .RefreshCycles(RefreshCycles),
      .Name         ("lpddr")
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd0_req_i(lpr0_req),
      .rd0_rsp_o(lpr0_rsp),
      .rd1_req_i(lpr1_req),
      .rd1_rsp_o(lpr1_rsp),
      .wr_req_i (lpw_req),
      .wr_rsp_o (lpw_rsp)
  );

  // Completions, faults and stale errors
  int ld_done[NumCtx], st_done[NumCtx], stale_errors[NumCtx] = '{default: 0};
  int aw_count[NumCtx];

  always @(posedge clk) begin
    if (rst_n && lpw_req.aw_valid && lpw_rsp.aw_ready) aw_count[lpw_req.aw.id.ctx]++;
  end
  fault_t faults[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (ld_cpl_valid[c]) begin
          if (ld_cpl[c].ctx != 1'(c) || ld_cpl[c].epoch != epoch[c]) begin
            fail($sformatf(
                 "ctx %0d: LD completion of epoch %0d in epoch %0d", c, ld_cpl[c].epoch, epoch[c]));
          end
          ld_done[c]++;
        end
        if (st_cpl_valid[c]) begin
          if (st_cpl[c].ctx != 1'(c) || st_cpl[c].epoch != epoch[c]) begin
            fail($sformatf(
                 "ctx %0d: ST completion of epoch %0d in epoch %0d", c, st_cpl[c].epoch, epoch[c]));
          end
          st_done[c]++;
        end
      end
      if (fault_valid) faults.push_back(fault);
      for (int c = 0; c < NumCtx; c++) stale_errors[c] += int'(stale_errors_out[c]);
    end
  end

  // Nothing is offered or taken in reset
  always @(posedge clk) begin
    if (!rst_n && (ld_ready !== '0 || st_ready !== '0 || prog_ready !== 1'b0 ||
                   hist_ready !== 1'b0 || lane_valid[2:0] !== '0 || lane_ready !== '0 ||
                   rsp_valid !== '0 || prog_data_valid !== 1'b0 || hist_rsp_valid !== 1'b0 ||
                   ld_cpl_valid !== '0 || st_cpl_valid !== '0 || fault_valid !== 1'b0)) begin
      fail("valid or ready output high in reset");
    end
  end

  // The read managers take turns, so after both were idle the first two bursts use both. A burst
  // sits in its manager's skid until taken, so a burst seen on the other manager before the first
  // manager's second handshake counts as a turn.
  localparam int ManagerIdleCycles = 4;
  int rd_outstanding  [2];
  int rd_idle_cycles;
  int turn_port;
  int turn_taken;
  int turn_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding = '{0, 0};
      rd_idle_cycles = 0;
      turn_port = -2;
    end else begin
      logic [1:0] ar_seen, ar_taken, r_last;
      ar_seen = {lpr1_req.ar_valid, lpr0_req.ar_valid};
      ar_taken = ar_seen & {lpr1_rsp.ar_ready, lpr0_rsp.ar_ready};
      r_last = {
        lpr1_rsp.r_valid && lpr1_req.r_ready && lpr1_rsp.r.last,
        lpr0_rsp.r_valid && lpr0_req.r_ready && lpr0_rsp.r.last
      };

      if (turn_port == -1 && ar_seen != '0) begin
        if (ar_seen == 2'b11) begin
          turn_checks++;
          turn_port = -2;
        end else begin
          turn_port  = ar_seen[1] ? 1 : 0;
          turn_taken = 0;
        end
      end
      if (turn_port >= 0) begin
        if (ar_seen[1-turn_port]) begin
          turn_checks++;
          turn_port = -2;
        end else if (ar_taken[turn_port]) begin
          turn_taken++;
          if (turn_taken == 2) begin
            fail($sformatf("read manager %0d took two bursts in a row, the other idle", turn_port));
            turn_port = -2;
          end
        end
      end

      for (int port = 0; port < 2; port++) begin
        rd_outstanding[port] += int'(ar_taken[port]) - int'(r_last[port]);
      end
      if (ar_seen == '0 && rd_outstanding[0] == 0 && rd_outstanding[1] == 0) rd_idle_cycles++;
      else rd_idle_cycles = 0;
      if (turn_port == -2 && rd_idle_cycles >= ManagerIdleCycles) turn_port = -1;
    end
  end

  // Bank arbitration: the DMA write lanes first in the WB and KVB, round robin among the rest,
  // checked on the heads of the scratchpad's request stages
  logic [NumSpadLanes-1:0][6:0] head_bank;

  for (genvar lane = 0; lane < NumSpadLanes; lane++) begin : g_head
    assign head_bank[lane] = u_spad.head_place[lane].bank;
  end

  fn_spad_arb_check u_arb_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .head_valid_i(u_spad.head_valid),
      .head_bank_i (head_bank),
      .granted_i   (u_spad.granted)
  );

  // Ring consumers: read behind the landed watermark, check, release whole halves
  expect_t ring_expect[NumRings][longint];
  longint ring_pushed[NumRings], ring_next[NumRings], ring_checked[NumRings];
  bit ring_done_at[NumRings] [longint];
  bit ring_enable [NumRings];
  function automatic longint ring_size(int ring);
    return ring == RingWb ? WbWords : KvbCtxWords;
  endfunction

  function automatic spad_addr_t ring_addr(int ring, longint ptr);
    spad_addr_t base = ring == RingWb ? SpadWbBase : SpadKvbBase + spad_addr_t'((ring - 1) * KvbCtxWords);
    return base + spad_addr_t'(ptr % ring_size(ring));
  endfunction

  function automatic longint ring_landed(int ring);
    return ring == RingWb ? longint'(wb_landed) : longint'(kvb_landed[ring-1]);
  endfunction

  function automatic bit word_matches(word_t seen, expect_t expected);
    for (int b = 0; b < WordBytes; b++) begin
      if (expected.mask[b] && seen[8*b+:8] !== expected.data[8*b+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The four tensor weight lanes, the only lanes besides the DMA's that reach the rings, serve
  // all three rings: each lane takes its next word from the rings in turn
  typedef struct {
    int ring;
    longint ptr;
  } consumer_read_t;
  localparam int ConsumerLanes[4] = '{LaneTensorW0, LaneTensorW1, LaneTensorW2, LaneTensorW3};
  consumer_read_t consumer_next[NumSpadLanes];
  consumer_read_t consumer_queue[NumSpadLanes][$];
  int consumer_turn = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ConsumerLanes[i]) begin
        consumer_queue[ConsumerLanes[i]].delete();
        tb_valid[ConsumerLanes[i]] <= 1'b0;
      end
    end else begin
      foreach (ConsumerLanes[i]) begin
        automatic int lane = ConsumerLanes[i];
        if (rsp_valid[lane]) begin
          automatic consumer_read_t read = consumer_queue[lane].pop_front();
          automatic int ring = read.ring;
          automatic longint ptr = read.ptr;
          if (!ring_expect[ring].exists(ptr)) begin
            fail($sformatf("ring %0d: word %0d read with nothing expected", ring, ptr));
          end else if (!word_matches(rsp[lane].rdata, ring_expect[ring][ptr])) begin
            fail($sformatf(
                 "ring %0d word %0d: %h, expected %h",
                 ring,
                 ptr,
                 rsp[lane].rdata,
                 ring_expect[ring][ptr].data
                 ));
          end
          ring_expect[ring].delete(ptr);
          checks++;
          ring_done_at[ring][ptr] = 1'b1;
          while (ring_done_at[ring].exists(
              ring_checked[ring]
          )) begin
            ring_done_at[ring].delete(ring_checked[ring]);
            ring_checked[ring]++;
          end
        end
        if (tb_valid[lane] && lane_ready[lane]) begin
          consumer_queue[lane].push_back(consumer_next[lane]);
          tb_valid[lane] <= 1'b0;
        end
        if ((!tb_valid[lane] || lane_ready[lane]) &&
            consumer_queue[lane].size() + 1 < ConsumerDepth) begin
          for (int step = 0; step < NumRings; step++) begin
            automatic int ring = (consumer_turn + step) % NumRings;
            if (ring_enable[ring] && ring_next[ring] < ring_landed(
                    ring
                ) && ring_next[ring] < ring_pushed[ring]) begin
              consumer_next[lane] = '{ring: ring, ptr: ring_next[ring]};
              ring_next[ring]++;
              tb_valid[lane] <= 1'b1;
              tb_req[lane] <= '{
                  write: 1'b0,
                  addr: ring_addr(ring, consumer_next[lane].ptr),
                  wdata: '0
              };
              consumer_turn = (ring + 1) % NumRings;
              break;
            end
          end
        end
      end
      wb_release <= ring_ptr_t'((ring_checked[RingWb] / (WbWords / 2)) * (WbWords / 2));
      for (int c = 0; c < NumCtx; c++) begin
        kvb_release[c] <= ring_ptr_t'((ring_checked[c+1] / (KvbCtxWords / 2)) * (KvbCtxWords / 2));
      end
    end
  end

  // Step start of a context: its rings restart at zero once drained
  task automatic ring_restart(int c);
    int rings[$];
    rings = c == 0 ? '{RingWb, 1} : '{2};
    foreach (rings[i]) wait (ring_checked[rings[i]] == ring_pushed[rings[i]]);
    @(negedge clk);
    ring_reset[c] = 1'b1;
    foreach (rings[i]) ring_enable[rings[i]] = 1'b0;
    @(negedge clk);
    ring_reset[c] = 1'b0;
    foreach (rings[i]) begin
      ring_pushed[rings[i]] = 0;
      ring_next[rings[i]] = 0;
      ring_checked[rings[i]] = 0;
      ring_expect[rings[i]].delete();
      ring_done_at[rings[i]].delete();
      ring_enable[rings[i]] = 1'b1;
    end
  endtask

  function automatic void ring_push(int ring, word_t data, logic [WordBytes-1:0] mask = '1);
    ring_expect[ring][ring_pushed[ring]] = '{data: data, mask: mask};
    ring_pushed[ring]++;
  endfunction

  // A landed watermark never covers a word that the scratchpad has taken from a DMA write lane and
  // not yet reported written
  int unsigned unwritten_words[spad_addr_t];
  spad_addr_t dma_unwritten[2][$];
  longint landed_seen[NumRings];
  longint landed_covered = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      unwritten_words.delete();
      foreach (dma_unwritten[lane]) dma_unwritten[lane].delete();
      foreach (landed_seen[ring]) landed_seen[ring] = 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (wr_done[lane]) begin
          spad_addr_t addr;
          if (dma_unwritten[lane].size() == 0) begin
            fail($sformatf("DMA lane %0d reported a write it has not made", lane));
          end else begin
            addr = dma_unwritten[lane].pop_front();
            if (--unwritten_words[addr] == 0) unwritten_words.delete(addr);
          end
        end
      end
      for (int ring = 0; ring < NumRings; ring++) begin
        longint landed;
        landed = ring_landed(ring);
        if (landed < landed_seen[ring]) landed_seen[ring] = 0;
        for (longint ptr = landed_seen[ring]; ptr < landed; ptr++) begin
          if (unwritten_words.exists(ring_addr(ring, ptr))) begin
            fail($sformatf("ring %0d landed word %0d before the scratchpad wrote it", ring, ptr));
          end
        end
        if (landed > landed_seen[ring]) landed_covered += landed - landed_seen[ring];
        landed_seen[ring] = landed;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_valid[lane] && lane_ready[lane]) begin
          dma_unwritten[lane].push_back(lane_req[lane].addr);
          unwritten_words[lane_req[lane].addr]++;
        end
      end
    end
  end

  // No ring lands more than its size past its release pointer
  function automatic longint ring_release(int ring);
    return ring == RingWb ? longint'(wb_release) : longint'(kvb_release[ring-1]);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NumRings; ring++) begin
        if (ring_landed(ring) > ring_release(ring) + ring_size(ring)) begin
          fail(
              $sformatf(
              "ring %0d landed %0d with release at %0d", ring, ring_landed(ring), ring_release(ring)
              ));
        end
      end
    end
  end

  // Scratchpad access through a lane of the testbench
  semaphore check_lane = new(1);
  semaphore write_lane = new(1);

  task automatic spad_read(spad_addr_t addr, output word_t data);
    check_lane.get();
    @(negedge clk);
    tb_valid[LaneVecRead0] = 1'b1;
    tb_req[LaneVecRead0]   = '{write: 1'b0, addr: addr, wdata: '0};
    do @(posedge clk); while (!lane_ready[LaneVecRead0]);
    @(negedge clk);
    tb_valid[LaneVecRead0] = 1'b0;
    while (!rsp_valid[LaneVecRead0]) @(negedge clk);
    data = rsp[LaneVecRead0].rdata;
    check_lane.put();
  endtask

  // A write counts as done once the scratchpad reports it written, so a later read sees it
  task automatic spad_write(spad_addr_t addr, word_t data);
    write_lane.get();
    @(negedge clk);
    tb_valid[LaneVecWrite1] = 1'b1;
    tb_req[LaneVecWrite1]   = '{write: 1'b1, addr: addr, wdata: data};
    do @(posedge clk); while (!lane_ready[LaneVecWrite1]);
    @(negedge clk);
    tb_valid[LaneVecWrite1] = 1'b0;
    while (!wr_done[LaneVecWrite1]) @(negedge clk);
    write_lane.put();
  endtask

  task automatic check_spad(spad_addr_t addr, word_t expected, string what);
    word_t seen;
    spad_read(addr, seen);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: scratchpad word 0x%04h is %h, expected %h", what, addr, seen, expected));
    end
  endtask

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < WordW / 32; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  // Background traffic on other lanes: reads anywhere, writes to a scratch area of the TB
  bit noise = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_valid[LaneRotRead0]  <= 1'b0;
      tb_valid[LaneRotWrite0] <= 1'b0;
      tb_valid[LaneTensorAct] <= 1'b0;
    end else begin
      if (!tb_valid[LaneRotRead0] || lane_ready[LaneRotRead0]) begin
        tb_valid[LaneRotRead0] <= noise && $urandom_range(0, 3) == 0;
        tb_req[LaneRotRead0] <= '{
            write: 1'b0,
            addr: spad_addr_t'($urandom_range(0, TbWords - 1)),
            wdata: '0
        };
      end
      if (!tb_valid[LaneRotWrite0] || lane_ready[LaneRotWrite0]) begin
        tb_valid[LaneRotWrite0] <= noise && $urandom_range(0, 3) == 0;
        tb_req[LaneRotWrite0] <= '{
            write: 1'b1,
            addr: ScratchBase + spad_addr_t'($urandom_range(0, 2047)),
            wdata: random_word()
        };
      end
      if (!tb_valid[LaneTensorAct] || lane_ready[LaneTensorAct]) begin
        tb_valid[LaneTensorAct] <= noise && $urandom_range(0, 3) == 0;
        tb_req[LaneTensorAct] <= '{
            write: 1'b0,
            addr: spad_addr_t'($urandom_range(0, TbWords - 1)),
            wdata: '0
        };
      end
    end
  end

  // Command handshakes, with a random gap before each
  task automatic send_ld(int c, cmd_t cmd);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    ld_valid[c] = 1'b1;
    ld_cmd[c]   = cmd;
    do @(posedge clk); while (!ld_ready[c]);
    @(negedge clk);
    ld_valid[c] = 1'b0;
  endtask

  task automatic send_st(int c, cmd_t cmd);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    @(negedge clk);
    st_valid[c] = 1'b1;
    st_cmd[c]   = cmd;
    do @(posedge clk); while (!st_ready[c]);
    @(negedge clk);
    st_valid[c] = 1'b0;
  endtask

  function automatic cmd_t make_cmd(int c, opcode_e opcode, logic [OperandW-1:0] operands,
                                    ext_addr_t ext);
    cmd_t cmd = '0;
    cmd.ctx = 1'(c);
    cmd.epoch = epoch[c];
    cmd.opcode = opcode;
    cmd.operands = operands;
    cmd.ext_addr = ext;
    return cmd;
  endfunction

  function automatic cmd_t make_move(int c, opcode_e opcode, ext_addr_t ext, int tb, int row_words,
                                     int rows, int ext_stride, int tb_stride);
    move_ops_t ops = '0;
    ops.tb_addr = tb_addr_t'(tb);
    ops.row_words = 12'(row_words);
    ops.rows = 12'(rows);
    ops.ext_stride = 24'(ext_stride);
    ops.tb_stride = tb_addr_t'(tb_stride);
    return make_cmd(c, opcode, OperandW'(ops), ext);
  endfunction

  task automatic set_step(int c, int tokens, int position, int floor_pos, int cap_log2);
    step[c].tokens = 4'(tokens);
    step[c].position = pos_t'(position);
    step[c].floor = pos_t'(floor_pos);
    for (int i = 0; i < TokenLanes; i++) step[c].token_ids[i] = token_t'($urandom_range(0, 4095));
    step[c].region = chain_region(pos_t'(position));
    ctx_cfg[c].kv_cap_log2 = 4'(cap_log2);
  endtask

  // A tree region: base below P, and the lane offsets given lowest lane first
  task automatic set_region(int c, int base, int offsets[TokenLanes]);
    step[c].region.base = pos_t'(base);
    for (int i = 0; i < TokenLanes; i++) begin
      step[c].region.lane_offset[i] = LaneOffsetW'(offsets[i]);
      step[c].region.slot_offset[i] = LaneOffsetW'(offsets[i]);
    end
  endtask

  // Lowest lane position of the step
  function automatic longint lowest_position(int c);
    longint lowest = longint'(step[c].region.base) + longint'(step[c].region.lane_offset[0]);
    for (int i = 1; i < int'(step[c].tokens); i++) begin
      longint position = longint'(step[c].region.base) + longint'(step[c].region.lane_offset[i]);
      if (position < lowest) lowest = position;
    end
    return lowest;
  endfunction

  // LOAD2D and its check
  task automatic test_load2d(int c, ext_addr_t ext, int tb, int row_words, int rows, int ext_stride,
                             int tb_stride);
    int count_before = ld_done[c];
    send_ld(c, make_move(c, OpLoad2d, ext, tb, row_words, rows, ext_stride, tb_stride));
    wait (ld_done[c] == count_before + 1);
    for (int r = 0; r < rows; r++) begin
      for (int w = 0; w < row_words; w++) begin
        check_spad(spad_addr_t'((tb + r * tb_stride + w) % TbWords), u_mem.read_word(
                   ext + r * ext_stride + 32 * w), $sformatf("LOAD2D ctx %0d", c));
      end
    end
  endtask

  // GATHER by token id or by position
  task automatic test_gather(int c, ext_addr_t ext, int tb, int row_words, int tb_stride,
                             gather_index_e index, int pitch_log2);
    gather_ops_t ops = '0;
    int count_before = ld_done[c];
    ops.tb_addr = tb_addr_t'(tb);
    ops.row_words = 12'(row_words);
    ops.tb_stride = tb_addr_t'(tb_stride);
    ops.index = index;
    ops.pitch_log2 = 5'(pitch_log2);
    send_ld(c, make_cmd(c, OpGather, OperandW'(ops), ext));
    wait (ld_done[c] == count_before + 1);
    for (int i = 0; i < step[c].tokens; i++) begin
      longint idx = index == GatherByToken ? longint'(step[c].token_ids[i]) :
          longint'(step[c].region.base) + longint'(step[c].region.lane_offset[i]);
      for (int w = 0; w < row_words; w++) begin
        check_spad(spad_addr_t'(tb + i * tb_stride + w), u_mem.read_word(
                   ext + (idx << pitch_log2) + 32 * w), $sformatf("GATHER ctx %0d lane %0d", c, i));
      end
    end
  endtask

  // WLOAD into the WB ring, returning the cycles it took
  task automatic test_wload(ext_addr_t ext, int words, output longint cycles);
    weight_load_ops_t ops = '0;
    int count_before = ld_done[0];
    longint start;
    ops.words = 24'(words);
    for (int k = 0; k < words; k++) ring_push(RingWb, u_mem.read_word(ext + 32 * k));
    start = cycle;
    send_ld(0, make_cmd(0, OpWeightLoad, OperandW'(ops), ext));
    wait (ld_done[0] == count_before + 1);
    cycles = cycle - start;
    wait (ring_checked[RingWb] == ring_pushed[RingWb]);
  endtask

  // KV window of the step
  function automatic void kv_window(int c, output longint first, output longint last);
    longint cap = longint'(1) << ctx_cfg[c].kv_cap_log2;
    longint low = lowest_position(c) - (cap - KvSpareSlots) + 1;
    first = low < longint'(step[c].floor) ? longint'(step[c].floor) : low;
    last  = longint'(step[c].position) + step[c].tokens;
  endfunction

  task automatic test_kvload(int c, kv_kind_e kind, int head_dim, ext_addr_t ext);
    int count_before = ld_done[c];
    start_kvload(c, kind, head_dim, ext);
    wait (ld_done[c] == count_before + 1);
    wait (ring_checked[c+1] == ring_pushed[c+1]);
  endtask

  // Expected ring words of a KV window, then the command
  task automatic start_kvload(int c, kv_kind_e kind, int head_dim, ext_addr_t ext);
    kv_load_ops_t ops = '0;
    longint first, last, cap, tiles;
    int ring = c + 1;
    ops.kind = kind;
    ops.head_dim = 8'(head_dim);
    cap = longint'(1) << ctx_cfg[c].kv_cap_log2;
    kv_window(c, first, last);
    if (kind == KvValues) begin
      for (longint p = first; p < last; p++) begin
        for (int j = 0; j < head_dim / 32; j++) begin
          ring_push(ring, u_mem.read_word(ext + (p % cap) * head_dim + 32 * j));
        end
      end
    end else begin
      tiles = (last - first + KvTileSlots - 1) / KvTileSlots;
      for (longint t = 0; t < tiles; t++) begin
        for (int d = 0; d < head_dim; d++) begin
          for (int j = 0; j < 4; j++) begin
            word_t data = '0;
            logic [WordBytes-1:0] mask = '0;
            for (int b = 0; b < WordBytes; b++) begin
              longint p = first + KvTileSlots * t + 32 * j + b;
              if (p < last) begin
                data[8*b+:8] = u_mem.read_byte(ext + d * cap + (p % cap));
                mask[b] = 1'b1;
              end
            end
            ring_push(ring, data, mask);
          end
        end
      end
    end
    send_ld(c, make_cmd(c, OpKvLoad, OperandW'(ops), ext));
  endtask

  // Stores: TB source words, then the LPDDR image expected after the store
  task automatic fill_tb(int tb, int words, ref word_t image[int]);
    for (int w = 0; w < words; w++) begin
      word_t data = random_word();
      image[tb+w] = data;
      spad_write(spad_addr_t'(tb + w), data);
    end
  endtask

  task automatic check_memory(ref logic [7:0] expected[ext_addr_t], input string what);
    foreach (expected[addr]) begin
      checks++;
      if (u_mem.read_byte(addr) !== expected[addr]) begin
        fail($sformatf(
             "%s: LPDDR byte 0x%010h is %h, expected %h",
             what,
             addr,
             u_mem.read_byte(
                 addr
             ),
             expected[addr]
             ));
      end
    end
  endtask

  task automatic test_store2d(int c, ext_addr_t ext, int tb, int row_words, int rows,
                              int ext_stride, int tb_stride);
    word_t image[int];
    logic [7:0] expected[ext_addr_t];
    int count_before = st_done[c];
    for (int r = 0; r < rows; r++) fill_tb(tb + r * tb_stride, row_words, image);
    for (int r = 0; r < rows; r++) begin
      for (int w = 0; w < row_words; w++) begin
        for (int b = 0; b < WordBytes; b++) begin
          expected[ext+r*ext_stride+32*w+b] = image[tb+r*tb_stride+w][8*b+:8];
        end
      end
    end
    send_st(c, make_move(c, OpStore2d, ext, tb, row_words, rows, ext_stride, tb_stride));
    wait (st_done[c] == count_before + 1);
    check_memory(expected, $sformatf("STORE2D ctx %0d", c));
  endtask

  // The second store is offered while the first still runs, and both must land whole
  task automatic test_store2d_pair(int c, ext_addr_t ext0, int tb0, ext_addr_t ext1, int tb1,
                                   int row_words, int rows);
    word_t image[int];
    logic [7:0] expected[ext_addr_t];
    int count_before = st_done[c];
    for (int r = 0; r < rows; r++) begin
      fill_tb(tb0 + r * row_words, row_words, image);
      fill_tb(tb1 + r * row_words, row_words, image);
    end
    for (int r = 0; r < rows; r++) begin
      for (int w = 0; w < row_words; w++) begin
        for (int b = 0; b < WordBytes; b++) begin
          expected[ext0+32*(r*row_words+w)+b] = image[tb0+r*row_words+w][8*b+:8];
          expected[ext1+32*(r*row_words+w)+b] = image[tb1+r*row_words+w][8*b+:8];
        end
      end
    end
    send_st(c, make_move(c, OpStore2d, ext0, tb0, row_words, rows, 32 * row_words, row_words));
    send_st(c, make_move(c, OpStore2d, ext1, tb1, row_words, rows, 32 * row_words, row_words));
    // A bounded loop rather than fork and join_any: Verilator stops with a null pointer on a
    // fork in this automatic task
    for (int cycle = 0; cycle < 20000 && st_done[c] != count_before + 2; cycle++) begin
      @(negedge clk);
    end
    if (st_done[c] != count_before + 2)
      fail("two stores offered back to back did not both complete");
    check_memory(expected, $sformatf("two STORE2D ctx %0d", c));
  endtask

  task automatic test_kvappend(int c, kv_kind_e kind, int head_dim, ext_addr_t ext, int tb);
    kv_append_ops_t ops = '0;
    word_t image[int];
    logic [7:0] expected[ext_addr_t];
    int count_before = st_done[c];
    longint cap = longint'(1) << ctx_cfg[c].kv_cap_log2;
    int n = step[c].tokens;
    ops.kind = kind;
    ops.head_dim = 8'(head_dim);
    ops.tb_addr = tb_addr_t'(tb);
    if (kind == KvKeys) begin
      fill_tb(tb, head_dim / 4, image);
      for (int d = 0; d < head_dim; d++) begin
        // Bytes of the channel row's word that the append must leave alone
        for (int b = 0; b < WordBytes; b++) begin
          ext_addr_t addr = ext + d * cap + ((step[c].position % cap) & ~31) + b;
          expected[addr] = u_mem.read_byte(addr);
        end
        for (int i = 0; i < TokenLanes; i++) begin
          ext_addr_t addr = ext + d * cap + ((longint'(step[c].position) + i) % cap);
          if (i < n) expected[addr] = image[tb+d/4][8*(8*(d%4)+i)+:8];
          else if (!expected.exists(addr)) expected[addr] = u_mem.read_byte(addr);
        end
      end
    end else begin
      fill_tb(tb, n * head_dim / 32, image);
      for (int i = 0; i < n; i++) begin
        for (int b = 0; b < head_dim; b++) begin
          expected[ext+((longint'(step[c].position)+i)%cap)*head_dim+b] =
              image[tb+i*head_dim/32+b/32][8*(b%32)+:8];
        end
      end
    end
    send_st(c, make_cmd(c, OpKvAppend, OperandW'(ops), ext));
    wait (st_done[c] == count_before + 1);
    check_memory(expected, $sformatf("KVAPPEND ctx %0d", c));
  endtask

  // Program fetch, checked word by word as it returns
  word_t prog_seen[int];
  int prog_errors_seen = 0;

  always @(posedge clk) begin
    if (rst_n && prog_data_valid) begin
      if (prog_seen.exists(int'(prog_data.index))) fail("program word returned twice");
      prog_seen[int'(prog_data.index)] = prog_data.data;
      if (prog_data.error) prog_errors_seen++;
    end
  end

  task automatic start_prog(int c, ext_addr_t addr, int words);
    prog_seen.delete();
    @(negedge clk);
    prog_valid = 1'b1;
    prog_req   = '{ctx: 1'(c), addr: addr, words: ProgAddrW'(words)};
    do @(posedge clk); while (!prog_ready);
    @(negedge clk);
    prog_valid = 1'b0;
  endtask

  task automatic finish_prog(ext_addr_t addr, int words);
    wait (prog_seen.size() == words);
    for (int i = 0; i < words; i++) begin
      if (prog_seen[i] !== u_mem.read_word(addr + 32 * i)) begin
        fail($sformatf("program word %0d is %h", i, prog_seen[i]));
      end
    end
  endtask

  // Token history
  task automatic hist_access(bit write, ext_addr_t addr, int count,
                             logic [HistMaxEntries-1:0][31:0] data, output hist_rsp_t result);
    @(negedge clk);
    hist_valid = 1'b1;
    hist_req   = '{write: write, addr: addr, count: 4'(count), data: data};
    do @(posedge clk); while (!hist_ready);
    @(negedge clk);
    hist_valid = 1'b0;
    while (!hist_rsp_valid) @(negedge clk);
    result = hist_rsp;
  endtask

  task automatic test_history(ext_addr_t addr, int count);
    hist_rsp_t result;
    logic [HistMaxEntries-1:0][31:0] data;
    for (int i = 0; i < HistMaxEntries; i++) data[i] = $urandom();
    hist_access(1'b1, addr, count, data, result);
    if (!result.write || result.error) fail("history write answered wrongly");
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 4; b++) begin
        if (u_mem.read_byte(addr + 4 * i + b) !== data[i][8*b+:8]) begin
          fail($sformatf("history entry %0d not written", i));
        end
      end
    end
    if (u_mem.read_byte(addr + 4 * count) === data[count%HistMaxEntries][7:0] && count < 8) begin
      fail("history write went past its entries");
    end
    hist_access(1'b0, addr - 4, count, '0, result);
    if (result.write || result.error) fail("history read answered wrongly");
    for (int i = 0; i < count; i++) begin
      logic [31:0] entry;
      for (int b = 0; b < 4; b++) entry[8*b+:8] = u_mem.read_byte(addr - 4 + 4 * i + b);
      if (result.data[i] !== entry)
        fail($sformatf("history read entry %0d is %h", i, result.data[i]));
    end
  endtask

  // Abort of a context with the epoch step the scheduler makes
  task automatic abort_ctx(int c);
    @(negedge clk);
    abort[c] = 1'b1;
    epoch[c] = epoch[c] + 1'b1;
    @(negedge clk);
    abort[c] = 1'b0;
  endtask

  // Old-epoch data must not reach the scratchpad region of an aborted load
  spad_addr_t guard_lo = '1, guard_hi = '0;
  longint guard_from = 0;

  // A word already shown to the scratchpad at the abort stays shown and is written once
  logic [1:0] guard_allow = '0;
  spad_addr_t guard_allow_addr[2];
  int guard_id = 0;
  int guard_used[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && guard_from != 0 && cycle > guard_from) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_valid[lane] && lane_ready[lane] && lane_req[lane].addr >= guard_lo &&
            lane_req[lane].addr < guard_hi) begin
          if (guard_allow[lane] && guard_used[lane] != guard_id &&
              lane_req[lane].addr == guard_allow_addr[lane]) begin
            guard_used[lane] = guard_id;
          end else begin
            fail($sformatf("old-epoch word written at 0x%04h", lane_req[lane].addr));
          end
        end
      end
    end
  end

  // Tests
  task automatic test_moves();
    $display("[%0d] moves of both contexts", cycle);
    set_step(0, 8, 1000, 0, 8);
    set_step(1, 5, 1037, 0, 8);
    fork
      begin
        test_load2d(0, LoadBase + 32'h0FC0, 100, 40, 3, 4096 + 96, 64);
        test_load2d(0, LoadBase + 32'h20000, 1000, 1, 17, 64, 1);
        test_gather(0, LoadBase + 32'h100000, 2000, 3, 5, GatherByToken, 7);
        test_gather(0, LoadBase + 32'h200000, 2100, 2, 2, GatherByPosition, 6);
      end
      begin
        test_load2d(1, LoadBase + 32'h40000, 3000, 16, 4, 512, 16);
        test_load2d(1, LoadBase + 32'h50FE0, 4000, 33, 2, 8192, 40);
        test_gather(1, LoadBase + 32'h300000, 5000, 1, 1, GatherByToken, 5);
      end
    join
    begin
      longint cycles;
      ring_restart(0);
      test_wload(StreamBase + 32'h7E0, 1000, cycles);
      test_wload(StreamBase + 32'h10000, 77, cycles);
    end
    // Two stores of one context offered back to back, as the scheduler issues them
    test_store2d_pair(1, StoreBase + 32'h2000, 6800, StoreBase + 32'h3000, 6900, 6, 2);
  endtask

  task automatic test_kv();
    $display("[%0d] KV loads and appends with ring wrap", cycle);
    ring_restart(0);
    ring_restart(1);
    fork
      begin
        // C = 64: the window wraps the ring and the K tile wraps it twice
        set_step(0, 8, 100, 0, 6);
        test_kvload(0, KvKeys, 64, KvBase + 32'h0FA0);
        test_kvload(0, KvValues, 128, KvBase + 32'h20000);
        // C = 1024 over 4 KB pages, twice the KVB ring
        set_step(0, 8, 5000, 0, 10);
        test_kvload(0, KvKeys, 128, KvBase + 32'h40020);
        test_kvload(0, KvValues, 64, KvBase + 32'h80040);
      end
      begin
        // Floor above P - W + 1
        set_step(1, 3, 700, 650, 8);
        test_kvload(1, KvKeys, 64, KvBase + 32'h100000);
        test_kvload(1, KvValues, 64, KvBase + 32'h110000);
        set_step(1, 1, 300, 0, 8);
        test_kvload(1, KvKeys, 128, KvBase + 32'h120000);
        test_kvload(1, KvValues, 128, KvBase + 32'h130000);
      end
    join
    fork
      begin
        set_step(0, 8, 1020, 0, 10);
        test_kvappend(0, KvKeys, 128, KvBase + 32'h200000, 6000);
        test_kvappend(0, KvValues, 128, KvBase + 32'h210000, 6100);
        set_step(0, 8, 60, 0, 10);
        test_kvappend(0, KvKeys, 64, KvBase + 32'h220000, 6200);
      end
      begin
        set_step(1, 4, 1022, 0, 10);
        test_kvappend(1, KvValues, 64, KvBase + 32'h230000, 6300);
        set_step(1, 5, 37, 0, 10);
        test_kvappend(1, KvKeys, 128, KvBase + 32'h240FE0, 6400);
        test_store2d(1, StoreBase + 32'h0FE0, 6500, 20, 3, 4096 + 64, 24);
      end
    join
    // Append then read back the same window
    set_step(1, 8, 2000, 0, 9);
    test_kvappend(1, KvKeys, 64, KvBase + 32'h300000, 6600);
    test_kvappend(1, KvValues, 64, KvBase + 32'h310000, 6700);
    ring_restart(1);
    test_kvload(1, KvKeys, 64, KvBase + 32'h300000);
    test_kvload(1, KvValues, 64, KvBase + 32'h310000);
  endtask

  // Tree regions: GATHER reads the row of each lane's position and the KV window starts at
  // the lowest lane position. A lane at or above n must not lower the window start.
  task automatic test_region();
    int verify_offsets[TokenLanes] = '{0, 1, 2, 2, 3, 2, 3, 4};
    int level_offsets[TokenLanes] = '{2, 2, 2, 3, 1, 0, 0, 0};
    int shuffled_offsets[TokenLanes] = '{4, 3, 1, 5, 1, 6, 7, 0};
    $display("[%0d] tree regions", cycle);
    ring_restart(0);
    ring_restart(1);
    fork
      begin
        // Target verify: pending lanes and root at consecutive positions, then nodes by depth
        set_step(0, 8, 3000, 0, 6);
        set_region(0, 3000, verify_offsets);
        test_gather(0, LoadBase + 32'h400000, 2200, 2, 2, GatherByPosition, 6);
        test_kvload(0, KvKeys, 64, KvBase + 32'h400000);
        test_kvload(0, KvValues, 64, KvBase + 32'h410000);
        // Lowest lane not first
        set_step(0, 7, 776, 0, 7);
        set_region(0, 774, shuffled_offsets);
        test_gather(0, LoadBase + 32'h480000, 2300, 1, 1, GatherByPosition, 5);
        test_kvload(0, KvKeys, 128, KvBase + 32'h420000);
        test_kvload(0, KvValues, 128, KvBase + 32'h430000);
      end
      begin
        // Draft level step: base at the root's slot, four lanes at depth 2 and 3
        set_step(1, 4, 1203, 0, 6);
        set_region(1, 1200, level_offsets);
        test_gather(1, LoadBase + 32'h500000, 5200, 1, 1, GatherByPosition, 5);
        test_kvload(1, KvKeys, 64, KvBase + 32'h500000);
        test_kvload(1, KvValues, 64, KvBase + 32'h510000);
        // Floor above the lowest lane's window start
        set_step(1, 4, 1203, 1160, 6);
        set_region(1, 1200, level_offsets);
        test_kvload(1, KvKeys, 64, KvBase + 32'h520000);
        test_kvload(1, KvValues, 64, KvBase + 32'h530000);
      end
    join
  endtask

  // The stream's rate is taken while it flows, from the first landed words to the last, and the
  // fill and drain around it are reported beside it
  longint flow_first_cycle, flow_last_cycle;
  ring_ptr_t flow_first_words;

  always @(posedge clk) begin
    if (rst_n && ring_enable[RingWb]) begin
      if (flow_first_cycle == 0 && wb_landed != '0) begin
        flow_first_cycle = cycle;
        flow_first_words = wb_landed;
      end
      if (wb_landed == ring_ptr_t'(StreamWords) && flow_last_cycle == 0) flow_last_cycle = cycle;
    end
  end

  task automatic test_throughput();
    longint cycles;
    real rate, whole;
    $display("[%0d] 2 MB weight stream", cycle);
    ring_restart(0);
    flow_first_cycle = 0;
    flow_last_cycle  = 0;
    u_mem.set_refresh(0, 0);
    test_wload(StreamBase + 32'h100000, StreamWords, cycles);
    u_mem.set_refresh(RefreshPeriod, RefreshCycles);
    rate = real'((StreamWords - flow_first_words) * WordBytes) /
        real'(flow_last_cycle - flow_first_cycle);
    whole = real'(StreamWords * WordBytes) / real'(cycles);
    $display("MEASURE wb_stream_bytes_per_cycle %0.2f", rate);
    $display("MEASURE wb_stream_command_bytes_per_cycle %0.2f", whole);
    $display("MEASURE wb_stream_fill_and_drain_cycles %0d",
             cycles - (flow_last_cycle - flow_first_cycle));
    if (rate < MinBytesPerCycle) fail($sformatf("weight stream at %0.2f B per cycle", rate));
  endtask

  // One context's stream waits on its full ring while the other context's loads run
  task automatic wait_ring_full(int ring);
    longint start = cycle;
    bit full = 1'b0;
    while (!full && cycle - start < OtherContextCycles) begin
      @(negedge clk);
      full = ring_landed(ring) == ring_size(ring);
    end
    if (!full) begin
      fail($sformatf("ring %0d filled to %0d of %0d words", ring, ring_landed(ring), ring_size(ring)
           ));
    end
  endtask

  bit other_done;

  task automatic hold_stalled(int ring, int c, int loads, string what);
    longint start = cycle;
    longint landed = ring_landed(ring);
    bit moved = 1'b0;
    while ((!other_done || cycle - start < StallHoldCycles) && cycle - start < OtherContextCycles)
    begin
      @(negedge clk);
      if (!moved && (ring_landed(ring) != landed || ld_done[c] != loads)) begin
        fail($sformatf("%s: stalled stream of ctx %0d moved with its ring full", what, c));
        moved = 1'b1;
      end
    end
    if (!other_done) begin
      fail($sformatf(
           "%s: ctx %0d loads blocked behind the stalled stream of ctx %0d", what, 1 - c, c));
    end
  endtask

  task automatic test_s1();
    weight_load_ops_t ops = '0;
    ext_addr_t ext = StreamBase + 32'h800000;
    int loads;
    $display("[%0d] target stream stalled on a full WB, draft loads go on", cycle);
    ring_restart(0);
    ring_restart(1);
    ring_enable[RingWb] = 1'b0;
    ops.words = 24'(StalledStreamWords);
    for (int k = 0; k < StalledStreamWords; k++) ring_push(RingWb, u_mem.read_word(ext + 32 * k));
    loads = ld_done[0];
    send_ld(0, make_cmd(0, OpWeightLoad, OperandW'(ops), ext));
    wait_ring_full(RingWb);
    other_done = 1'b0;
    fork
      begin : draft_loads
        set_step(1, 8, 300, 0, 10);
        test_kvload(1, KvKeys, 128, KvBase + 32'h400000);
        test_kvload(1, KvValues, 128, KvBase + 32'h480000);
        test_load2d(1, LoadBase + 32'hA00000, 2000, 24, 16, 1024, 24);
        other_done = 1'b1;
      end
    join_none
    hold_stalled(RingWb, 0, loads, "S1");
    disable draft_loads;

    // Consumer resumes
    ring_enable[RingWb] = 1'b1;
    wait (ld_done[0] == loads + 1);
    wait (ring_checked[RingWb] == ring_pushed[RingWb]);

    $display("[%0d] draft KV stream stalled on a full ring, target moves go on", cycle);
    ring_restart(0);
    ring_restart(1);
    ring_enable[2] = 1'b0;
    set_step(1, 8, 5000, 0, 13);
    loads = ld_done[1];
    start_kvload(1, KvValues, 128, KvBase + 32'h500000);
    wait_ring_full(2);
    other_done = 1'b0;
    fork
      begin : target_loads
        longint cycles;
        set_step(0, 8, 600, 0, 10);
        test_kvload(0, KvKeys, 64, KvBase + 32'h600000);
        test_kvload(0, KvValues, 128, KvBase + 32'h640000);
        test_load2d(0, LoadBase + 32'hB00000, 3000, 16, 12, 4096 + 512, 16);
        test_wload(StreamBase + 32'h1000000, WbWords + 3000, cycles);
        other_done = 1'b1;
      end
    join_none
    hold_stalled(2, 1, loads, "S1 reverse");
    disable target_loads;
    ring_enable[2] = 1'b1;
    wait (ld_done[1] == loads + 1);
    wait (ring_checked[2] == ring_pushed[2]);
  endtask

  task automatic test_abort();
    int loads_before, stores_before;
    longint drained_at;
    $display("[%0d] abort in mid-burst with write drain", cycle);
    ring_restart(0);
    loads_before  = ld_done[1];
    stores_before = st_done[1];
    set_step(1, 8, 100, 0, 8);
    prog_seen.delete();
    fork
      begin
        longint cycles;
        test_wload(StreamBase + 32'h400000, 4000, cycles);
      end
      begin
        word_t image[int];
        int aw_before;
        fill_tb(7000, 640, image);
        start_prog(1, ProgBase, 300);
        send_ld(1, make_move(1, OpLoad2d, LoadBase + 32'h600000, 8000, 64, 40, 2048, 64));
        aw_before = aw_count[1];
        send_st(1, make_move(1, OpStore2d, StoreBase + 32'h100000, 7000, 16, 40, 512, 16));
        wait (aw_count[1] >= aw_before + 3);
        @(negedge clk);
        if (!wr_busy[1]) fail("no store in flight at the abort");
        guard_lo   = spad_addr_t'(8000);
        guard_hi   = spad_addr_t'(8000 + 40 * 64);
        guard_from = cycle + 4;
        abort_ctx(1);
        for (
            int wait_cycle = 0; wait_cycle < 2 * QueueDrainCycles && rd_busy[1]; wait_cycle++
        ) begin
          @(negedge clk);
        end
        if (rd_busy[1]) fail("read side still busy after its queued words drained");
        while (wr_busy[1]) begin
          @(negedge clk);
        end
        drained_at = cycle;
        if (u_mem.outstanding_writes() != 0) fail("wr_busy fell with writes outstanding");
        finish_prog(ProgBase, 300);
        repeat (400) @(negedge clk);
        guard_from = 0;
        if (ld_done[1] != loads_before || st_done[1] != stores_before) begin
          fail("aborted commands completed");
        end
        // The restarted step runs normally
        test_load2d(1, LoadBase + 32'h700000, 8000, 8, 8, 256, 8);
      end
    join

    // A K window load aborted while its rows wait for their words: the words that come back
    // after the abort are old-epoch data and reach no KVB word of the context
    ring_restart(1);
    set_step(1, 8, 700, 0, 8);
    begin
      kv_load_ops_t ops = '0;
      ops.kind = KvKeys;
      ops.head_dim = 8'd64;
      send_ld(1, make_cmd(1, OpKvLoad, OperandW'(ops), KvBase + 32'h100000));
    end
    repeat (30) @(negedge clk);
    guard_lo   = SpadKvbBase + spad_addr_t'(KvbCtxWords);
    guard_hi   = SpadKvbBase + spad_addr_t'(2 * KvbCtxWords);
    guard_from = cycle + 4;
    abort_ctx(1);
    repeat (1500) @(negedge clk);
    guard_from = 0;
    ring_restart(1);
  endtask

  // Words already queued for the scratchpad at an abort hold the read side busy until they have
  // left the DMA, which they do without a bank. Only the word each lane shows at the abort is
  // written, because a shown request stays until taken.
  task automatic abort_queued(string what, spad_addr_t lo, spad_addr_t hi);
    int drain_cycles = 0;
    if (dma_wr_valid == '0) fail($sformatf("%s: no word queued at the abort", what));
    guard_lo = lo;
    guard_hi = hi;
    guard_id++;
    for (int lane = 0; lane < 2; lane++) begin
      guard_allow[lane] = dma_wr_valid[lane];
      guard_allow_addr[lane] = lane_req[lane].addr;
    end
    guard_from = cycle;
    abort_ctx(1);
    if (!rd_busy[1]) fail($sformatf("%s: read side idle with words queued", what));
    for (int lane = 0; lane < 2; lane++) begin
      if (guard_allow[lane] && !(dma_wr_valid[lane] && lane_req[lane].addr == guard_allow_addr[lane]))
        fail($sformatf("%s: lane %0d dropped the word it showed", what, lane));
    end
    lane_block = '0;
    while (rd_busy[1] && drain_cycles < QueueDrainCycles) begin
      @(negedge clk);
      drain_cycles++;
    end
    if (rd_busy[1])
      fail($sformatf("%s: read side still busy after its queued words drained", what));
    $display("%s: queued words of the aborted context left in %0d cycles", what, drain_cycles);
    for (int lane = 0; lane < 2; lane++) begin
      if (guard_allow[lane] && guard_used[lane] != guard_id)
        fail($sformatf("%s: the word lane %0d showed was not written", what, lane));
    end
    guard_allow = '0;
    repeat (30) begin
      if (dma_wr_valid != '0) fail($sformatf("%s: read side idle with a word to write", what));
      @(negedge clk);
    end
    repeat (1500) @(negedge clk);
    guard_from = 0;
  endtask

  task automatic test_abort_queued();
    int loads_before;
    $display("[%0d] abort with words queued for the scratchpad", cycle);

    // LOAD2D words in both lane FIFOs
    loads_before = ld_done[1];
    set_step(1, 8, 100, 0, 8);
    lane_block = 2'b11;
    send_ld(1, make_move(1, OpLoad2d, LoadBase + 32'hA00000, 9000, 64, 8, 2048, 64));
    wait (dma_wr_valid == 2'b11);
    repeat (40) @(negedge clk);
    abort_queued("lane FIFOs", spad_addr_t'(9000), spad_addr_t'(9000 + 8 * 64));
    if (ld_done[1] != loads_before) fail("aborted load completed");

    // K words in the realigner's pipeline and output FIFO
    ring_restart(1);
    set_step(1, 8, 700, 0, 8);
    lane_block = 2'b10;
    begin
      kv_load_ops_t ops = '0;
      ops.kind = KvKeys;
      ops.head_dim = 8'd64;
      send_ld(1, make_cmd(1, OpKvLoad, OperandW'(ops), KvBase + 32'h180000));
    end
    wait (u_dma.u_rd.align_valid);
    repeat (20) @(negedge clk);
    abort_queued("K realigner", SpadKvbBase + spad_addr_t'(KvbCtxWords),
                 SpadKvbBase + spad_addr_t'(2 * KvbCtxWords));
    ring_restart(1);

    // The context loads normally afterwards
    test_load2d(1, LoadBase + 32'hB00000, 9000, 8, 8, 256, 8);
  endtask

  task automatic test_errors();
    fault_t seen;
    int stale_before[NumCtx], loads_before, stores_before;
    longint unsigned injected_before;
    $display("[%0d] error responses", cycle);
    faults.delete();

    // Current epoch: the context faults with the burst's address
    u_mem.add_error_range(ErrorBase, ErrorBase + 32'h1000, RespSlverr, 1'b1, 1'b0, 0);
    loads_before = ld_done[0];
    send_ld(0, make_move(0, OpLoad2d, ErrorBase + 32'h800, 100, 4, 1, 0, 4));
    wait (faults.size() != 0);
    seen = faults.pop_front();
    if (seen.ctx != 1'b0 || seen.epoch != epoch[0] || seen.cause != FaultAxiSlverr ||
        seen.addr != ErrorBase + 32'h800) begin
      fail($sformatf("read fault %p", seen));
    end
    repeat (400) @(negedge clk);
    if (ld_done[0] != loads_before) fail("a load with an error response completed");
    abort_ctx(0);
    u_mem.clear_error_ranges();

    u_mem.add_error_range(ErrorBase + 32'h10000, ErrorBase + 32'h11000, RespDecerr, 1'b0, 1'b1, 0);
    stores_before = st_done[1];
    send_st(1, make_move(1, OpStore2d, ErrorBase + 32'h10000, 7000, 2, 1, 0, 2));
    wait (faults.size() != 0);
    seen = faults.pop_front();
    if (seen.ctx != 1'b1 || seen.epoch != epoch[1] || seen.cause != FaultAxiDecerr ||
        seen.addr != ErrorBase + 32'h10000) begin
      fail($sformatf("write fault %p", seen));
    end
    wait (!wr_busy[1]);
    repeat (20) @(negedge clk);
    if (st_done[1] != stores_before) fail("a store with an error response completed");
    abort_ctx(1);
    u_mem.clear_error_ranges();

    // Old epoch: only the stale error line
    stale_before = stale_errors;
    injected_before = u_mem.rules.errors_injected;
    u_mem.add_error_range(ErrorBase + 32'h20000, ErrorBase + 32'h21000, RespSlverr, 1'b1, 1'b0, 0);
    send_ld(1, make_move(1, OpLoad2d, ErrorBase + 32'h20000, 200, 16, 4, 32 * 16, 16));
    repeat (20) @(negedge clk);
    abort_ctx(1);
    repeat (600) @(negedge clk);
    if (stale_errors[1] - stale_before[1] != int'(u_mem.rules.errors_injected - injected_before))
      fail($sformatf(
           "%0d old-epoch errors reported for %0d error bursts",
           stale_errors[1] - stale_before[1],
           u_mem.rules.errors_injected - injected_before
           ));
    if (stale_errors[0] != stale_before[0]) fail("old-epoch errors reported for the other context");
    if (faults.size() != 0) fail("old-epoch error faulted the context");
    u_mem.clear_error_ranges();
    faults.delete();
  endtask

  task automatic test_reset();
    longint cycles;
    int count_before;
    weight_load_ops_t ops = '0;
    $display("[%0d] reset in mid-traffic", cycle);
    ring_restart(0);
    ops.words = 24'd4000;
    for (int k = 0; k < 4000; k++) ring_push(RingWb, u_mem.read_word(StreamBase + 32 * k));
    fork
      send_ld(0, make_cmd(0, OpWeightLoad, OperandW'(ops), StreamBase));
      send_ld(1, make_move(1, OpLoad2d, LoadBase + 32'h800000, 9000, 16, 16, 512, 16));
      send_st(1, make_move(1, OpStore2d, StoreBase + 32'h200000, 7000, 16, 4, 512, 16));
    join
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_pushed[ring] = 0;
      ring_next[ring] = 0;
      ring_checked[ring] = 0;
      ring_expect[ring].delete();
      ring_done_at[ring].delete();
    end
    epoch   = '0;
    ld_done = '{default: 0};
    st_done = '{default: 0};
    faults.delete();

    // A command already waiting in the first cycle after reset is taken in the second, once the
    // out-of-reset flag is set
    count_before = ld_done[0];
    ld_valid[0] = 1'b1;
    ld_cmd[0] = make_move(0, OpLoad2d, LoadBase + 32'h900000, 9500, 8, 2, 256, 8);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (ld_ready[0]) fail("command taken in the first cycle after reset, before the flag is set");
    @(posedge clk);
    if (!ld_ready[0]) fail("command not taken in the second cycle after reset");
    @(negedge clk);
    ld_valid[0] = 1'b0;
    wait (ld_done[0] == count_before + 1);
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < 8; w++) begin
        check_spad(spad_addr_t'(9500 + 8 * r + w), u_mem.read_word(
                   LoadBase + 32'h900000 + 256 * r + 32 * w), "LOAD2D after reset");
      end
    end
    ring_restart(0);
    test_wload(StreamBase + 32'h20, 300, cycles);
  endtask

  initial begin
    string only;
    for (int lane = 0; lane < NumSpadLanes; lane++) begin
      tb_valid[lane] = 1'b0;
      tb_req[lane]   = '0;
    end
    ctx_cfg = '0;
    step = '0;
    epoch = '0;
    abort = '0;
    ld_valid = '0;
    st_valid = '0;
    ld_cmd = '0;
    st_cmd = '0;
    prog_valid = 1'b0;
    prog_req = '0;
    hist_valid = 1'b0;
    hist_req = '0;
    ring_reset = '0;
    wb_release = '0;
    kvb_release = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_pushed[ring] = 0;
      ring_next[ring] = 0;
      ring_checked[ring] = 0;
      ring_enable[ring] = 1'b1;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "" || only == "moves") test_moves();
    if (only == "" || only == "history") begin
      test_history(HistBase + 32'h1C, 8);
      test_history(HistBase + 32'h104, 3);
    end
    if (only == "" || only == "kv") test_kv();
    if (only == "" || only == "abort") test_abort();
    if (only == "abort_queued") test_abort_queued();
    if (only == "" || only == "errors") test_errors();
    if (only == "" || only == "reset") test_reset();
    if (only == "" || only == "throughput") test_throughput();
    if (only == "s1") test_s1();
    if (only == "region") test_region();

    repeat (50) @(negedge clk);
    if (faults.size() != 0) fail($sformatf("%0d unexpected faults", faults.size()));
    if (u_mem.protocol_errors != 0) fail("AXI protocol errors");
    u_mem.report();
    $display("%0d contended bank grants checked", u_arb_check.checks);
    $display("%0d landed ring words checked against the scratchpad's reports", landed_covered);
    if (only == "" && landed_covered == 0) fail("no landed ring word checked");
    if (only == "" && u_arb_check.checks == 0) fail("no contended bank grant");
    errors += u_arb_check.errors;
    $display("%0d burst pairs after idle read managers", turn_checks);
    if (only == "" && turn_checks == 0) fail("no burst pair after idle read managers");
    $display("%0d words and bytes checked in %0d cycles", checks, cycle);
    if (errors == 0) $display("PASS tb_fn_dma");
    else $display("FAIL tb_fn_dma: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle == WatchdogCycles);
    $display("FAIL tb_fn_dma: watchdog expired at cycle %0d", cycle);
    $fatal(1, "watchdog expired");
  end

endmodule
