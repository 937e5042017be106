// Top-level testbench of fn_npu, one test per run chosen by +test=NAME
`timescale 1ns / 1ps

module tb_fn_npu;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  import "DPI-C" function longint fn_regs_header_offset(input string name);

  localparam int unsigned DefaultWatchdog = 2_000_000;

  localparam string TbName = "tb_fn_npu";

  string test_name = "regs";

  function automatic string run_label();
    return {" in test ", test_name};
  endfunction

  `include "npu_tb_harness.svh"
  `include "npu_tb_case.svh"

  // Every valid and ready output low, and the interrupt quiet, while reset is held
  bit reset_outputs_checked = 1'b0;
  function automatic bit outputs_quiet();
    return lite.rsp.aw_ready !== 1'b1 && lite.rsp.w_ready !== 1'b1 && lite.rsp.b_valid !== 1'b1 &&
        lite.rsp.ar_ready !== 1'b1 && lite.rsp.r_valid !== 1'b1 && lpr_req[0].ar_valid !== 1'b1 &&
        lpr_req[0].r_ready !== 1'b1 && lpr_req[1].ar_valid !== 1'b1 && lpr_req[1].r_ready !== 1'b1 &&
        lpw_req.aw_valid !== 1'b1 && lpw_req.w_valid !== 1'b1 && lpw_req.b_ready !== 1'b1 &&
        nm_req.ar_valid !== 1'b1 && nm_req.r_ready !== 1'b1 && irq !== 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time > 0) begin
      #0.1;
      if (!rst_n) begin
        reset_outputs_checked = 1'b1;
        if (!outputs_quiet()) begin
          fail($sformatf(
               {
                 "output high during reset: lite aw_ready %b w_ready %b b_valid %b ",
                 "ar_ready %b r_valid %b, lpr0 %b%b lpr1 %b%b lpw %b%b%b nm %b%b irq %b"
               },
               lite.rsp.aw_ready,
               lite.rsp.w_ready,
               lite.rsp.b_valid,
               lite.rsp.ar_ready,
               lite.rsp.r_valid,
               lpr_req[0].ar_valid,
               lpr_req[0].r_ready,
               lpr_req[1].ar_valid,
               lpr_req[1].r_ready,
               lpw_req.aw_valid,
               lpw_req.w_valid,
               lpw_req.b_ready,
               nm_req.ar_valid,
               nm_req.r_ready,
               irq
               ));
        end
      end
    end
  end

  // Register port handshakes stay put until taken
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              lite.rsp.aw_ready
          ) || $isunknown(
              lite.rsp.w_ready
          ) || $isunknown(
              lite.rsp.b_valid
          ) || $isunknown(
              lite.rsp.ar_ready
          ) || $isunknown(
              lite.rsp.r_valid
          ) || $isunknown(
              irq
          )) begin
        fail("register port output or interrupt unknown out of reset");
      end
    end
  end

  property p_hold_b;
    @(posedge clk) disable iff (!rst_n) lite.rsp.b_valid && !lite.req.b_ready |=>
        lite.rsp.b_valid && $stable(
        lite.rsp.b_resp
    );
  endproperty
  property p_hold_r;
    @(posedge clk) disable iff (!rst_n) lite.rsp.r_valid && !lite.req.r_ready |=>
        lite.rsp.r_valid && $stable(
        lite.rsp.r
    );
  endproperty
  a_hold_b :
  assert property (p_hold_b)
  else fail("B response dropped or changed before ready");
  a_hold_r :
  assert property (p_hold_r)
  else fail("R response dropped or changed before ready");

  // Register checks

  task automatic check_header();
    string names[$] = '{
        "ID",
        "VERSION",
        "RUN_CTRL",
        "RUN_CFG",
        "MAX_TOKENS",
        "EOS_ID",
        "HIST_BASE_LO",
        "HIST_BASE_HI",
        "HIST_SIZE_LOG2",
        "PROMPT_LEN",
        "COMMITTED",
        "GENERATED",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "CTX_ABORT",
        "PERF_CTRL",
        "LAST_RESTART",
        "CYCLES_LO",
        "CYCLES_HI",
        "MAC_BUSY_LO",
        "WEIGHTS_LO",
        "CB_READS_LO",
        "ACCEPTED",
        "REJECTED",
        "SQUASHES",
        "STEPS",
        "TREE_SHAPE",
        "CTX0",
        "CTX1",
        "PROG_BASE_LO",
        "PROG_BASE_HI",
        "PROG_LEN",
        "ARM",
        "LSIZE0",
        "LSIZE3",
        "KV_BASE_LO",
        "KV_BASE_HI",
        "KV_CAP_LOG2",
        "KV_SEED_LEN",
        "KV_LEN",
        "TB_WIN_BASE",
        "TB_WIN_LIMIT",
        "BASE2_LO",
        "BASE7_HI",
        "WDOG_LIMIT",
        "RETRY_BUDGET",
        "FAULT_INFO",
        "FAULT_ADDR_LO",
        "FAULT_ADDR_HI",
        "CTX_STATUS",
        "SQUASH_FAULTS",
        "ROT_N",
        "ROT_UPPER",
        "ROT_LOWER",
        "HMAT_UPPER",
        "HMAT_LOWER",
        "ID_VALUE",
        "VERSION_VALUE"
    };
    longint spec[$] = '{
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h034,
        'h038,
        'h03C,
        'h040,
        'h044,
        'h050,
        'h054,
        'h058,
        'h060,
        'h068,
        'h070,
        'h074,
        'h078,
        'h07C,
        'h0B0,
        'h200,
        'h400,
        'h000,
        'h004,
        'h008,
        'h00C,
        'h010,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h034,
        'h038,
        'h040,
        'h06C,
        'h070,
        'h074,
        'h078,
        'h07C,
        'h080,
        'h084,
        'h088,
        'h090,
        'h094,
        'h098,
        'h100,
        'h180,
        'h464E5055,
        'h00010000
    };
    foreach (names[i]) begin
      longint header = fn_regs_header_offset(names[i]);
      if (header != spec[i]) begin
        fail($sformatf(
             "register header gives %s = 0x%0h, specification 0x%0h", names[i], header, spec[i]));
      end
    end
  endtask

  task automatic check_reset_values(string when);
    host.read_expect(RegId, IdValue, '1, RespOkay, {"ID ", when});
    host.read_expect(RegVersion, VersionValue, '1, RespOkay, {"VERSION ", when});
    host.read_expect(RegRunCfg, 32'h10, '1, RespOkay, {"RUN_CFG ", when});
    host.read_expect(RegRunCtrl, 32'h0, '1, RespOkay, {"RUN_CTRL ", when});
    host.read_expect(RegCommitted, 32'h0, '1, RespOkay, {"COMMITTED ", when});
    host.read_expect(RegGenerated, 32'h0, '1, RespOkay, {"GENERATED ", when});
    host.read_expect(RegStatus, 32'h0, '1, RespOkay, {"STATUS ", when});
    host.read_expect(RegIrqStatus, 32'h0, '1, RespOkay, {"IRQ_STATUS ", when});
    host.read_expect(RegIrqEnable, 32'h0, '1, RespOkay, {"IRQ_ENABLE ", when});
    host.read_expect(RegCtxAbort, 32'h0, '1, RespOkay, {"CTX_ABORT ", when});
    host.read_expect(RegCyclesLo, 32'h0, '1, RespOkay, {"CYCLES_LO ", when});
    host.read_expect(RegAccepted, 32'h0, '1, RespOkay, {"ACCEPTED ", when});
    host.read_expect(RegRejected, 32'h0, '1, RespOkay, {"REJECTED ", when});
    host.read_expect(RegSquashes, 32'h0, '1, RespOkay, {"SQUASHES ", when});
    host.read_expect(RegSteps, 32'h0, '1, RespOkay, {"STEPS ", when});
    host.read_expect(RegTreeShape, TreeShapeReset, '1, RespOkay, {"TREE_SHAPE ", when});
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxArm, 32'h0, 32'hF, RespOkay, {"ARM ", when});
      host.read_expect(CtxBank[c] + CtxKvLen, 32'h0, '1, RespOkay, {"KV_LEN ", when});
      host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay, {
                       "FAULT_INFO valid ", when});
      host.read_expect(CtxBank[c] + CtxStatus, 32'h0, 32'h0003_FFFF, RespOkay, {"CTX_STATUS ", when
                       });
      host.read_expect(CtxBank[c] + CtxSquashFaults, 32'h0, '1, RespOkay, {"SQUASH_FAULTS ", when});
    end
  endtask

  logic [11:0] unmapped[$] = '{
      12'h048,
      12'h04C,
      12'h080,
      12'h100,
      12'h1FC,
      12'h600,
      12'hFFC,
      12'h23C,
      12'h28C,
      12'h29C,
      12'h2FC,
      12'h43C,
      12'h48C
  };

  task automatic test_regs();
    logic [31:0] value;
    bit met;
    resp_e resp;

    check_header();
    check_reset_values("after reset");

    // Global read-write registers
    host.write_ok(RegRunCfg, 32'h0000_00A1);
    host.read_expect(RegRunCfg, 32'h0000_00A1, 32'h0000_00F3, RespOkay, "RUN_CFG");
    host.write_ok(RegMaxTokens, 32'hDEAD_BEEF);
    host.read_expect(RegMaxTokens, 32'hDEAD_BEEF);
    host.write_ok(RegEosId, 32'h0001_2345);
    host.read_expect(RegEosId, 32'h0001_2345, 32'h0001_FFFF);
    host.write_ok(RegHistBaseLo, 32'h1234_5670);
    host.read_expect(RegHistBaseLo, 32'h1234_5670);
    host.write_ok(RegHistBaseHi, 32'h0000_00AB);
    host.read_expect(RegHistBaseHi, 32'h0000_00AB, 32'h0000_00FF);
    host.write_ok(RegHistSizeLog2, 32'd24);
    host.read_expect(RegHistSizeLog2, 32'd24, 32'h1F);
    host.write_ok(RegHistSizeLog2, 32'd6);
    host.read_expect(RegHistSizeLog2, 32'd6, 32'h1F);
    host.write_ok(RegPromptLen, 32'd17);
    host.read_expect(RegPromptLen, 32'd17);
    host.write_ok(RegPerfCtrl, 32'h3);
    host.read_expect(RegPerfCtrl, 32'h2, 32'h3, RespOkay, "PERF_CTRL clear reads 0");
    host.write_ok(RegPerfCtrl, 32'h0);

    // Write-only registers read zero
    host.read_expect(RegRunCtrl, 32'h0);
    host.read_expect(RegCtxAbort, 32'h0);

    // Refused writes change nothing
    host.write_expect(RegId, 32'h0, RespSlverr, '1, "read-only ID");
    host.write_expect(RegVersion, 32'h0, RespSlverr, '1, "read-only VERSION");
    host.write_expect(RegCommitted, 32'h5, RespSlverr, '1, "read-only COMMITTED");
    host.write_expect(RegGenerated, 32'h5, RespSlverr, '1, "read-only GENERATED");
    host.write_expect(RegStatus, 32'h3, RespSlverr, '1, "read-only STATUS");
    host.write_expect(RegLastRestart, 32'h3, RespSlverr, '1, "read-only LAST_RESTART");
    host.write_expect(RegCyclesLo, 32'h3, RespSlverr, '1, "read-only CYCLES_LO");
    host.write_expect(RegSteps, 32'h3, RespSlverr, '1, "read-only STEPS");
    host.write_expect(CtxBank[0] + CtxKvLen, 32'h3, RespSlverr, '1, "read-only KV_LEN");
    host.write_expect(CtxBank[1] + CtxFaultInfo, 32'h3, RespSlverr, '1, "read-only FAULT_INFO");
    host.write_expect(CtxBank[1] + CtxStatus, 32'h3, RespSlverr, '1, "read-only CTX_STATUS");
    host.write_expect(CtxBank[0] + CtxSquashFaults, 32'h3, RespSlverr, '1,
                      "read-only SQUASH_FAULTS");
    host.read_expect(RegId, IdValue);
    host.read_expect(RegCommitted, 32'h0);

    foreach (unmapped[i]) begin
      host.write_expect(unmapped[i], 32'hFFFF_FFFF, RespSlverr, '1, "unmapped");
      host.read_expect(unmapped[i], 32'h0, '1, RespSlverr, "unmapped");
    end

    host.write_ok(RegIrqEnable, 32'h0000_0055);
    host.write_expect(RegIrqEnable, 32'h0000_00AA, RespSlverr, 4'b0011, "partial strobe");
    host.write_expect(RegIrqEnable, 32'h0000_00AA, RespSlverr, 4'b0001, "partial strobe");
    host.write_expect(RegIrqEnable, 32'h0000_00AA, RespSlverr, 4'b0000, "empty strobe");
    host.read_expect(RegIrqEnable, 32'h0000_0055, 32'hFF, RespOkay, "after refused writes");

    host.write_ok(RegRunCfg, 32'h0000_0010);
    host.write_ok(RegRunCfg, 32'h0000_0013);
    host.read_expect(RegRunCfg, 32'h0000_0013, 32'hF3, RespOkay, "RUN_CFG tree mode");
    host.write_ok(RegRunCfg, 32'h0000_0010);
    host.write_expect(RegRunCfg, 32'h0000_0001, RespSlverr, '1, "depth 0");
    host.read_expect(RegRunCfg, 32'h0000_0010, 32'hF3, RespOkay, "after refused RUN_CFG");
    host.write_expect(RegHistSizeLog2, 32'd5, RespSlverr, '1, "HIST_SIZE_LOG2 5");
    host.write_expect(RegHistSizeLog2, 32'd25, RespSlverr, '1, "HIST_SIZE_LOG2 25");
    host.read_expect(RegHistSizeLog2, 32'd6, 32'h1F, RespOkay, "after refused HIST_SIZE_LOG2");
    host.write_expect(RegPromptLen, 32'd0, RespSlverr, '1, "PROMPT_LEN 0");
    host.read_expect(RegPromptLen, 32'd17, '1, RespOkay, "after refused PROMPT_LEN");
    for (int c = 0; c < 2; c++) begin
      host.write_expect(CtxBank[c] + CtxKvCapLog2, 32'd5, RespSlverr, '1, "KV_CAP_LOG2 5");
      host.write_expect(CtxBank[c] + CtxKvCapLog2, 32'd14, RespSlverr, '1, "KV_CAP_LOG2 14");
      host.write_expect(CtxBank[c] + CtxProgLen, 32'd0, RespSlverr, '1, "PROG_LEN 0");
      host.write_expect(CtxBank[c] + CtxProgLen, 32'd1025, RespSlverr, '1, "PROG_LEN 1025");
    end

    // Same-cycle write and read: the write goes first
    host.write_ok(RegIrqEnable, 32'h0000_0000);
    same_cycle_write_read(RegIrqEnable, 32'h0000_00C3, value);
    if (value[7:0] !== 8'hC3) fail($sformatf("same-cycle read gave 0x%08h, expected 0xC3", value));
    host.write_ok(RegIrqEnable, 32'h0000_0000);

    // Arm of a layer size while idle is taken at once
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(CtxBank[0] + CtxLsize0, 32'h0001_2345);
    host.write_ok(CtxBank[0] + CtxArm, 32'h1);
    host.poll(CtxBank[0] + CtxArm, 32'h1, 32'h0, 200, met);
    if (!met) fail("arm of a layer size while idle still pending");
    host.read_expect(CtxBank[0] + CtxLsize0, 32'h0001_2345, 32'h0003_FFFF, RespOkay, "LSIZE0");
    host.read_expect(RegIrqStatus, 32'h1 << IrqArmTaken0, 32'hFF, RespOkay, "arm taken 0");
    if (irq !== 1'b0) fail("interrupt raised while its enable is clear");
    host.write_ok(RegIrqEnable, 32'h1 << IrqArmTaken0);
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) fail("arm-taken interrupt not raised once enabled");
    host.write_ok(RegIrqStatus, 32'h0);
    host.read_expect(RegIrqStatus, 32'h1 << IrqArmTaken0, 32'hFF, RespOkay, "write 0 keeps bit");
    host.write_ok(RegIrqStatus, 32'h1 << IrqArmTaken0);
    repeat (4) @(posedge clk);
    host.read_expect(RegIrqStatus, 32'h0, 32'hFF, RespOkay, "after clear");
    if (irq !== 1'b0) fail("interrupt still high after clear");
    host.write_ok(RegIrqEnable, 32'h0);

    // Shadow writes while an arm with a program is pending. The memory is made
    // slow so the load cannot finish under the test.
    u_lpddr.set_latency(100000, 0);
    host.write_ok(CtxBank[1] + CtxProgBaseLo, 32'h0010_0000);
    host.write_ok(CtxBank[1] + CtxProgBaseHi, 32'h0);
    host.write_ok(CtxBank[1] + CtxProgLen, 32'd4);
    host.write_ok(CtxBank[1] + CtxArm, 32'h1);
    host.read_expect(CtxBank[1] + CtxArm, 32'h1, 32'h1, RespOkay, "pending after arm");
    host.write_expect(CtxBank[1] + CtxLsize0, 32'h7, RespSlverr, '1, "layer write while pending");
    host.write_expect(CtxBank[1] + CtxKvBaseLo, 32'h0, RespSlverr, '1, "step write while pending");
    host.write_expect(CtxBank[1] + CtxProgLen, 32'd8, RespSlverr, '1,
                      "program write while pending");
    host.write_expect(CtxBank[1] + CtxArm, 32'h1, RespSlverr, '1, "ARM while pending");
    host.write_expect(CtxBank[1] + CtxWdogLimit, 32'd5000, RespOkay, '1, "direct while pending");
    host.read_expect(CtxBank[1] + CtxWdogLimit, 32'd5000);
    host.write_expect(CtxBank[0] + CtxLsize0, 32'h7, RespOkay, '1, "other context while pending");
    host.read_expect(CtxBank[1] + CtxArm, 32'h1, 32'h1, RespOkay, "still pending");
  endtask

  task automatic same_cycle_write_read(logic [11:0] addr, logic [31:0] data,
                                       output logic [31:0] read_data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit ar_done = 1'b0;
    bit b_done = 1'b0;
    bit r_done = 1'b0;
    int waited = 0;
    host.lock();
    @(posedge clk);
    lite.req.aw.addr  <= addr;
    lite.req.aw_valid <= 1'b1;
    lite.req.w.data   <= data;
    lite.req.w.strb   <= 4'hF;
    lite.req.w_valid  <= 1'b1;
    lite.req.ar.addr  <= addr;
    lite.req.ar_valid <= 1'b1;
    lite.req.b_ready  <= 1'b1;
    lite.req.r_ready  <= 1'b1;
    while (!(aw_done && w_done && ar_done && b_done && r_done) && waited < 1000) begin
      @(posedge clk);
      waited++;
      if (lite.req.aw_valid && lite.rsp.aw_ready) begin
        aw_done = 1'b1;
        lite.req.aw_valid <= 1'b0;
      end
      if (lite.req.w_valid && lite.rsp.w_ready) begin
        w_done = 1'b1;
        lite.req.w_valid <= 1'b0;
      end
      if (lite.req.ar_valid && lite.rsp.ar_ready) begin
        ar_done = 1'b1;
        lite.req.ar_valid <= 1'b0;
      end
      if (lite.rsp.b_valid && !b_done) begin
        b_done = 1'b1;
        lite.req.b_ready <= 1'b0;
        if (lite.rsp.b_resp != RespOkay) fail("same-cycle write refused");
      end
      if (lite.rsp.r_valid && !r_done) begin
        r_done = 1'b1;
        lite.req.r_ready <= 1'b0;
        read_data = lite.rsp.r.data;
      end
    end
    if (waited >= 1000) fail("same-cycle write and read not answered");
    host.idle();
  endtask

  // Reset in mid-traffic, then a register read in the first cycle after it

  task automatic background_traffic();
    forever begin
      host.write_ok(RegMaxTokens, $urandom);
      host.read_expect(RegId, IdValue);
      host.write_ok(RegIrqEnable, 32'h0000_00FF);
    end
  endtask

  task automatic test_reset();
    int edges;
    bit accepted;
    logic [31:0] data;
    for (int round = 0; round < 4; round++) begin
      // Traffic, with a program load in flight on the memory side
      u_lpddr.set_latency(60, 20);
      host.write_ok(CtxBank[0] + CtxProgBaseLo, 32'h0020_0000);
      host.write_ok(CtxBank[0] + CtxProgLen, 32'd64);
      host.write_ok(CtxBank[0] + CtxArm, 32'h1);
      fork
        background_traffic();
      join_none
      repeat ($urandom_range(40, 5)) @(posedge clk);
      #($urandom_range(900, 100) / 1000.0);
      rst_n = 1'b0;
      disable fork;
      host.idle();
      repeat ($urandom_range(12, 3)) @(posedge clk);

      // Release between edges with a read already presented
      #0.4;
      rst_n = 1'b1;
      lite.req.ar.addr  <= RegId;
      lite.req.ar.prot  <= '0;
      lite.req.ar_valid <= 1'b1;
      edges = 0;
      accepted = 1'b0;
      while (!accepted && edges < 20) begin
        @(posedge clk);
        edges++;
        accepted = lite.rsp.ar_ready;
      end
      lite.req.ar_valid <= 1'b0;
      if (!accepted) fail("register read after reset never accepted");
      else if (edges != 3) begin
        fail($sformatf("first register read after reset taken on edge %0d, expected edge 3", edges
             ));
      end
      lite.req.r_ready <= 1'b1;
      edges = 0;
      do begin
        @(posedge clk);
        edges++;
      end while (!lite.rsp.r_valid && edges < 100);
      lite.req.r_ready <= 1'b0;
      if (!lite.rsp.r_valid) fail("first register read after reset has no response");
      else if (lite.rsp.r.data !== IdValue || lite.rsp.r.resp != RespOkay) begin
        fail($sformatf(
             "first register read after reset gave 0x%08h, %s",
             lite.rsp.r.data,
             lite.rsp.r.resp.name()
             ));
      end
      check_reset_values($sformatf("after reset %0d", round));
    end
    if (!reset_outputs_checked) fail("outputs were never checked during reset");
  endtask

  // Decoding runs

  int unsigned expected_committed;
  int unsigned expected_generated;
  int unsigned run_cycles = 3_000_000;
  logic [39:0] hist_base;
  int unsigned hist_size_log2;
  int unsigned spec_depth;
  int unsigned expected_tokens[$];
  int unsigned token_errors = 0;
  int unsigned tokens_seen = 0;
  int unsigned run_mode = 0;
  int expected_accepted = -1;
  int expected_rejected = -1;
  int expected_squashes = -1;
  int expected_steps = -1;
  int fault_ctx = -1;
  int fault_cause = -1;
  int fault_index = -1;

  // KV_LEN of each context right after START, and position and token count of the draft's first
  // step, where the case gives them (-1 otherwise)
  int start_kv[2] = '{-1, -1};
  int first_draft_position = -1;
  int first_draft_tokens = -1;

  // Stochastic cases: the chance that draft and target sample alike, a token and over the run
  bit stochastic = 1'b0;
  real coupling_mean = -1.0;
  int unsigned coupling_positions = 0;
  real coupling_expected = -1.0;
  real coupling_spread = 0.0;
  int unsigned coupling_drafted = 0;

  // Value rings watched for reads of rejected entries: ctx, base, capacity, head_dim
  typedef struct {
    int ctx;
    logic [39:0] base;
    int unsigned capacity;
    int unsigned head_dim;
  } vring_t;
  vring_t vrings[$];
  bit slot_poisoned[int][int];

  task automatic load_case();
    int fd;
    string key;
    string path;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    load_images();
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/expect.txt"});
      return;
    end
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "committed": void'($fscanf(fd, "%d", expected_committed));
        "generated": void'($fscanf(fd, "%d", expected_generated));
        "cycles": void'($fscanf(fd, "%d", run_cycles));
        "mode": void'($fscanf(fd, "%d", run_mode));
        "accepted": void'($fscanf(fd, "%d", expected_accepted));
        "rejected": void'($fscanf(fd, "%d", expected_rejected));
        "squashes": void'($fscanf(fd, "%d", expected_squashes));
        "steps": void'($fscanf(fd, "%d", expected_steps));
        "depth": void'($fscanf(fd, "%d", spec_depth));
        "fault": void'($fscanf(fd, "%d %d %d", fault_ctx, fault_cause, fault_index));
        "start_kv": begin
          void'($fscanf(fd, "%d %d", a, b));
          start_kv[a] = int'(b);
        end
        "first_draft": void'($fscanf(fd, "%d %d", first_draft_position, first_draft_tokens));
        "sampling": begin
          stochastic = 1'b1;
          void'($fgets(path, fd));
        end
        "coupling": void'($fscanf(fd, "%f %d", coupling_mean, coupling_positions));
        "coupling_run":
        void'($fscanf(fd, "%f %f %d", coupling_expected, coupling_spread, coupling_drafted));
        "hist": void'($fscanf(fd, "%h %d", hist_base, hist_size_log2));
        "token": begin
          void'($fscanf(fd, "%d", a));
          expected_tokens.push_back(int'(a));
        end
        "vring": begin
          vring_t ring;
          void'($fscanf(fd, "%d %h %d %d", a, b, c, d));
          ring.ctx = int'(a);
          ring.base = b;
          ring.capacity = c;
          ring.head_dim = d;
          vrings.push_back(ring);
        end
        default: fail({"unknown key in expect.txt: ", key});
      endcase
    end
    $fclose(fd);
  endtask

  // Speculative token stream against target-only decoding, as the history is written
  typedef struct {
    logic [39:0] addr;
    int beats;
    bit history;
    lp_id_t id;
  } aw_seen_t;
  aw_seen_t aw_seen[$];
  lp_w_t w_pending[$];
  int w_beat = 0;
  int unsigned committed_seen = 0;
  longint unsigned parked_at = 0;
  int unsigned commits_after_park = 0;

  always @(posedge clk) begin
    if (rst_n && lpw_req.aw_valid && lpw_rsp.aw_ready) begin
      aw_seen_t entry;
      entry.addr = lpw_req.aw.addr;
      entry.beats = int'(lpw_req.aw.len) + 1;
      entry.history = lpw_req.aw.id.client == ClientHistory;
      entry.id = lpw_req.aw.id;
      aw_seen.push_back(entry);
    end
    // Write data may come ahead of its address, so beats wait here for their AW
    if (rst_n && lpw_req.w_valid && lpw_rsp.w_ready) w_pending.push_back(lpw_req.w);
    while (aw_seen.size() != 0 && w_pending.size() != 0) begin
      automatic lp_w_t beat = w_pending.pop_front();
      automatic logic [39:0] beat_addr = aw_seen[0].addr + w_beat * 32;
      for (int lane = 0; lane < 8; lane++) begin
        if (beat.strb[lane*4+:4] != 4'h0) begin
          automatic logic [39:0] entry_addr = beat_addr + lane * 4;
          if (aw_seen[0].history) begin
            check_history_entry(entry_addr, beat.data[lane*32+:32]);
            history_written[aw_seen[0].id] = int'((entry_addr - hist_base) >> 2) + 1;
          end else begin
            mark_written(entry_addr);
          end
        end
      end
      w_beat++;
      if (w_beat == aw_seen[0].beats) begin
        w_beat = 0;
        void'(aw_seen.pop_front());
      end
    end
  end

  // A token commit follows the target's END and the OKAY of the history write that holds its
  // tokens. COMMITTED also moves during the prompt steps, which commit no token, so the
  // commits are taken from GENERATED.
  int unsigned history_written[lp_id_t];
  int unsigned history_acked = 0;
  int commit_previous = -1;
  bit target_end_seen = 1'b0;
  bit active_before = 1'b0;
  logic [31:0] generated_before = '0;
  int unsigned commits_checked = 0;

  always @(posedge clk) begin
    if (rst_n && (test_name == "decode" || test_name == "nms_error" ||
                  test_name == "vector_window" || test_name == "reset_state")) begin
      if (lpw_rsp.b_valid && lpw_req.b_ready && history_written.exists(lpw_rsp.b.id)) begin
        if (lpw_rsp.b.resp == RespOkay && history_written[lpw_rsp.b.id] > history_acked) begin
          history_acked = history_written[lpw_rsp.b.id];
        end
        history_written.delete(lpw_rsp.b.id);
      end
      if (u_dut.end_valid && u_dut.end_ctx == 0) target_end_seen = 1'b1;
      if (active_before && u_dut.generated != generated_before) begin
        commits_checked++;
        // The history entries of a commit have had their OKAY, so the last one is the new
        // committed length. The commit of the prompt rejects nothing.
        if (commit_previous >= 0) poison_rejected(int'(committed_seen), commit_previous);
        commit_previous = int'(committed_seen);

        // With the draft parked every target step is target-only and commits one token. The
        // first commit after the park may still come from a verify that was in flight.
        if (parked_at != 0) begin
          commits_after_park++;
          if (commits_after_park > 1 && u_dut.generated != generated_before + 1) begin
            fail($sformatf(
                 "commit of %0d tokens after the draft was parked",
                 u_dut.generated - generated_before
                 ));
          end
        end
        if (!target_end_seen) begin
          fail($sformatf("commit of %0d before the target's END", u_dut.committed));
        end
        if (history_acked < u_dut.committed + 1) begin
          fail($sformatf(
               "commit of %0d while only %0d history entries have had OKAY",
               u_dut.committed,
               history_acked
               ));
        end
        target_end_seen = 1'b0;
      end
      active_before = u_dut.run_active;
      generated_before = u_dut.generated;
    end
  end

  function automatic void check_history_entry(logic [39:0] addr, logic [31:0] value);
    longint unsigned index = (addr - hist_base) >> 2;
    if (index < expected_tokens.size()) begin
      tokens_seen++;
      if (value !== expected_tokens[index]) begin
        token_errors++;
        fail($sformatf(
             "history entry %0d is token %0d, target-only decoding gives %0d",
             index,
             value,
             expected_tokens[index]
             ));
      end
    end else begin
      fail($sformatf(
           "history entry %0d written past the expected %0d tokens", index, expected_tokens.size()
           ));
    end
    if (index > committed_seen) committed_seen = int'(index);
  endfunction

  // A verify of depth k from the committed length Lprev that commits up to entry L leaves
  // rejected entries at positions L to Lprev + k of the target's value rings.
  function automatic void poison_rejected(int committed, int previous);
    int verify_end = previous + spec_depth;
    foreach (vrings[r]) begin
      if (vrings[r].ctx != 0) continue;
      for (int p = committed; p <= verify_end; p++) slot_poisoned[r][p%vrings[r].capacity] = 1'b1;
    end
  endfunction

  function automatic void mark_written(logic [39:0] addr);
    foreach (vrings[r]) begin
      if (addr >= vrings[r].base && addr < vrings[r].base + vrings[r].capacity * vrings[r].head_dim)
          begin
        int slot = int'((addr - vrings[r].base) / vrings[r].head_dim);
        if (slot_poisoned.exists(r) && slot_poisoned[r].exists(slot)) begin
          slot_poisoned[r].delete(slot);
        end
      end
    end
  endfunction

  function automatic void check_kv_read(lp_ax_t ar);
    foreach (vrings[r]) begin
      logic [39:0] lo = ar.addr;
      logic [39:0] hi = ar.addr + (int'(ar.len) + 1) * 32;
      if (hi > vrings[r].base && lo < vrings[r].base + vrings[r].capacity * vrings[r].head_dim) begin
        for (logic [39:0] a = lo; a < hi; a += 32) begin
          int slot;
          if (a < vrings[r].base) continue;
          slot = int'((a - vrings[r].base) / vrings[r].head_dim);
          if (slot_poisoned.exists(r) && slot_poisoned[r].exists(slot)) begin
            fail($sformatf("read of rejected value entry, ring %0d slot %0d at 0x%010h", r, slot, a
                 ));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && vrings.size() != 0) begin
      if (lpr_req[0].ar_valid && lpr_rsp[0].ar_ready && lpr_req[0].ar.id.client == ClientData) begin
        check_kv_read(lpr_req[0].ar);
      end
      if (lpr_req[1].ar_valid && lpr_rsp[1].ar_ready && lpr_req[1].ar.id.client == ClientData) begin
        check_kv_read(lpr_req[1].ar);
      end
    end
  end

  // Scratchpad tensors and KV rings against the model. The TB is followed through every
  // scratchpad write, and the words listed for a target step are compared at its END.
  typedef struct {
    int step;
    string name;
    logic [39:0] addr;
    logic [255:0] data;
    logic [31:0] mask;
  } word_check_t;
  word_check_t tensor_checks[$];
  word_check_t kv_checks[$];
  logic [255:0] tb_shadow[int];
  int unsigned target_steps = 0;
  int unsigned tensor_words = 0;
  int unsigned tensor_errors = 0;

  task automatic load_checks(string file, bit with_step, ref word_check_t checks[$]);
    int fd;
    word_check_t entry;
    fd = $fopen({case_dir, "/", file}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/", file});
      return;
    end
    entry.step = 0;
    entry.name = "kv";
    forever begin
      if (with_step) begin
        if ($fscanf(
                fd, "%d %s %h %h %h", entry.step, entry.name, entry.addr, entry.data, entry.mask
            ) != 5)
          break;
      end else if ($fscanf(fd, "%h %h %h", entry.addr, entry.data, entry.mask) != 3) begin
        break;
      end
      checks.push_back(entry);
    end
    $fclose(fd);
  endtask

  function automatic logic [255:0] byte_mask(logic [31:0] mask);
    logic [255:0] bits = '0;
    for (int b = 0; b < 32; b++) bits[b*8+:8] = {8{mask[b]}};
    return bits;
  endfunction

  function automatic bit word_differs(word_check_t check, logic [255:0] seen);
    logic [255:0] bits = byte_mask(check.mask);
    return ((seen ^ check.data) & bits) != '0 || $isunknown(seen & bits);
  endfunction

  function automatic void check_step_tensors();
    int step_errors = 0;
    while (tensor_checks.size() != 0 && tensor_checks[0].step == int'(target_steps)) begin
      word_check_t check = tensor_checks.pop_front();
      logic [255:0] seen = tb_shadow.exists(int'(check.addr)) ? tb_shadow[int'(check.addr)] : 'x;
      tensor_words++;
      if (word_differs(check, seen)) begin
        tensor_errors++;
        if (step_errors++ < 8) begin
          fail($sformatf(
               "step %0d tensor %s TB word 0x%04h is %h, model %h (byte mask %h)",
               target_steps,
               check.name,
               check.addr,
               seen,
               check.data,
               check.mask
               ));
        end
      end
    end
    $display("target step %0d ended at cycle %0d, %0d tensor words differ", target_steps, cycle,
             step_errors);
    target_steps++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (test_name == "decode" || test_name == "vector_window" ||
                  test_name == "reset_state")) begin
      for (int lane = 0; lane < fn_pkg::NumSpadLanes; lane++) begin
        if (u_dut.spad_req_valid[lane] && u_dut.spad_req_ready[lane] &&
            u_dut.spad_req[lane].write && u_dut.spad_req[lane].addr < fn_pkg::SpadWbBase) begin
          tb_shadow[int'(u_dut.spad_req[lane].addr)] = u_dut.spad_req[lane].wdata;
        end
      end
      if (u_dut.end_valid && u_dut.end_ctx == 0) check_step_tensors();
    end
  end

  task automatic check_kv_rings();
    int differ = 0;
    foreach (kv_checks[i]) begin
      logic [255:0] seen = u_lpddr.read_word(kv_checks[i].addr);
      if (word_differs(kv_checks[i], seen)) begin
        if (differ++ < 8) begin
          fail($sformatf(
               "KV word at 0x%010h is %h, model %h (byte mask %h)",
               kv_checks[i].addr,
               seen,
               kv_checks[i].data,
               kv_checks[i].mask
               ));
        end
      end
    end
    if (differ != 0) fail($sformatf("%0d KV words differ from the model", differ));
  endtask

  task automatic prepare_case(output bit ok);
    string case_args;
    ok = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("decoding test without +case=DIR");
      return;
    end
    if ($value$plusargs("case_args=%s", case_args)) begin
      make_case(case_args);
      if (errors != 0) return;
    end
    load_case();
    u_monitor.load_case(case_dir);
    ok = errors == 0;
  endtask

  task automatic show_fault(int c);
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    host.read_value(CtxBank[c] + CtxFaultInfo, info);
    host.read_value(CtxBank[c] + CtxFaultAddrLo, addr_lo);
    host.read_value(CtxBank[c] + CtxFaultAddrHi, addr_hi);
    $display("context %0d fault: cause %0d, epoch %0d, address 0x%02h_%08h", c, info[3:0],
             info[15:8], addr_hi[7:0], addr_lo);
  endtask

  // ACCEPTED, REJECTED, SQUASHES and STEPS against the run model, where it gives them
  task automatic check_run_counters();
    logic [31:0] accepted;
    logic [31:0] rejected;
    logic [31:0] squashes;
    logic [31:0] steps;
    host.read_value(RegAccepted, accepted);
    host.read_value(RegRejected, rejected);
    host.read_value(RegSquashes, squashes);
    host.read_value(RegSteps, steps);
    $display("MEASURE accepted %0d", accepted);
    $display("MEASURE rejected %0d", rejected);
    $display("MEASURE squashes %0d", squashes);
    $display("MEASURE steps %0d", steps);
    if (accepted + rejected != 0) begin
      $display("MEASURE acceptance_rate %0.3f", real'(accepted) / real'(accepted + rejected));
    end
    if (expected_accepted >= 0 && accepted != expected_accepted) begin
      fail($sformatf("ACCEPTED %0d, the run model gives %0d", accepted, expected_accepted));
    end
    if (expected_rejected >= 0 && rejected != expected_rejected) begin
      fail($sformatf("REJECTED %0d, the run model gives %0d", rejected, expected_rejected));
    end
    if (expected_squashes >= 0 && squashes != expected_squashes) begin
      fail($sformatf("SQUASHES %0d, the run model gives %0d", squashes, expected_squashes));
    end
    if (expected_steps >= 0 && steps != expected_steps) begin
      fail($sformatf("STEPS %0d, the run model gives %0d", steps, expected_steps));
    end
    if (stochastic && run_mode == 1 && coupling_expected < 0.0) begin
      fail("a sequential stochastic case without the coupling's expectation");
    end
    if (coupling_mean >= 0.0) check_coupling(accepted, rejected);
  endtask

  // The accepted drafts of a stochastic run beside the coupling of the two models' samples. A
  // count more than four standard deviations and one draft from the coupling's expectation
  // means that the race does not sample the model's distributions.
  task automatic check_coupling(int unsigned accepted, int unsigned rejected);
    $display("MEASURE coupling %0.4f a token over %0d positions (model)", coupling_mean,
             coupling_positions);
    if (coupling_expected < 0.0) return;
    $display(
        "MEASURE acceptance %0.3f measured, %0.3f expected from the coupling (%0.2f of %0d drafts, standard deviation %0.2f)",
        accepted + rejected == 0 ? 0.0 : real'(accepted) / real'(accepted + rejected),
        coupling_expected / real'(coupling_drafted), coupling_expected, coupling_drafted,
        coupling_spread);
    if (accepted + rejected != coupling_drafted) begin
      fail($sformatf(
           "%0d drafts verified, the coupling counts %0d", accepted + rejected, coupling_drafted));
    end
    if ((real'(accepted) - coupling_expected) ** 2 > (4.0 * coupling_spread + 1.0) ** 2) begin
      fail($sformatf(
           "%0d drafts accepted, the coupling expects %0.2f with standard deviation %0.2f",
           accepted,
           coupling_expected,
           coupling_spread
           ));
    end
  endtask

  // First draft launch of the run
  int draft_launches = 0;
  int draft_position = -1;
  int draft_tokens = -1;

  always @(posedge clk) begin
    if (rst_n && u_dut.launch_valid && u_dut.launch_ready && u_dut.launch.ctx == 1'b1) begin
      if (draft_launches == 0) begin
        draft_position = int'(u_dut.launch.step.position);
        draft_tokens   = int'(u_dut.launch.step.tokens);
      end
      draft_launches++;
    end
  end

  task automatic check_start_lengths();
    for (int c = 0; c < 2; c++) begin
      if (start_kv[c] >= 0) begin
        host.read_expect(CtxBank[c] + CtxKvLen, start_kv[c], '1, RespOkay, $sformatf(
                         "KV_LEN %0d right after START", c));
      end
    end
  endtask

  task automatic check_first_draft();
    if (first_draft_position < 0) return;
    if (draft_launches == 0) begin
      fail("no draft step launched");
    end else if (draft_position != first_draft_position || draft_tokens != first_draft_tokens) begin
      fail($sformatf(
           "first draft step at position %0d with %0d tokens, the run model gives %0d and %0d",
           draft_position,
           draft_tokens,
           first_draft_position,
           first_draft_tokens
           ));
    end
  endtask

  task automatic test_decode();
    logic [31:0] seen;
    logic [31:0] status;
    bit raised;
    bit done = 1'b0;
    bit ok;
    longint unsigned start;
    prepare_case(ok);
    if (!ok) return;
    load_checks("tensors.txt", 1'b1, tensor_checks);
    load_checks("kv.txt", 1'b0, kv_checks);
    if (tensor_checks.size() == 0 || kv_checks.size() == 0) fail("no tensor or KV checks in case");
    watchdog_limit = cycle + run_cycles + 100_000;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    host.write_ok(RegIrqEnable, 32'hFF);
    host.write_ok(RegRunCtrl, 32'h1 << 0);
    start = cycle;
    check_start_lengths();
    while (!done && cycle - start < run_cycles) begin
      host.service_irq(RegIrqStatus, int'(run_cycles), seen, raised);
      if (!raised) break;
      if (seen[IrqFault0] || seen[IrqFault0+1]) begin
        fail($sformatf("fault interrupt 0x%02h in a clean run", seen));
        for (int c = 0; c < 2; c++) if (seen[IrqFault0+c]) show_fault(c);
      end
      if (seen[IrqDone]) done = 1'b1;
    end
    if (!done) begin
      fail("run did not finish");
      return;
    end
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegStatus, 32'h2, 32'h773, RespOkay, "STATUS at done");
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                       "no fault recorded (counters balanced at every END)");
    end
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from target-only decoding");
    end
    if (tokens_seen == 0) fail("no history write seen");
    check_kv_rings();
    if (commits_checked == 0 || commits_checked > expected_generated) begin
      fail($sformatf(
           "%0d commits seen for %0d generated tokens", commits_checked, expected_generated));
    end
    if (tensor_checks.size() != 0) begin
      fail($sformatf(
           "%0d tensor words of steps past %0d never checked", tensor_checks.size(), target_steps));
    end
    check_run_counters();
    check_first_draft();
    $display("decode: %0d target steps, %0d tensor words checked, %0d differ, %0d cycles",
             target_steps, tensor_words, tensor_errors, cycle - start);
  endtask


  // A draft read error on the NMS port while the target runs a step. The two contexts take
  // the tensor engine in turns, so their reads alternate, and a target step counts from its
  // first data read to its END. Once error_after NMS bursts have been accepted in such a step
  // and in the chosen phase (before the first commit for "prompt", after it for "verify"), the
  // next NMS burst gets the error.

  string error_phase = "prompt";
  resp_e error_resp = RespSlverr;
  int unsigned error_after = 200;
  int unsigned retry_budget = 1;
  bit error_armed = 1'b0;
  int unsigned eligible_bursts = 0;
  bit target_in_step = 1'b0;
  longint unsigned fault_seen_at = 0;
  int unsigned tokens_at_park = 0;
  int unsigned nms_after_park = 0;
  int unsigned nms_after_fault = 0;
  int unsigned draft_reads_after_park = 0;

  typedef struct {
    longint unsigned cycle;
    logic [39:0] addr;
    bit target_busy;
    int unsigned tokens;
  } nms_burst_t;
  nms_burst_t nms_log[$];

  function automatic bit in_error_phase();
    return error_phase == "prompt" ? tokens_seen == 0 : tokens_seen != 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && test_name == "nms_error") begin
      if (lpr_req[0].ar_valid && lpr_rsp[0].ar_ready && lpr_req[0].ar.id.client == ClientData) begin
        if (lpr_req[0].ar.id.ctx == 1'b0) target_in_step = 1'b1;
        else if (parked_at != 0) draft_reads_after_park++;
      end
      if (lpr_req[1].ar_valid && lpr_rsp[1].ar_ready && lpr_req[1].ar.id.client == ClientData) begin
        if (lpr_req[1].ar.id.ctx == 1'b0) target_in_step = 1'b1;
        else if (parked_at != 0) draft_reads_after_park++;
      end
      if (u_dut.end_valid && u_dut.end_ctx == 0) target_in_step = 1'b0;
      if (nm_req.ar_valid && nm_rsp.ar_ready) begin
        nms_burst_t entry;
        entry.cycle = cycle;
        entry.addr = nm_req.ar.addr;
        entry.target_busy = target_in_step;
        entry.tokens = tokens_seen;
        nms_log.push_back(entry);
        if (fault_seen_at != 0) nms_after_fault++;
        if (parked_at != 0) nms_after_park++;
        if (!error_armed && entry.target_busy && in_error_phase()) begin
          eligible_bursts++;
          if (eligible_bursts >= error_after) begin
            error_armed = 1'b1;
            u_nms.fail_next_bursts(error_resp, 1);
          end
        end
      end
    end
  end

  task automatic check_draft_fault();
    fn_mem_pkg::error_record_t failed;
    logic [31:0] info;
    logic [31:0] status;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    int cause = error_resp == RespSlverr ? CauseSlverr : CauseDecerr;
    int fault_epoch;
    int epoch;
    bit met;
    if (u_nms.rules.error_log.size() == 0) begin
      fail("draft fault without an injected NMS error");
      return;
    end
    failed = u_nms.rules.error_log[0];
    $display("MEASURE nms_error_burst 0x%010h", failed.addr);
    $display("MEASURE nms_error_cycle %0d", nms_log[failed.number].cycle);
    $display("MEASURE fault_interrupt_cycle %0d", fault_seen_at);
    if (!nms_log[failed.number].target_busy)
      fail("the failing NMS burst came outside a target step");
    if ((error_phase == "prompt") != (nms_log[failed.number].tokens == 0)) begin
      fail($sformatf(
           "the failing NMS burst came after %0d tokens, outside the %s phase",
           nms_log[failed.number].tokens,
           error_phase
           ));
    end
    host.read_value(CtxBank[1] + CtxFaultInfo, info);
    host.read_value(CtxBank[1] + CtxFaultAddrLo, addr_lo);
    host.read_value(CtxBank[1] + CtxFaultAddrHi, addr_hi);
    host.read_value(CtxBank[1] + CtxStatus, status);
    fault_epoch = int'(info[15:8]);
    epoch = int'(status[15:8]);
    $display("draft fault: FAULT_INFO 0x%08h, FAULT_ADDR 0x%02h_%08h, CTX_STATUS 0x%08h", info,
             addr_hi[7:0], addr_lo, status);
    if (!info[31] || int'(info[3:0]) != cause) begin
      fail($sformatf("draft FAULT_INFO 0x%08h, expected valid with cause %0d", info, cause));
    end
    if ({addr_hi[7:0], addr_lo} != failed.addr) begin
      fail($sformatf(
           "draft FAULT_ADDR 0x%02h_%08h, the failing burst was at 0x%010h",
           addr_hi[7:0],
           addr_lo,
           failed.addr
           ));
    end
    if (run_mode == 1 && (fault_epoch != 0 || epoch != 1)) begin
      fail($sformatf(
           "fault recorded in epoch %0d with the context at %0d, expected 0 and 1",
           fault_epoch,
           epoch
           ));
    end else if (((epoch - fault_epoch) & 8'hFF) == 0) begin
      fail($sformatf("context epoch %0d not past the fault's epoch %0d", epoch, fault_epoch));
    end
    host.read_expect(CtxBank[0] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                     "target FAULT_INFO after the draft's fault");
    if (retry_budget == 0) begin
      host.poll(RegStatus, 32'h700, StateParked << 8, 5000, met);
      if (!met) fail("draft not parked with RETRY_BUDGET 0");
      parked_at = cycle;
      tokens_at_park = tokens_seen;
      host.read_expect(CtxBank[1] + CtxStatus, StateParked, 32'h7, RespOkay, "CTX_STATUS parked");
    end
  endtask

  task automatic test_nms_error();
    string text;
    logic [31:0] seen;
    logic [31:0] seen_all = '0;
    bit raised;
    bit done = 1'b0;
    bit ok;
    longint unsigned start;
    longint unsigned limit;
    void'($value$plusargs("error_phase=%s", error_phase));
    if ($value$plusargs("error_resp=%s", text))
      error_resp = text == "decerr" ? RespDecerr : RespSlverr;
    void'($value$plusargs("error_after=%d", error_after));
    void'($value$plusargs("retry_budget=%d", retry_budget));
    prepare_case(ok);
    if (!ok) return;
    load_checks("kv.txt", 1'b0, kv_checks);

    // A faulted draft leaves the run target-only until its relaunch, so the counts depend on
    // timing. The exact copy of the target has no token rejected, and a draft parked in the
    // prompt never drafts.
    expected_accepted = retry_budget == 0 && error_phase == "prompt" ? 0 : -1;
    expected_rejected = 0;
    expected_squashes = -1;
    expected_steps = -1;
    // Two steps more than the run model's for the faulted step and its rerun
    limit = run_cycles + 800_000;
    watchdog_limit = cycle + limit + 100_000;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    host.write_ok(CtxBank[1] + CtxRetryBudget, retry_budget);
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(RegIrqEnable, 32'hFF);
    host.write_ok(RegRunCtrl, 32'h1 << 0);
    start = cycle;
    while (!done && cycle - start < limit) begin
      host.service_irq(RegIrqStatus, int'(limit), seen, raised);
      if (!raised) break;
      seen_all |= seen;
      if (seen[IrqFault1] && fault_seen_at == 0) begin
        fault_seen_at = cycle;
        check_draft_fault();
      end
      if (seen[IrqDone]) done = 1'b1;
    end
    if (!error_armed)
      fail($sformatf("no draft NMS burst in the %s phase while the target ran", error_phase));
    if (!done) begin
      fail("run did not finish");
      return;
    end
    $display("MEASURE irq_seen 0x%02h", seen_all[7:0]);
    if (fault_seen_at == 0) fail("no draft fault interrupt (IRQ bit 2)");
    if (seen_all[IrqFault0] || seen_all[IrqParked0]) begin
      fail($sformatf("target fault or park interrupt, IRQ bits seen 0x%02h", seen_all[7:0]));
    end
    if (seen_all[IrqParked1] != (retry_budget == 0)) begin
      fail($sformatf(
           "draft park interrupt %0b with RETRY_BUDGET %0d", seen_all[IrqParked1], retry_budget));
    end
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegStatus, 32'h2, 32'h73, RespOkay, "STATUS at done");
    host.read_expect(CtxBank[0] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                     "target FAULT_INFO at done");
    host.read_expect(CtxBank[0] + CtxStatus, 32'h0, 32'h0000_FF00, RespOkay,
                     "target epoch at done");
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from target-only decoding");
    end
    if (tokens_seen == 0) fail("no history write seen");
    if (kv_checks.size() != 0) check_kv_rings();
    if (retry_budget == 0) begin
      $display("MEASURE commits_after_park %0d", commits_after_park);
      if (nms_after_park != 0 || draft_reads_after_park != 0) begin
        fail($sformatf(
             "parked draft issued %0d NMS and %0d LPDDR data reads",
             nms_after_park,
             draft_reads_after_park
             ));
      end
      if (commits_after_park == 0 && expected_generated > tokens_at_park) begin
        fail("no token committed after the park");
      end
    end else begin
      $display("MEASURE nms_bursts_after_fault %0d", nms_after_fault);
      if (nms_after_fault == 0) fail("the draft never read the NMS again after its relaunch");
    end
    check_run_counters();
    $display("nms_error: %s in the %s phase, RETRY_BUDGET %0d, %0d cycles", error_resp.name(),
             error_phase, retry_budget, cycle - start);
  endtask

  // A VECTOR of the draft whose dest starts inside the draft's TB window and runs past its
  // limit (gen_case.py --bad-vector). Decode must fault the draft with cause 4 and the
  // instruction's index at every launch until RETRY_BUDGET is spent and the draft is parked,
  // while the target decodes on: its tokens, tensors and KV rings against the model.

  int unsigned vector_faults_seen = 0;
  int unsigned draft_reads_after_fault_park = 0;

  always @(posedge clk) begin
    if (rst_n && test_name == "vector_window" && parked_at != 0) begin
      if (lpr_req[0].ar_valid && lpr_rsp[0].ar_ready && lpr_req[0].ar.id.client == ClientData &&
          lpr_req[0].ar.id.ctx == 1'b1)
        draft_reads_after_fault_park++;
      if (lpr_req[1].ar_valid && lpr_rsp[1].ar_ready && lpr_req[1].ar.id.client == ClientData &&
          lpr_req[1].ar.id.ctx == 1'b1)
        draft_reads_after_fault_park++;
      if (nm_req.ar_valid && nm_rsp.ar_ready) draft_reads_after_fault_park++;
    end
  end

  task automatic check_vector_fault(string when);
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    host.read_value(CtxBank[fault_ctx] + CtxFaultInfo, info);
    host.read_value(CtxBank[fault_ctx] + CtxFaultAddrLo, addr_lo);
    host.read_value(CtxBank[fault_ctx] + CtxFaultAddrHi, addr_hi);
    $display("%s: FAULT_INFO 0x%08h, FAULT_ADDR 0x%02h_%08h", when, info, addr_hi[7:0], addr_lo);
    if (!info[31] || int'(info[3:0]) != fault_cause) begin
      fail($sformatf("%s: FAULT_INFO 0x%08h, expected valid with cause %0d", when, info, fault_cause
           ));
    end
    if ({addr_hi[7:0], addr_lo} != 40'(fault_index)) begin
      fail($sformatf(
           "%s: FAULT_ADDR 0x%02h_%08h, expected the VECTOR's index %0d",
           when,
           addr_hi[7:0],
           addr_lo,
           fault_index
           ));
    end
  endtask

  task automatic test_vector_window();
    logic [31:0] seen;
    logic [31:0] seen_all = '0;
    logic [31:0] info;
    bit raised;
    bit done = 1'b0;
    bit ok;
    bit met;
    longint unsigned start;
    longint unsigned limit;
    void'($value$plusargs("retry_budget=%d", retry_budget));
    prepare_case(ok);
    if (!ok) return;
    if (fault_ctx != 1 || fault_cause != 4 || fault_index < 0) begin
      fail($sformatf(
           "case expects fault %0d at %0d of context %0d, not a draft window fault",
           fault_cause,
           fault_index,
           fault_ctx
           ));
      return;
    end
    load_checks("tensors.txt", 1'b1, tensor_checks);
    load_checks("kv.txt", 1'b0, kv_checks);
    if (tensor_checks.size() == 0 || kv_checks.size() == 0) fail("no tensor or KV checks in case");
    limit = run_cycles + 800_000;
    watchdog_limit = cycle + limit + 100_000;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    host.write_ok(CtxBank[1] + CtxRetryBudget, retry_budget);
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(RegIrqEnable, 32'hFF);
    host.write_ok(RegRunCtrl, 32'h1 << 0);
    start = cycle;
    while (!done && cycle - start < limit) begin
      host.service_irq(RegIrqStatus, int'(limit), seen, raised);
      if (!raised) break;
      seen_all |= seen;
      if (seen[IrqFault1]) begin
        vector_faults_seen++;
        check_vector_fault($sformatf("draft fault at cycle %0d", cycle));
      end
      if (seen[IrqParked1] && parked_at == 0) begin
        parked_at = cycle;
        tokens_at_park = tokens_seen;
        host.read_expect(CtxBank[1] + CtxStatus, StateParked, 32'h7, RespOkay, "CTX_STATUS parked");
      end
      if (seen[IrqDone]) done = 1'b1;
    end
    if (!done) begin
      fail("run did not finish");
      return;
    end
    $display("MEASURE irq_seen 0x%02h", seen_all[7:0]);
    if (vector_faults_seen == 0) fail("no draft fault interrupt (IRQ bit 2)");
    if (parked_at == 0) fail("draft not parked after its faults (IRQ bit 4)");
    if (seen_all[IrqFault0] || seen_all[IrqParked0]) begin
      fail($sformatf("target fault or park interrupt, IRQ bits seen 0x%02h", seen_all[7:0]));
    end

    // One fault in each launch: the last one in the epoch RETRY_BUDGET, then the park
    check_vector_fault("draft at done");
    host.read_value(CtxBank[1] + CtxFaultInfo, info);
    if (int'(info[15:8]) != int'(retry_budget)) begin
      fail($sformatf(
           "last draft fault in epoch %0d, expected %0d (one fault each launch)",
           info[15:8],
           retry_budget
           ));
    end
    host.read_expect(CtxBank[1] + CtxStatus, StateParked | ((retry_budget + 1) << 8), 32'hFF07,
                     RespOkay, "draft parked in the epoch after its last fault");
    host.read_expect(RegStatus, 32'h402, 32'h773, RespOkay, "STATUS at done: draft parked");

    // The target ran on as in target-only decoding
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(CtxBank[0] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay,
                     "target FAULT_INFO at done");
    host.read_expect(CtxBank[0] + CtxStatus, 32'h0, 32'h0000_FF00, RespOkay,
                     "target epoch at done");
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from target-only decoding");
    end
    if (tokens_seen == 0) fail("no history write seen");
    check_kv_rings();
    if (tensor_checks.size() != 0) begin
      fail($sformatf(
           "%0d tensor words of steps past %0d never checked", tensor_checks.size(), target_steps));
    end
    $display("MEASURE draft_reads_after_park %0d", draft_reads_after_fault_park);
    if (draft_reads_after_fault_park != 0) fail("the parked draft read data");
    check_run_counters();
    $display(
        "vector_window: draft faulted at index %0d, RETRY_BUDGET %0d, %0d target steps, %0d tensor words checked, %0d differ, %0d cycles",
        fault_index, retry_budget, target_steps, tensor_words, tensor_errors, cycle - start);
  endtask

  // Reset from a random state (random-init=fn_npu starts every flop of fn_npu at a random
  // value). While reset is held every valid and ready output is low (checked above for every
  // test). From the release until the decoding case is set up the host only reads registers, so
  // no manager may start a transfer and the interrupt stays low. Every register must read its
  // reset value from the specification, as dv/model/fn_regs.py lists them, and a short case
  // must then decode as the model does.

  localparam int unsigned QuietCycles = 64;
  bit reset_quiet = 1'b0;
  int unsigned quiet_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && reset_quiet) begin
      quiet_cycles++;
      if (lpr_req[0].ar_valid !== 1'b0 || lpr_req[1].ar_valid !== 1'b0 ||
          lpw_req.aw_valid !== 1'b0 || lpw_req.w_valid !== 1'b0 || nm_req.ar_valid !== 1'b0 ||
          irq !== 1'b0) begin
        fail($sformatf(
             "request or interrupt after reset: lpr0 %b lpr1 %b lpw %b%b nm %b irq %b",
             lpr_req[0].ar_valid,
             lpr_req[1].ar_valid,
             lpw_req.aw_valid,
             lpw_req.w_valid,
             nm_req.ar_valid,
             irq
             ));
      end
    end
  end

  task automatic test_reset_state();
    string file;
    int fd;
    int status;
    int registers = 0;
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] data;
    string name;
    resp_e resp;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("reset_state without +case=DIR");
      return;
    end
    reset_quiet = 1'b1;

    // No access at all in the first cycles after the release
    if (lite.rsp.b_valid !== 1'b0 || lite.rsp.r_valid !== 1'b0) fail("response after reset");
    repeat (QuietCycles) @(posedge clk);
    if (lite.rsp.b_valid !== 1'b0 || lite.rsp.r_valid !== 1'b0) fail("response without access");

    // Every register against its reset value
    void'($system({"mkdir -p ", case_dir}));
    file   = {case_dir, "/reset.txt"};
    status = $system({"python3 dv/model/fn_regs.py ", file});
    if (status != 0) fail($sformatf("fn_regs.py exited with %0d", status));
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail({"cannot open ", file});
      return;
    end
    while ($fscanf(
        fd, "%h %h %s", addr, value, name
    ) == 3) begin
      host.read(addr, data, resp);
      registers++;
      if (resp != RespOkay) begin
        fail($sformatf("%s (0x%03h) after reset: response %s", name, addr, resp.name()));
      end else if (data !== value) begin
        fail($sformatf(
             "%s (0x%03h) after reset: 0x%08h, reset value 0x%08h", name, addr, data, value));
      end
    end
    $fclose(fd);
    $display("reset_state: %0d registers at their reset values, %0d quiet cycles", registers,
             quiet_cycles);
    if (registers < 200) fail($sformatf("only %0d registers in %s", registers, file));
    if (!reset_outputs_checked) fail("outputs were never checked during reset");
    reset_quiet = 1'b0;

    // Then a short case against the model
    test_decode();
  endtask

  // Main

  initial begin
    int unsigned value;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    start_host();
    case (test_name)
      "regs": test_regs();
      "reset": test_reset();
      "decode": test_decode();
      "nms_error": test_nms_error();
      "vector_window": test_vector_window();
      "reset_state": test_reset_state();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
