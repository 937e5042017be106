// Short target-only decode of fn_npu judged at its ports only, so it also runs on the netlist
`timescale 1ns / 1ps

module tb_fn_npu_gates;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  localparam longint unsigned DefaultWatchdog = 1_000_000;
  localparam string TbName = "tb_fn_npu_gates";

  function automatic string run_label();
    return "";
  endfunction

  `include "npu_tb_harness.svh"
  `include "npu_tb_case.svh"

  // Case

  int unsigned expected_committed;
  int unsigned expected_generated;
  int expected_run_counts[4];

  task automatic load_case();
    bit ok;
    load_images();
    read_expected_counts(expected_committed, expected_generated, expected_run_counts, ok);
    if (!ok) return;
    u_monitor.load_case(case_dir);
  endtask

  // Progress lines, every +progress=N cycles
  longint unsigned progress_period = 0;

  always @(posedge clk) begin
    if (progress_period != 0 && cycle % progress_period == 0) begin
      $display("PROGRESS cycle %0d: %0d target steps, %0d commits, %0d tokens", cycle,
               u_monitor.steps_seen[0], u_monitor.commits, u_monitor.tokens_checked);
    end
  end

  // Run

  task automatic run_case();
    string case_args;
    logic [31:0] seen;
    logic [31:0] value;
    bit raised;
    bit done = 1'b0;
    longint unsigned start;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR");
      return;
    end
    if ($value$plusargs("case_args=%s", case_args)) make_case(case_args);
    if (errors != 0) return;
    load_case();
    if (errors != 0) return;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    host.write_ok(RegIrqEnable, 32'h1F);
    host.write_ok(RegRunCtrl, 32'h1);
    start = cycle;
    while (!done) begin
      host.service_irq(RegIrqStatus, int'(watchdog_limit), seen, raised);
      if (!raised) break;
      for (int c = 0; c < 2; c++) begin
        if (seen[IrqFault0+c] || seen[IrqParked0+c]) begin
          host.read_value(CtxBank[c] + CtxFaultInfo, value);
          fail($sformatf(
               "context %0d fault or park, IRQ_STATUS 0x%02h, FAULT_INFO 0x%08h", c, seen, value));
          return;
        end
      end
      if (seen[IrqDone]) done = 1'b1;
    end
    if (!done) begin
      fail("run did not finish");
      return;
    end
    $display("%0d: run done after %0d cycles", cycle, cycle - start);

    // Results
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegStatus, 32'h2, 32'h3, RespOkay, "STATUS at done");
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                       "no fault recorded");
    end
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from target-only decoding");
    end
    if (u_monitor.tokens_checked != expected_generated) begin
      fail($sformatf(
           "monitor checked %0d tokens of %0d", u_monitor.tokens_checked, expected_generated));
    end
    host.read_value(RegCyclesLo, value);
    $display("MEASURE cycles %0d", cycle - start);
    $display("MEASURE cycles_register %0d", value);
  endtask

  initial begin
    int unsigned value;
    if ($value$plusargs("cycles=%d", value)) watchdog_limit = value;
    if ($value$plusargs("progress=%d", value)) progress_period = value;
    start_host();
    run_case();
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
