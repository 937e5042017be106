// Felting-NPU top level.
// The register port, scheduler, DMA, scratchpad and engines are connected here and nowhere
// else. The external reset is synchronized once and every unit sees the synchronized reset.

`include "fn_assert.svh"

module fn_npu
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t s_axil_req_i,
    output lite_rsp_t s_axil_rsp_o,

    output lp_rd_req_t m_axi_lpr0_req_o,
    input  lp_rd_rsp_t m_axi_lpr0_rsp_i,
    output lp_rd_req_t m_axi_lpr1_req_o,
    input  lp_rd_rsp_t m_axi_lpr1_rsp_i,
    output lp_wr_req_t m_axi_lpw_req_o,
    input  lp_wr_rsp_t m_axi_lpw_rsp_i,
    output nm_rd_req_t m_axi_nm_req_o,
    input  nm_rd_rsp_t m_axi_nm_rsp_i,

    output logic irq_o
);

  // Reset
  logic rst_sync_n;

  fn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Register port
  ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  logic [NumCtx-1:0] layer_marker;
  logic [NumCtx-1:0] step_start;
  logic [NumCtx-1:0] bank_switch;
  logic [NumCtx-1:0] prog_load_valid;
  logic [NumCtx-1:0] prog_load_ready;
  prog_load_t [NumCtx-1:0] prog_load;
  logic [NumCtx-1:0] prog_load_done;
  logic [NumCtx-1:0] prog_load_error;
  logic [NumCtx-1:0] bank_valid;
  logic [NumCtx-1:0] active_bank;
  logic [NumCtx-1:0] ctx_idle;
  run_cfg_t run_cfg;
  logic run_start;
  logic run_stop;
  logic [NumCtx-1:0] ctx_abort;
  logic [NumCtx-1:0][31:0] kv_seed_len;
  logic [NumCtx-1:0][31:0] wdog_limit;
  logic [NumCtx-1:0][7:0] retry_budget;
  logic run_active;
  logic run_done;
  logic [31:0] committed;
  logic [31:0] generated;
  ctx_status_t [NumCtx-1:0] ctx_status;
  logic token_commit;
  logic [NumCtx-1:0] parked;
  logic fault_valid;
  fault_t fault;
  perf_events_t perf_events;

  fn_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .s_axil_req_i     (s_axil_req_i),
      .s_axil_rsp_o     (s_axil_rsp_o),
      .irq_o            (irq_o),
      .ctx_cfg_o        (ctx_cfg),
      .layer_marker_i   (layer_marker),
      .step_start_i     (step_start),
      .bank_switch_i    (bank_switch),
      .prog_load_valid_o(prog_load_valid),
      .prog_load_ready_i(prog_load_ready),
      .prog_load_o      (prog_load),
      .prog_load_done_i (prog_load_done),
      .prog_load_error_i(prog_load_error),
      .bank_valid_i     (bank_valid),
      .active_bank_i    (active_bank),
      .ctx_idle_i       (ctx_idle),
      .run_cfg_o        (run_cfg),
      .run_start_o      (run_start),
      .run_stop_o       (run_stop),
      .ctx_abort_o      (ctx_abort),
      .kv_seed_len_o    (kv_seed_len),
      .wdog_limit_o     (wdog_limit),
      .retry_budget_o   (retry_budget),
      .run_active_i     (run_active),
      .run_done_i       (run_done),
      .committed_i      (committed),
      .generated_i      (generated),
      .ctx_status_i     (ctx_status),
      .token_commit_i   (token_commit),
      .parked_i         (parked),
      .fault_valid_i    (fault_valid),
      .fault_i          (fault),
      .perf_i           (perf_events)
  );

  // Units not yet connected are held idle
  assign layer_marker = '0;
  assign step_start = '0;
  assign bank_switch = '0;
  assign prog_load_ready = '0;
  assign prog_load_done = '0;
  assign prog_load_error = '0;
  assign bank_valid = '0;
  assign active_bank = '0;
  assign ctx_idle = '1;
  assign run_active = 1'b0;
  assign run_done = 1'b0;
  assign committed = '0;
  assign generated = '0;
  assign ctx_status = '0;
  assign token_commit = 1'b0;
  assign parked = '0;
  assign fault_valid = 1'b0;
  assign fault = '0;
  assign perf_events = '0;

  assign m_axi_lpr0_req_o = '0;
  assign m_axi_lpr1_req_o = '0;
  assign m_axi_lpw_req_o = '0;
  assign m_axi_nm_req_o = '0;

endmodule
