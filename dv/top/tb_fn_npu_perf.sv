// Top-level MAC busy run: one 8-token verify of a 1,024 x 4,096 W4 layer
`timescale 1ns / 1ps

module tb_fn_npu_perf;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  // Registers
  localparam logic [11:0] RegRunCtrl = 12'h008;
  localparam logic [11:0] RegCommitted = 12'h028;
  localparam logic [11:0] RegGenerated = 12'h02C;
  localparam logic [11:0] RegStatus = 12'h030;
  localparam logic [11:0] RegIrqStatus = 12'h034;
  localparam logic [11:0] RegIrqEnable = 12'h038;
  localparam logic [11:0] RegCyclesLo = 12'h050;
  localparam logic [11:0] RegMacBusyLo = 12'h058;
  localparam logic [11:0] RegSteps = 12'h07C;
  localparam logic [11:0] CtxBank[2] = '{12'h200, 12'h400};
  localparam logic [11:0] CtxFaultInfo = 12'h078;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault0 = 1;
  localparam int unsigned IrqFault1 = 2;

  // Memory conditions of the requirement: 400 ns is 154 cycles
  localparam int unsigned ReadLatency = 154;
  localparam int unsigned LatencySpread = 40;
  localparam int unsigned BackpressurePct = 10;

  localparam real MacBusyTarget = 0.85;
  localparam int unsigned NumRdPorts = 2;
  localparam int unsigned BeatBytes = LpDataW / 8;
  localparam int unsigned RunLimit = 400_000;
  localparam int unsigned DefaultWatchdog = 1_000_000;

  logic clk = 1'b0;
  // Reset starts high and falls before the first clock edge, so the asynchronous resets see an
  // edge also when the simulator starts every variable at 0 or 1
  logic rst_n = 1'b1;
  initial #0.1 rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DefaultWatchdog;
  int errors = 0;

  // 384 MHz
  always #1.302 clk = ~clk;

  fn_lite_if lite (.clk(clk));
  lp_rd_req_t lpr_req[NumRdPorts];
  lp_rd_rsp_t lpr_rsp[NumRdPorts];
  lp_wr_req_t lpw_req;
  lp_wr_rsp_t lpw_rsp;
  nm_rd_req_t nm_req;
  nm_rd_rsp_t nm_rsp;
  logic irq;

  assign lite.irq   = irq;
  assign lite.rst_n = rst_n;

  fn_npu u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_req_i    (lite.req),
      .s_axil_rsp_o    (lite.rsp),
      .m_axi_lpr0_req_o(lpr_req[0]),
      .m_axi_lpr0_rsp_i(lpr_rsp[0]),
      .m_axi_lpr1_req_o(lpr_req[1]),
      .m_axi_lpr1_rsp_i(lpr_rsp[1]),
      .m_axi_lpw_req_o (lpw_req),
      .m_axi_lpw_rsp_i (lpw_rsp),
      .m_axi_nm_req_o  (nm_req),
      .m_axi_nm_rsp_i  (nm_rsp),
      .irq_o           (irq)
  );

  fn_lpddr_model u_lpddr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd0_req_i(lpr_req[0]),
      .rd0_rsp_o(lpr_rsp[0]),
      .rd1_req_i(lpr_req[1]),
      .rd1_rsp_o(lpr_rsp[1]),
      .wr_req_i (lpw_req),
      .wr_rsp_o (lpw_rsp)
  );

  fn_nms_model u_nms (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .rd_req_i(nm_req),
      .rd_rsp_o(nm_rsp)
  );

  fn_npu_monitor u_monitor (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lite_req_i(lite.req),
      .lite_rsp_i(lite.rsp),
      .rd0_req_i (lpr_req[0]),
      .rd0_rsp_i (lpr_rsp[0]),
      .rd1_req_i (lpr_req[1]),
      .rd1_rsp_i (lpr_rsp[1]),
      .wr_req_i  (lpw_req),
      .wr_rsp_i  (lpw_rsp),
      .nm_req_i  (nm_req),
      .nm_rsp_i  (nm_rsp)
  );

  fn_host_bfm host;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("FAIL tb_fn_npu_perf: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Case

  string case_dir;
  int unsigned data_seed = 1;
  int unsigned expected_committed;
  int unsigned expected_generated;
  int unsigned expected_steps;
  longint unsigned expected_mac_cycles;
  addr_t weight_base;
  longint unsigned weight_bytes;
  addr_t output_base;
  longint unsigned output_bytes;

  task automatic make_case(output bit ok);
    int fd;
    int status;
    string command;
    string key;
    ok = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR for the generated case");
      return;
    end
    void'($value$plusargs("data_seed=%d", data_seed));
    command = $sformatf("python3 dv/model/gen_layer_case.py %s --seed %0d", case_dir, data_seed);
    status  = $system(command);
    if (status != 0) begin
      fail($sformatf("case generator exited with %0d", status));
      return;
    end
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
        default: fail({"unknown key in expect.txt: ", key});
      endcase
    end
    $fclose(fd);
    ok = weight_bytes != 0 && output_bytes != 0 && expected_mac_cycles != 0;
    if (!ok) fail("expect.txt lacks the stream, the output or the MAC cycles");
  endtask

  task automatic apply_host_writes();
    int fd;
    string kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] expected;
    bit met;
    fd = $fopen({case_dir, "/host.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/host.txt"});
      return;
    end
    forever begin
      if ($fscanf(fd, "%s %h %h", kind, addr, data) != 3) break;
      if (kind == "W") begin
        host.write_ok(addr, data);
      end else if (kind == "P") begin
        void'($fscanf(fd, "%h", expected));
        host.poll(addr, data, expected, 200_000, met);
        if (!met) fail($sformatf("register 0x%03h never reached 0x%0h", addr, expected));
      end else begin
        fail({"unknown host action ", kind});
      end
    end
    $fclose(fd);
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

    make_case(ok);
    if (!ok) return;
    apply_host_writes();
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
    $display("cycles from the START write: first weight burst %0d, last weight beat %0d, %s %0d",
             first_weight_ar - longint'(start), last_weight_beat - longint'(start),
             "first output burst", first_store_aw - longint'(start));
    if (!done) begin
      fail($sformatf("run not done after %0d cycles", cycle - start));
      return;
    end

    // Result and run state
    if (u_lpddr.compare_image({case_dir, "/out.img"}) != 0) begin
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
    host = new(lite, "host");
    host.idle();
    u_lpddr.set_latency(ReadLatency, LatencySpread);
    u_lpddr.set_backpressure(BackpressurePct);
    u_lpddr.set_refresh(0, 0);
    repeat (10) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run_layer();
    repeat (20) @(posedge clk);
    errors += host.errors + u_lpddr.protocol_errors + u_nms.protocol_errors +
        int'(u_monitor.violations);
    u_lpddr.report();
    u_monitor.report();
    if (errors == 0) $display("PASS tb_fn_npu_perf");
    else $display("FAIL tb_fn_npu_perf: %0d errors", errors);
    $finish;
  end

endmodule
