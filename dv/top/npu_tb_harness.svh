// Harness of the top-level testbenches, included in the body of each

logic clk = 1'b0;
// Reset starts high and falls before the first clock edge, so the asynchronous resets see an
// edge also when the simulator starts every variable at 0 or 1
logic rst_n = 1'b1;
initial #0.1 rst_n = 1'b0;
longint unsigned cycle = 0;
longint unsigned watchdog_limit = longint'(DefaultWatchdog);
int errors = 0;

// 384 MHz
always #1.302 clk = ~clk;

// Ports
fn_lite_if lite (.clk(clk));
lp_rd_req_t lpr_req[2];
lp_rd_rsp_t lpr_rsp[2];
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

// Memory models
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

`ifndef FN_NPU_TB_NO_MONITOR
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
`endif

fn_host_bfm host;

// CTX_STATUS read after every END and squash done (fn_host_pkg), from the first reset release
initial begin
  @(posedge rst_n);
  wait (host != null);
  host.watch_drain();
end

function automatic void fail(string what);
  errors++;
  $error("%0d: %s", cycle, what);
endfunction

// Watchdog
always @(posedge clk) begin
  cycle++;
  if (cycle > watchdog_limit) begin
    $display("FAIL %s: watchdog after %0d cycles%s", TbName, cycle, run_label());
    $fatal(1, "watchdog");
  end
end

// Set-up before the first test step, after any model settings of the testbench: the host holds
// the register port idle, LPDDR refresh is off, and reset is released between clock edges, after
// ten edges or the count given by +reset_cycles=N
task automatic start_host();
  int unsigned reset_cycles = 10;
  void'($value$plusargs("reset_cycles=%d", reset_cycles));
  host = new(lite, "host");
  host.idle();
  u_lpddr.set_refresh(0, 0);
  repeat (reset_cycles) @(posedge clk);
  #0.5 rst_n = 1'b1;
  repeat (4) @(posedge clk);
endtask

// Verdict: the errors of the host, the models and the monitor join the testbench's own
task automatic end_test();
  errors += host.errors + u_lpddr.protocol_errors + u_nms.protocol_errors;
  u_lpddr.report();
  u_nms.report();
`ifndef FN_NPU_TB_NO_MONITOR
  errors += int'(u_monitor.violations);
  u_monitor.report();
`endif
  if (errors == 0) $display("PASS %s", TbName);
  else $display("FAIL %s: %0d errors%s", TbName, errors, run_label());
  $finish;
endtask

`undef FN_NPU_TB_NO_MONITOR
