// Register port testbench: access rules, arming classes, program-set activation and counters

`timescale 1ns / 1ps

module tb_fn_regs;
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;

  `include "regs_tb_dut.svh"

  // Restart meter of the top level, whose result the register port shows as LAST_RESTART
  logic [NumCtx-1:0] meter_abort, meter_write_response, meter_squash_done, meter_first_issue;
  logic meter_valid;
  logic [15:0] meter_cycles;

  fn_restart_meter u_meter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (meter_abort),
      .write_response_i(meter_write_response),
      .squash_done_i   (meter_squash_done),
      .first_issue_i   (meter_first_issue),
      .restart_valid_o (meter_valid),
      .restart_cycles_o(meter_cycles)
  );

  // One squash at the meter: abort in step 0, write responses of the context in the given steps,
  // squash done and the first issue. A response after squash done and responses of the other
  // context must not move the origin.
  task automatic restart_case(int c, int responses[$], int done_step, int issue_step, int late_step,
                              bit other_responses);
    int origin = 0;
    for (int step = 0; step <= late_step; step++) begin
      @(negedge clk_i);
      meter_abort = '0;
      meter_write_response = '0;
      meter_squash_done = '0;
      meter_first_issue = '0;
      if (step == 0) meter_abort[c] = 1'b1;
      if (step inside {responses}) begin
        meter_write_response[c] = 1'b1;
        origin = step;
      end
      if (step == late_step && step > done_step) meter_write_response[c] = 1'b1;
      if (other_responses && step % 3 == 1) meter_write_response[1-c] = 1'b1;
      if (step == done_step) meter_squash_done[c] = 1'b1;
      if (step == issue_step) meter_first_issue[c] = 1'b1;
      if (step == issue_step + 1) begin
        check("restart measured", 64'(meter_valid), 64'd1);
        check($sformatf("restart of context %0d from step %0d to step %0d", c, origin, issue_step),
              64'(meter_cycles), 64'(issue_step - origin));
      end
    end
    @(negedge clk_i);
    meter_write_response = '0;
  endtask

  task automatic pulse(ref logic [NumCtx-1:0] signal, input int unsigned ctx);
    @(negedge clk_i);
    signal[ctx] = 1'b1;
    @(negedge clk_i);
    signal[ctx] = 1'b0;
  endtask

  function automatic reg_addr_t bank(input int unsigned ctx, input reg_addr_t offset);
    return (ctx == 0 ? CtxBankBase0 : CtxBankBase1) + offset;
  endfunction

  // Program load responder: accepts after a delay and finishes later
  logic load_error_next = 1'b0;
  prog_load_t [NumCtx-1:0] load_seen;
  int unsigned loads_accepted[NumCtx] = '{default: 0};
  int unsigned loads_done[NumCtx] = '{default: 0};
  logic [NumCtx-1:0] load_hold = '0;
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_loader
    initial begin
      prog_load_ready[ctx] = 1'b0;
      prog_load_done[ctx]  = 1'b0;
      prog_load_error[ctx] = 1'b0;
      forever begin
        @(negedge clk_i);
        if (rst_ni && prog_load_valid[ctx]) begin
          repeat ($urandom_range(0, 3)) @(negedge clk_i);
          while (load_hold[ctx]) @(negedge clk_i);
          prog_load_ready[ctx] = 1'b1;
          load_seen[ctx] = prog_load[ctx];
          @(negedge clk_i);
          prog_load_ready[ctx] = 1'b0;
          loads_accepted[ctx]++;
          repeat ($urandom_range(5, 30)) @(negedge clk_i);
          prog_load_done[ctx]  = 1'b1;
          prog_load_error[ctx] = load_error_next;
          @(negedge clk_i);
          prog_load_done[ctx]  = 1'b0;
          prog_load_error[ctx] = 1'b0;
          loads_done[ctx]++;
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "FAIL tb_fn_regs: watchdog");
  end

  logic [31:0] data;

  initial begin
    req = '0;
    layer_marker = '0;
    step_start = '0;
    bank_switch = '0;
    ctx_idle = '1;
    run_active = 1'b0;
    run_done = 1'b0;
    ctx_status = '0;
    token_commit = 1'b0;
    parked = '0;
    fault_valid = 1'b0;
    fault = '0;
    perf = '0;
    meter_abort = '0;
    meter_write_response = '0;
    meter_squash_done = '0;
    meter_first_issue = '0;
    repeat (3) @(negedge clk_i);

    // No ready while in reset
    req.ar_valid = 1'b1;
    req.aw_valid = 1'b1;
    req.w_valid  = 1'b1;
    repeat (2)
    @(posedge clk_i) begin
      check("ready in reset", 64'({rsp.ar_ready, rsp.aw_ready, rsp.w_ready}), 64'(0));
    end
    @(negedge clk_i);
    req = '0;
    rst_ni = 1'b1;

    // Access in the first cycle after reset
    req.ar_valid = 1'b1;
    req.ar.addr = RegId;
    req.r_ready = 1'b1;
    do @(posedge clk_i); while (!rsp.r_valid);
    check("first read after reset", 64'(rsp.r.data), 64'(IdValue));
    @(negedge clk_i);
    req = '0;

    // Identity and reset values
    read_check(RegVersion, VersionValue);
    read_check(RegRunCfg, 32'h10);
    read_check(RegHistSizeLog2, 32'd6);
    read_check(RegPromptLen, 32'd1);
    read_check(RegCommitted, 32'd1234);
    read_check(RegGenerated, 32'd56);
    read_check(bank(0, CtxKvCapLog2), 32'd6);
    read_check(bank(1, CtxTbWinLimit), 32'(TbWords));
    read_check(bank(1, CtxProgLen), 32'd1);
    read_check(RegLastRestart, 32'd0);
    read_check(RegSquashes, 32'd0);
    read_check(bank(0, CtxSquashFaults), 32'd0);
    read_check(bank(1, CtxSquashFaults), 32'd0);

    // Refused accesses
    read(12'h0F0, data, RespSlverr);
    write(12'h0F0, 32'h1, RespSlverr);
    write(RegId, 32'h1, RespSlverr);
    write(RegMaxTokens, 32'h55, RespSlverr, 4'h3);
    read_check(RegMaxTokens, 32'h0);
    write(RegRunCfg, 32'h02, RespSlverr);
    write(RegHistSizeLog2, 32'd5, RespSlverr);
    write(RegPromptLen, 32'd0, RespSlverr);
    write(bank(0, CtxKvCapLog2), 32'd14, RespSlverr);
    write(bank(0, CtxProgLen), 32'd1025, RespSlverr);
    write(bank(0, CtxProgBaseLo), 32'h10, RespSlverr);
    write(bank(0, CtxRotUpper), 32'h7, RespSlverr);

    // Run configuration, tree mode included
    write(RegRunCfg, 32'h0000_0013, RespOkay);
    read_check(RegRunCfg, 32'h13);
    check("tree mode", 64'(run_cfg.mode), 64'(ModeTree));
    write(RegRunCfg, 32'h0000_00F2, RespOkay);
    read_check(RegRunCfg, 32'hF2);
    check("run mode", 64'(run_cfg.mode), 64'(ModeParallel));
    check("run depth", 64'(run_cfg.depth), 64'd7);
    check("eos enable", 64'(run_cfg.eos_enable), 64'd1);

    // Stopped-only registers while running
    run_active = 1'b1;
    write(RegPromptLen, 32'd9, RespSlverr);
    write(bank(1, CtxKvSeedLen), 32'd9, RespSlverr);
    run_active = 1'b0;
    write(RegPromptLen, 32'd9, RespOkay);
    write(bank(1, CtxKvSeedLen), 32'd9, RespOkay);
    check("seed length", 64'(kv_seed_len[1]), 64'd9);

    // Direct registers hold across other traffic
    write(bank(0, CtxWdogLimit), 32'h1234, RespOkay);
    write(bank(0, CtxRetryBudget), 32'h5, RespOkay);
    write(RegMaxTokens, 32'd77, RespOkay);
    read_check(bank(0, CtxWdogLimit), 32'h1234);
    read_check(bank(0, CtxRetryBudget), 32'h5);
    read_check(bank(0, CtxWdogLimit), 32'h1234);
    read_check(bank(1, CtxKvSeedLen), 32'd9);
    read_check(bank(1, CtxKvSeedLen), 32'd9);
    check("watchdog limit port", 64'(wdog_limit[0]), 64'h1234);
    check("retry budget port", 64'(retry_budget[0]), 64'h5);
    check("seed length port", 64'(kv_seed_len[1]), 64'd9);

    // Idle context: an arm without program registers applies at once
    write(bank(0, CtxLayerSize0), 32'd512, RespOkay);
    write(bank(0, CtxKvBaseLo), 32'h0010_0000, RespOkay);
    check("shadow write not active", 64'(ctx_cfg[0].layer_size[0]), 64'd0);
    write(bank(0, CtxArm), 32'h1, RespOkay);
    repeat (2) @(negedge clk_i);
    check("idle arm layer size", 64'(ctx_cfg[0].layer_size[0]), 64'd512);
    check("idle arm kv base", 64'(ctx_cfg[0].kv_base), 64'h10_0000);
    read_check(bank(0, CtxArm), 32'b0100);

    // Running context: layer class at the marker, step class at step start
    ctx_idle[0] = 1'b0;
    write(bank(0, CtxLayerSize1), 32'd1792, RespOkay);
    write(bank(0, CtxKvCapLog2), 32'd10, RespOkay);
    write(bank(0, CtxArm), 32'h1, RespOkay);
    read_check(bank(0, CtxArm), 32'b0101);
    write(bank(0, CtxLayerSize1), 32'd7, RespSlverr);
    write(bank(0, CtxArm), 32'h1, RespSlverr);
    pulse(layer_marker, 0);
    @(negedge clk_i);
    check("layer size at marker", 64'(ctx_cfg[0].layer_size[1]), 64'd1792);
    check("kv capacity not at marker", 64'(ctx_cfg[0].kv_cap_log2), 64'd6);
    check("armed kv capacity ahead of activation", 64'(kv_cap_next[0]), 64'd10);
    read_check(bank(0, CtxArm), 32'b0101);
    pulse(step_start, 0);
    @(negedge clk_i);
    check("kv capacity at step start", 64'(ctx_cfg[0].kv_cap_log2), 64'd10);
    read_check(bank(0, CtxArm), 32'b0100);

    // Only fields written since the last arm are taken
    write(bank(0, CtxLayerSize0), 32'd640, RespOkay);
    write(bank(0, CtxArm), 32'h1, RespOkay);
    pulse(step_start, 0);
    @(negedge clk_i);
    check("re-armed layer size", 64'(ctx_cfg[0].layer_size[0]), 64'd640);
    check("untouched layer size", 64'(ctx_cfg[0].layer_size[1]), 64'd1792);
    check("untouched kv base", 64'(ctx_cfg[0].kv_base), 64'h10_0000);

    // Draft model switch: program, layer sizes and KV base apply together
    ctx_idle[1] = 1'b0;
    write(bank(1, CtxLayerSize0), 32'd256, RespOkay);
    write(bank(1, CtxArm), 32'h1, RespOkay);
    pulse(step_start, 1);
    write(bank(1, CtxProgBaseLo), 32'h0002_0000, RespOkay);
    write(bank(1, CtxProgLen), 32'd300, RespOkay);
    write(bank(1, CtxLayerSize0), 32'd128, RespOkay);
    write(bank(1, CtxKvBaseLo), 32'h0030_0000, RespOkay);
    load_hold[1] = 1'b1;
    write(bank(1, CtxArm), 32'h1, RespOkay);

    // A load still waiting for the DMA already reads as loading
    read_check(bank(1, CtxArm), 32'b1011);
    load_hold[1] = 1'b0;
    wait (loads_accepted[1] == 1);
    check("load base", 64'(load_seen[1].base), 64'h2_0000);
    check("load length", 64'(load_seen[1].length), 64'd300);
    pulse(layer_marker, 1);
    @(negedge clk_i);
    check("switch: no layer size at marker", 64'(ctx_cfg[1].layer_size[0]), 64'd256);
    pulse(step_start, 1);
    @(negedge clk_i);
    check("switch: no kv base before load", 64'(ctx_cfg[1].kv_base), 64'h0);
    wait (loads_done[1] == 1);
    pulse(layer_marker, 1);
    pulse(step_start, 1);
    @(negedge clk_i);
    check("switch: nothing without bank switch", 64'(ctx_cfg[1].layer_size[0]), 64'd256);
    read_check(bank(1, CtxArm), 32'b1001);
    @(negedge clk_i);
    step_start[1]  = 1'b1;
    bank_switch[1] = 1'b1;
    @(negedge clk_i);
    step_start[1]  = 1'b0;
    bank_switch[1] = 1'b0;
    @(negedge clk_i);
    check("switch: layer size", 64'(ctx_cfg[1].layer_size[0]), 64'd128);
    check("switch: kv base", 64'(ctx_cfg[1].kv_base), 64'h30_0000);
    read_check(bank(1, CtxArm), 32'b1000);

    // A failed load clears pending without activation and is recorded as a fault
    write(RegIrqStatus, 32'hFF, RespOkay);
    load_error_next = 1'b1;
    write(bank(1, CtxProgBaseLo), 32'h0004_0000, RespOkay);
    write(bank(1, CtxLayerSize2), 32'd99, RespOkay);
    write(bank(1, CtxArm), 32'h1, RespOkay);
    wait (loads_done[1] == 2);
    @(negedge clk_i);
    load_error_next = 1'b0;
    read_check(bank(1, CtxArm), 32'b1000);
    check("failed load: no activation", 64'(ctx_cfg[1].layer_size[2]), 64'd0);
    read_check(bank(1, CtxFaultInfo), 32'h8000_000A);
    read_check(bank(1, CtxFaultAddrLo), 32'h0004_0000);
    read(RegIrqStatus, data, RespOkay);
    check("failed load: fault irq", 64'(data[IrqFault1]), 64'd1);
    check("failed load: no arm taken", 64'(data[IrqArmTaken1]), 64'd0);
    write(RegIrqStatus, 32'hFF, RespOkay);

    // Interrupts: set wins over a clear in the same cycle
    write(RegIrqEnable, 32'h21, RespOkay);
    @(negedge clk_i);
    token_commit = 1'b1;
    @(negedge clk_i);
    token_commit = 1'b0;
    @(negedge clk_i);
    check("irq raised", 64'(irq), 64'd1);
    fork
      write(RegIrqStatus, 32'h20, RespOkay);
      begin
        @(posedge clk_i iff (rsp.aw_ready));
        @(negedge clk_i);
        token_commit = 1'b1;
        @(negedge clk_i);
        token_commit = 1'b0;
      end
    join
    read(RegIrqStatus, data, RespOkay);
    check("set beats clear", 64'(data[IrqToken]), 64'd1);
    write(RegIrqStatus, 32'hFF, RespOkay);
    @(negedge clk_i);
    check("irq cleared", 64'(irq), 64'd0);

    // Run done stays in STATUS after its interrupt is cleared, until the next run
    run_active = 1'b1;
    @(negedge clk_i);
    run_active = 1'b0;
    run_done   = 1'b1;
    @(negedge clk_i);
    run_done = 1'b0;
    write(RegIrqStatus, 32'hFF, RespOkay);
    read_check(RegStatus, 32'h2);
    run_active = 1'b1;
    @(negedge clk_i);
    @(negedge clk_i);
    read_check(RegStatus, 32'h1);
    run_active = 1'b0;
    @(negedge clk_i);
    read_check(RegStatus, 32'h0);

    // Faults are recorded per context
    @(negedge clk_i);
    fault_valid = 1'b1;
    fault.ctx   = 1'b1;
    fault.epoch = 8'h3C;
    fault.cause = FaultAxiSlverr;
    fault.addr  = 40'h12_3456_7880;
    @(negedge clk_i);
    fault_valid = 1'b0;
    read_check(bank(1, CtxFaultInfo), 32'h8000_3C0A);
    read_check(bank(1, CtxFaultAddrLo), 32'h3456_7880);
    read_check(bank(1, CtxFaultAddrHi), 32'h12);
    read_check(bank(0, CtxFaultInfo), 32'h0);
    read(RegIrqStatus, data, RespOkay);
    check("fault irq", 64'(data[IrqFault1]), 64'd1);

    // Counters: cycles while active, MAC busy, weights, low read captures high
    write(RegPerfCtrl, 32'h1, RespOkay);
    run_active = 1'b1;
    perf.mac_busy = 1'b1;
    perf.weights = 8'd128;
    repeat (100) @(negedge clk_i);
    run_active = 1'b0;
    perf = '0;
    @(negedge clk_i);
    @(negedge clk_i);
    read_check(RegMacBusyLo, 32'd100);
    read_check(RegMacBusyHi, 32'd0);
    read_check(RegWeightsLo, 32'd12800);
    // A netlist has no counter register by this name to force, so the wrap is
    // checked in RTL only
`ifndef FN_GATE_LEVEL
    @(negedge clk_i);
    force dut.u_perf.low_q[0] = 32'hFFFF_FFF0;
    @(negedge clk_i);
    release dut.u_perf.low_q[0];
    run_active = 1'b1;
    repeat (32) @(negedge clk_i);
    run_active = 1'b0;
    @(negedge clk_i);
    read(RegCyclesLo, data, RespOkay);
    check("cycles low after wrap", 64'(data), 64'd16);
    read_check(RegCyclesHi, 32'd1);
`endif

    // Restart latency is kept until the next one or a clear
    @(negedge clk_i);
    perf.restart_valid  = 1'b1;
    perf.restart_cycles = 16'd37;
    @(negedge clk_i);
    perf = '0;
    read_check(RegLastRestart, 32'd37);
    write(RegPerfCtrl, 32'h1, RespOkay);
    read_check(RegLastRestart, 32'd0);

    // Dropped faults count per context with no run and while frozen, saturate, and clear
    write(bank(1, CtxSquashFaults), 32'd5, RespSlverr);
    write(RegPerfCtrl, 32'h2, RespOkay);
    @(negedge clk_i);
    perf.squash_faults[0] = 3'd1;
    perf.squash_faults[1] = 3'd3;
    repeat (10) @(negedge clk_i);
    perf = '0;
    read_check(bank(0, CtxSquashFaults), 32'd10);
    read_check(bank(1, CtxSquashFaults), 32'd30);
    write(RegPerfCtrl, 32'h0, RespOkay);
    @(negedge clk_i);
    perf.squash_faults[0] = 3'd7;
    repeat (9360) @(negedge clk_i);
    perf = '0;
    read_check(bank(0, CtxSquashFaults), 32'd65530);
    @(negedge clk_i);
    perf.squash_faults[0] = 3'd7;
    repeat (2) @(negedge clk_i);
    perf = '0;
    read_check(bank(0, CtxSquashFaults), 32'd65535);
    read_check(bank(1, CtxSquashFaults), 32'd30);
    write(RegPerfCtrl, 32'h1, RespOkay);
    read_check(bank(0, CtxSquashFaults), 32'd0);
    read_check(bank(1, CtxSquashFaults), 32'd0);

    // Restart latency from the later of the abort and the last write response before squash done
    for (int c = 0; c < NumCtx; c++) begin
      restart_case(c, '{}, 4, 11, 40, 1);
      restart_case(c, '{2, 5}, 9, 20, 60, 0);
      restart_case(c, '{9}, 9, 10, 13, 1);
      restart_case(c, '{1, 3, 8}, 12, 14, 300, 1);
    end

    // CTX_STATUS fields from each context's status: state, epoch, bank, drained, queues empty
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_status_t status;
      status = '0;
      status.state = ctx_state_e'(3'd2 + 3'(ctx));
      status.epoch = epoch_t'(8'h5A + 8'(ctx));
      status.drained = ctx == 0;
      status.queue_empty = 4'(4'b1010 >> ctx);
      @(negedge clk_i);
      ctx_status[ctx] = status;
      read_check(bank(ctx, CtxStatus), {
                 9'd0,
                 status.queue_empty,
                 status.drained,
                 ctx == 0,
                 ctx == 1,
                 status.epoch,
                 5'd0,
                 status.state
                 });
      @(negedge clk_i);
      ctx_status[ctx] = '0;
    end

    // Run control pulses
    fork
      write(RegRunCtrl, 32'h1, RespOkay);
      begin
        wait (run_start);
        checks++;
      end
    join
    fork
      write(RegCtxAbort, 32'h2, RespOkay);
      begin
        wait (ctx_abort == 2'b10);
        checks++;
      end
    join

    // Shadow registers that no check above writes
    write(bank(0, CtxLayerSize3), 32'd3584, RespOkay);
    read_check(bank(0, CtxLayerSize3), 32'd3584);
    write(bank(1, CtxKvBaseHi), 32'h21, RespOkay);
    read_check(bank(1, CtxKvBaseHi), 32'h21);
    write(bank(1, CtxTbWinBase), 32'd4096, RespOkay);
    read_check(bank(1, CtxTbWinBase), 32'd4096);
    write(bank(0, CtxRotN), 32'd1792, RespOkay);
    read_check(bank(0, CtxRotN), 32'd1792);
    write(bank(1, CtxRotLower), 32'h0001_1B06, RespOkay);
    read_check(bank(1, CtxRotLower), 32'h0001_1B06);
    write(bank(1, CtxRotLower), 32'h0001_1B00, RespSlverr);
    read_check(bank(1, CtxRotLower), 32'h0001_1B06);

    if (errors == 0 && checks > 60) begin
      $display("%0d checks", checks);
      $display("PASS tb_fn_regs");
    end else begin
      $display("FAIL tb_fn_regs: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
