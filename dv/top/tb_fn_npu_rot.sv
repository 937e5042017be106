// Top-level ROTATE runs of generated cases, one test per +test=NAME
`timescale 1ns / 1ps

module tb_fn_npu_rot;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  // Token history and the output areas of the generated cases
  localparam logic [39:0] HistBase = 40'h00_0800_0000;
  localparam logic [39:0] HistLimit = 40'h00_0800_1000;
  localparam logic [39:0] OutputBase = 40'h00_1400_0000;
  localparam logic [39:0] OutputLimit = 40'h00_1600_0000;

  localparam int unsigned DefaultWatchdog = 4_000_000;
  localparam int unsigned HeldReadTimeout = 400_000;
  localparam int unsigned PendingChecks = 4;

  localparam string TbName = "tb_fn_npu_rot";

  string test_name = "overlap";

  function automatic string run_label();
    return {" in test ", test_name};
  endfunction

  `define FN_NPU_TB_NO_MONITOR
  `include "npu_tb_harness.svh"
  `include "npu_tb_case.svh"

  // Rotation unit writes shown and not taken by the scratchpad, while a DMA load writes the same
  // banks in the busy test
  longint unsigned rot_write_held = 0;
  int unsigned rot_held_run = 0;
  int unsigned rot_held_longest = 0;

  always @(posedge clk) begin
    if (rst_n && (u_dut.u_rot.spad_wr_valid_o & ~u_dut.u_rot.spad_wr_ready_i) != '0) begin
      rot_write_held++;
      rot_held_run++;
      if (rot_held_run > rot_held_longest) rot_held_longest = rot_held_run;
    end else begin
      rot_held_run = 0;
    end
  end

  // Expected stores. The j-th write of a word belongs to the j-th step of the context that
  // owns the word, so a check is keyed by the word and the step.

  typedef struct {
    logic [255:0] data;
    logic [31:0]  mask;
    bit           seen;
  } word_check_t;

  typedef struct {
    real value[8];
    logic [7:0] lanes;
    int step;
  } reference_t;

  word_check_t checks[longint];
  reference_t references[longint];
  int unsigned write_count[longint];
  int unsigned words_checked = 0;
  int unsigned words_differ = 0;
  real signal_energy[int][int];
  real error_energy[int][int];

  function automatic longint check_key(logic [39:0] addr, int step);
    return longint'(addr >> 5) << 8 | longint'(step);
  endfunction

  function automatic real fp32_value(logic [31:0] bits);
    int  exponent = int'(bits[30:23]);
    real magnitude;
    if (exponent == 255) return bits[22:0] == 0 ? (bits[31] ? -1.0e300 : 1.0e300) : 1.0e300;
    if (exponent == 0) magnitude = real'(bits[22:0]) * (2.0 ** -149);
    else magnitude = (1.0 + real'(bits[22:0]) / 8388608.0) * (2.0 ** (exponent - 127));
    return bits[31] ? -magnitude : magnitude;
  endfunction

  function automatic void on_store_word(logic [39:0] addr, logic [255:0] data, logic [31:0] strb);
    longint word = longint'(addr >> 5);
    int step = write_count.exists(word) ? int'(write_count[word]) : 0;
    longint key = check_key(addr, step);
    write_count[word] = step + 1;
    if (checks.exists(key)) begin
      logic [255:0] bits = '0;
      for (int b = 0; b < 32; b++) bits[b*8+:8] = {8{checks[key].mask[b]}};
      checks[key].seen = 1'b1;
      words_checked++;
      if ((checks[key].mask & ~strb) != 0 || ((data ^ checks[key].data) & bits) != '0 || $isunknown(
              data & bits
          )) begin
        if (words_differ++ < 12) begin
          fail($sformatf(
               "step %0d store word 0x%010h is %h (strobes %h), model %h (byte mask %h)",
               step,
               addr,
               data,
               strb,
               checks[key].data,
               checks[key].mask
               ));
        end
      end
    end
    if (references.exists(key)) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (references[key].lanes[lane]) begin
          real seen = fp32_value(data[lane*32+:32]);
          real expected = references[key].value[lane];
          if (!signal_energy.exists(step) || !signal_energy[step].exists(lane)) begin
            signal_energy[step][lane] = 0.0;
            error_energy[step][lane]  = 0.0;
          end
          signal_energy[step][lane] += expected * expected;
          error_energy[step][lane] += (seen - expected) * (seen - expected);
        end
      end
    end
  endfunction

  // Write port: beats may lead their address
  typedef struct {
    logic [39:0] addr;
    int beats;
  } aw_seen_t;
  aw_seen_t aw_seen[$];
  lp_w_t w_pending[$];
  int w_beat = 0;

  always @(posedge clk) begin
    if (rst_n && lpw_req.aw_valid && lpw_rsp.aw_ready) begin
      aw_seen_t entry;
      entry.addr  = lpw_req.aw.addr;
      entry.beats = int'(lpw_req.aw.len) + 1;
      aw_seen.push_back(entry);
    end
    if (rst_n && lpw_req.w_valid && lpw_rsp.w_ready) w_pending.push_back(lpw_req.w);
    while (aw_seen.size() != 0 && w_pending.size() != 0) begin
      automatic lp_w_t beat = w_pending.pop_front();
      if (aw_seen[0].addr >= HistLimit || aw_seen[0].addr < HistBase) begin
        on_store_word(aw_seen[0].addr + w_beat * 32, beat.data, beat.strb);
      end
      w_beat++;
      if (w_beat == aw_seen[0].beats) begin
        w_beat = 0;
        void'(aw_seen.pop_front());
      end
    end
  end

  // Read bursts that the testbench waits for, watched from the moment the case is loaded
  logic [39:0] watch_lo[$];
  logic [39:0] watch_hi[$];
  bit watch_hit[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (lpr_req[p].ar_valid && lpr_rsp[p].ar_ready) begin
          automatic logic [39:0] lo = lpr_req[p].ar.addr;
          automatic logic [39:0] hi = lo + (int'(lpr_req[p].ar.len) + 1) * 32;
          foreach (watch_lo[i]) begin
            if (lo < watch_hi[i] && hi > watch_lo[i]) watch_hit[i] = 1'b1;
          end
        end
      end
    end
  end

  function automatic int watch(logic [39:0] lo, logic [39:0] hi);
    watch_lo.push_back(lo);
    watch_hi.push_back(hi);
    watch_hit.push_back(1'b0);
    return watch_lo.size() - 1;
  endfunction

  task automatic wait_read(int index, string what, output bit met);
    longint unsigned start = cycle;
    met = 1'b0;
    while (cycle - start < HeldReadTimeout) begin
      if (watch_hit[index]) begin
        met = 1'b1;
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("%s: no read of 0x%010h to 0x%010h", what, watch_lo[index], watch_hi[index]));
  endtask

  // Case files

  int unsigned expected_committed;
  int unsigned expected_generated;
  int unsigned expected_steps;
  int unsigned run_cycles;
  int expected_cause;
  int expected_index;
  real snr_min;

  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
    logic [39:0] next_lo;
    logic [39:0] next_hi;
    int ctx;
    int held;
    int next;
    logic [11:0] addr[$];
    logic [31:0] data[$];
  } phase_t;
  phase_t phases[$];

  task automatic load_case(string dir);
    int fd;
    string key;
    longint unsigned step;
    logic [39:0] addr;
    logic [255:0] data;
    logic [31:0] mask;
    checks.delete();
    references.delete();
    write_count.delete();
    signal_energy.delete();
    error_energy.delete();
    phases.delete();
    watch_lo.delete();
    watch_hi.delete();
    watch_hit.delete();
    expected_cause = 0;
    expected_index = -1;
    snr_min = 0.0;
    run_cycles = 400_000;
    u_lpddr.clear_memory();
    if (u_lpddr.load_image({dir, "/lpddr.img"}) <= 0) fail({"no LPDDR image in ", dir});
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/expect.txt"});
      return;
    end
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "committed": void'($fscanf(fd, "%d", expected_committed));
        "generated": void'($fscanf(fd, "%d", expected_generated));
        "steps": void'($fscanf(fd, "%d", expected_steps));
        "cycles": void'($fscanf(fd, "%d", run_cycles));
        "fault": void'($fscanf(fd, "%d %d", expected_cause, expected_index));
        "snr_min": void'($fscanf(fd, "%f", snr_min));
        "write": begin
          word_check_t check;
          void'($fscanf(fd, "%d %h %h %h", step, addr, data, mask));
          check.data = data;
          check.mask = mask;
          check.seen = 1'b0;
          checks[check_key(addr, int'(step))] = check;
        end
        "ref": begin
          reference_t entry;
          logic [7:0] lanes;
          logic [63:0] bits[8];
          void'($fscanf(
              fd,
              "%d %h %h %h %h %h %h %h %h %h %h",
              step,
              addr,
              lanes,
              bits[0],
              bits[1],
              bits[2],
              bits[3],
              bits[4],
              bits[5],
              bits[6],
              bits[7]
          ));
          for (int lane = 0; lane < 8; lane++) entry.value[lane] = $bitstoreal(bits[lane]);
          entry.lanes = lanes;
          entry.step = int'(step);
          references[check_key(addr, int'(step))] = entry;
        end
        default: fail({"unknown key in expect.txt: ", key});
      endcase
    end
    $fclose(fd);
    fd = $fopen({dir, "/phases.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(
          fd, "%s", key
      ) == 1) begin
        if (key == "phase") begin
          phase_t phase;
          void'($fscanf(
              fd, "%h %h %h %h %d", phase.lo, phase.hi, phase.next_lo, phase.next_hi, phase.ctx
          ));
          phase.held = watch(phase.lo, phase.hi);
          phase.next = watch(phase.next_lo, phase.next_hi);
          phases.push_back(phase);
        end else if (key == "W") begin
          logic [11:0] reg_addr;
          logic [31:0] value;
          void'($fscanf(fd, "%h %h", reg_addr, value));
          phases[phases.size()-1].addr.push_back(reg_addr);
          phases[phases.size()-1].data.push_back(value);
        end else if (key != "end") begin
          fail({"unknown key in phases.txt: ", key});
        end
      end
      $fclose(fd);
    end
  endtask

  // Settings armed while a read is held. The set must stay pending while the held step and the
  // steps after it run in the other context, and be taken by the context's next step start.
  task automatic run_phase(phase_t phase, int number);
    string what = $sformatf("arm %0d", number);
    logic [31:0] value;
    bit met;
    wait_read(phase.held, {what, " held read"}, met);
    if (!met) return;
    host.read_expect(RegIrqStatus, 32'h0, 32'h1 << (IrqArmTaken0 + phase.ctx), RespOkay, {
                     what, ": arm-taken bit before the arm"});
    foreach (phase.addr[i]) host.write_ok(phase.addr[i], phase.data[i]);
    host.write_ok(CtxBank[phase.ctx] + CtxArm, 32'h1);

    // A shadow write while pending is refused, and the last written values read back
    foreach (phase.addr[i]) begin
      if (phase.addr[i] == CtxBank[phase.ctx] + CtxRotUpper) begin
        host.write_expect(phase.addr[i], phase.data[i] ^ 32'h0001_0000, RespSlverr, '1, {
                          what, ": ROT_UPPER written while pending"});
      end
      if (phase.addr[i] >= CtxBank[phase.ctx] + CtxRotN) begin
        host.read_expect(phase.addr[i], phase.data[i], '1, RespOkay, {what, ": read-back"});
      end
    end
    for (int i = 0; i < PendingChecks; i++) begin
      host.read_expect(CtxBank[phase.ctx] + CtxArm, 32'h1, 32'h1, RespOkay, {
                       what, ": pending while the read is held"});
      repeat (100) @(posedge clk);
    end
    $display("%s: settings written and armed at cycle %0d, releasing the held read", what, cycle);
    u_lpddr.release_hold_range(phase.lo, phase.hi);

    // The other context's next step runs before this context can start one
    wait_read(phase.next, {what, " next step of the other context"}, met);
    host.read_expect(CtxBank[phase.ctx] + CtxArm, 32'h1, 32'h1, RespOkay, {
                     what, ": pending while the other context runs"});
    host.poll(CtxBank[phase.ctx] + CtxArm, 32'h1, 32'h0, int'(run_cycles), met);
    if (!met) begin
      fail({what, ": arm never taken"});
      return;
    end
    $display("%s: taken by cycle %0d", what, cycle);
    host.read_value(RegIrqStatus, value);
    if (!value[IrqArmTaken0+phase.ctx]) fail({what, ": arm-taken bit not set"});
    host.write_ok(RegIrqStatus, 32'h1 << (IrqArmTaken0 + phase.ctx));
  endtask

  task automatic wait_irq(logic [31:0] bits, string what, output logic [31:0] seen);
    longint unsigned start = cycle;
    logic [31:0] value;
    seen = '0;
    while (cycle - start < run_cycles) begin
      if (irq === 1'b1) begin
        host.read_value(RegIrqStatus, value);
        host.write_ok(RegIrqStatus, value);
        seen |= value;
        if ((seen & bits) != 0) return;
      end else begin
        @(posedge clk);
      end
    end
    fail($sformatf("%s: no interrupt 0x%02h in %0d cycles", what, bits, run_cycles));
  endtask

  task automatic check_figures();
    real worst = 1.0e9;
    int  worst_step = -1;
    int  worst_lane = -1;
    int  figures = 0;
    foreach (signal_energy[step, lane]) begin
      real db;
      if (signal_energy[step][lane] == 0.0) begin
        if (error_energy[step][lane] != 0.0) begin
          fail($sformatf("step %0d token %0d: zero token rotated to non-zero rows", step, lane));
        end
        continue;
      end
      figures++;
      if (error_energy[step][lane] == 0.0) continue;
      db = 10.0 * $log10(signal_energy[step][lane] / error_energy[step][lane]);
      if (db < worst) begin
        worst = db;
        worst_step = step;
        worst_lane = lane;
      end
    end
    if (figures == 0) begin
      fail("no FP32 rows of the work area measured");
      return;
    end
    if (worst_step < 0) begin
      $display("MEASURE rotation_db_worst exact (%0d tokens equal float64 rounding)", figures);
    end else begin
      $display("MEASURE rotation_db_worst %0.2f (step %0d token %0d of %0d tokens)", worst,
               worst_step, worst_lane, figures);
      if (worst < snr_min) begin
        fail($sformatf(
             "rotation %0.2f dB above the float64 error at step %0d token %0d, below %0.1f dB",
             worst,
             worst_step,
             worst_lane,
             snr_min
             ));
      end
    end
  endtask

  // One run from reset: configure, START, the armed phases, then done or the expected fault
  task automatic run_case(string run);
    string dir = {case_dir, "/", run};
    logic [31:0] seen;
    logic [31:0] value;
    longint unsigned start;
    int missing = 0;
    load_case(dir);
    foreach (phases[i]) u_lpddr.add_hold_range(phases[i].lo, phases[i].hi, 1'b1, 1'b0);
    watchdog_limit = cycle + longint'(run_cycles) * 2 + 200_000;
    apply_host_writes({run, "/host.txt"});
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(RegIrqEnable, 32'h1F);
    start = cycle;
    host.write_ok(RegRunCtrl, 32'h1);
    foreach (phases[i]) run_phase(phases[i], i);

    if (expected_cause != 0) begin
      wait_irq(32'h1 << IrqFault0, "fault", seen);
      host.read_expect(CtxBank[0] + CtxFaultInfo, 32'h8000_0000 | expected_cause, 32'h8000_FF0F,
                       RespOkay, "FAULT_INFO valid, cause and epoch 0");
      host.read_expect(CtxBank[0] + CtxFaultAddrLo, expected_index, '1, RespOkay,
                       "FAULT_ADDR_LO holds the ROTATE's index");
      host.read_expect(CtxBank[0] + CtxFaultAddrHi, 32'h0, 32'hFF, RespOkay, "FAULT_ADDR_HI");
      if (!seen[IrqParked0]) wait_irq(32'h1 << IrqParked0, "park after the fault", seen);
      host.read_expect(RegStatus, {25'h0, 3'(StateParked), 4'h1}, 32'h71, RespOkay,
                       "STATUS with the target parked and the run active");
      host.write_ok(RegRunCtrl, 32'h2);
      if (!seen[IrqDone]) wait_irq(32'h1 << IrqDone, "done after STOP", seen);
      foreach (write_count[word]) begin
        if (word >= longint'(OutputBase >> 5) && word < longint'(OutputLimit >> 5)) begin
          fail($sformatf("output word 0x%010h written after a ROTATE that decode refuses", word << 5
               ));
          break;
        end
      end
      $display("fault run %s: cause %0d at index %0d as expected, %0d cycles", dir, expected_cause,
               expected_index, cycle - start);
      return;
    end

    wait_irq(32'h7, "done", seen);
    if (seen[IrqFault0] || seen[IrqFault0+1]) begin
      logic [31:0] info;
      logic [31:0] addr;
      for (int c = 0; c < 2; c++) begin
        host.read_value(CtxBank[c] + CtxFaultInfo, info);
        host.read_value(CtxBank[c] + CtxFaultAddrLo, addr);
        if (info[31]) begin
          fail($sformatf(
               "context %0d faulted with cause %0d, FAULT_ADDR 0x%08h, in %s",
               c,
               info[3:0],
               addr,
               dir
               ));
        end
      end
      host.write_ok(RegRunCtrl, 32'h2);
      if (!seen[IrqDone]) wait_irq(32'h1 << IrqDone, "done after STOP", seen);
      return;
    end
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegSteps, expected_steps, '1, RespOkay, "STEPS at done");
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                       "no fault recorded");
    end
    foreach (checks[key]) begin
      if (!checks[key].seen) begin
        if (missing++ < 8) begin
          fail($sformatf("no write of word 0x%010h for step %0d", (key >> 8) << 5, key & 8'hFF));
        end
      end
    end
    if (missing != 0) fail($sformatf("%0d expected store words never written", missing));
    if (references.size() != 0) check_figures();
    $display("run %s: %0d words checked, %0d differ, %0d cycles", dir, words_checked, words_differ,
             cycle - start);
    if (test_name == "busy") begin
      $display("busy: rotation writes held back in %0d cycles, longest stretch %0d cycles",
               rot_write_held, rot_held_longest);
      if (rot_write_held == 0) fail("the rotation unit's writes were never held back");
    end
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    host.idle();
    repeat (10) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Main

  initial begin
    int unsigned value;
    string case_args;
    string runs[$];
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    start_host();
    if (!$value$plusargs("case=%s", case_dir)) fail("no +case=DIR");
    else if (!$value$plusargs("case_args=%s", case_args)) fail("no +case_args");
    else begin
      make_case(case_args, "gen_rotate_case.py");
      if (errors == 0) begin
        int fd;
        string name;
        fd = $fopen({case_dir, "/runs.txt"}, "r");
        if (fd == 0) runs.push_back(".");
        else begin
          while ($fscanf(fd, "%s", name) == 1) runs.push_back(name);
          $fclose(fd);
        end
        foreach (runs[i]) begin
          if (i != 0) reset_block();
          u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
          run_case(runs[i]);
        end
      end
    end
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
