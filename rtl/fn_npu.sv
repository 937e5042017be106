// Felting-NPU top level.
// The register port, scheduler, DMA, scratchpad, engines, speculation controller and fault unit
// are connected here and nowhere else. The external reset is synchronized once and every unit
// sees the synchronized reset.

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

  // Reset, and the out-of-reset flag that gates the register port's handshake
  logic rst_sync_n, run;

  fn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n),
      .run_o (run)
  );

  // Register port signals
  ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  logic [NumCtx-1:0] layer_marker;
  logic [NumCtx-1:0] step_start;
  logic [NumCtx-1:0] bank_switch;
  logic [NumCtx-1:0] bank_hold;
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
  logic [NumCtx-1:0][3:0] kv_cap_next;
  logic run_active;
  logic run_done;
  logic [31:0] committed;
  logic [31:0] generated;
  ctx_status_t [NumCtx-1:0] ctx_status;
  ctx_state_e [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0][31:0] kv_len;
  logic token_commit;
  logic [NumCtx-1:0] parked;
  logic fault_valid;
  fault_t fault;
  perf_events_t perf_events;

  // Scheduler signals
  step_t [NumCtx-1:0] step;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] abort;
  logic [NumCtx-1:0] squash_done;
  logic [NumCtx-1:0] squash_fault;
  logic [NumCtx-1:0] first_issue;
  logic [NumCtx-1:0] ring_reset;
  logic [NumCtx-1:0] engine_busy;
  logic [NumCtx-1:0] ctx_has_work;
  logic [NumCtx-1:0] ctx_progress;
  logic [NumCtx-1:0] ctx_drained;
  queue_mask_t [NumCtx-1:0] ctx_queue_empty;
  logic launch_valid;
  logic launch_ready;
  launch_t launch;
  logic end_valid;
  ctx_t end_ctx;
  logic [NumCtx-1:0] squash_req;
  logic sched_fault_valid;
  fault_t sched_fault;

  logic prog_rd_valid;
  logic prog_rd_ready;
  prog_rd_req_t prog_rd;
  logic prog_data_valid;
  prog_data_t prog_data;

  logic [NumCtx-1:0] ld_cmd_valid;
  logic [NumCtx-1:0] ld_cmd_ready;
  cmd_t [NumCtx-1:0] ld_cmd;
  logic [NumCtx-1:0] ld_cpl_valid;
  cpl_t [NumCtx-1:0] ld_cpl;
  logic [NumCtx-1:0] st_cmd_valid;
  logic [NumCtx-1:0] st_cmd_ready;
  cmd_t [NumCtx-1:0] st_cmd;
  logic [NumCtx-1:0] st_cpl_valid;
  cpl_t [NumCtx-1:0] st_cpl;
  logic [NumCtx-1:0] dwl_cmd_valid;
  logic [NumCtx-1:0] dwl_cmd_ready;
  cmd_t [NumCtx-1:0] dwl_cmd;
  logic [NumCtx-1:0] dwl_cpl_valid;
  cpl_t [NumCtx-1:0] dwl_cpl;
  logic [NumCmpEngines-1:0] cmp_cmd_valid;
  logic [NumCmpEngines-1:0] cmp_cmd_ready;
  cmd_t [NumCmpEngines-1:0] cmp_cmd;
  logic [NumCmpEngines-1:0] cmp_cpl_valid;
  cpl_t [NumCmpEngines-1:0] cmp_cpl;

  // DMA, rings and engines
  logic [NumCtx-1:0] dma_wr_busy;
  logic [NumCtx-1:0] dma_rd_busy;
  logic hist_req_valid;
  logic hist_req_ready;
  hist_req_t hist_req;
  logic hist_rsp_valid;
  hist_rsp_t hist_rsp;
  ring_ptr_t wb_landed;
  ring_ptr_t wb_release;
  ring_ptr_t [NumCtx-1:0] kvb_landed;
  ring_ptr_t [NumCtx-1:0] kvb_release;
  logic dma_fault_valid;
  fault_t dma_fault;
  logic [NumCtx-1:0][1:0] dma_stale_errors;
  logic [NumCtx-1:0] tensor_busy;
  logic [NumCtx-1:0] vec_busy;
  logic [NumCtx-1:0] rot_busy;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic mac_busy;
  logic draft_valid;
  logic draft_ready;
  draft_beat_t draft_beat;
  logic [NumCtx-1:0] vqdec_busy;
  logic nms_fault_valid;
  fault_t nms_fault;
  logic [NumCtx-1:0] nms_stale_error;

  // Speculation controller and fault unit
  logic [NumCtx-1:0] fault_abort;
  logic [NumCtx-1:0] retry_allowed;
  logic [NumCtx-1:0] abort_req;
  epoch_t [NumCtx-1:0] abort_epoch;
  logic hist_fault_valid;
  ext_addr_t hist_fault_addr;
  logic hist_read_fault_valid;
  fault_t hist_read_fault;
  logic [3:0] accepted;
  logic [3:0] rejected;
  logic squash_event;
  logic [NumCtx-1:0] fault_aborting;

  // Scratchpad lanes
  logic [NumSpadLanes-1:0] spad_req_valid;
  logic [NumSpadLanes-1:0] spad_req_ready;
  spad_req_t [NumSpadLanes-1:0] spad_req;
  logic [NumSpadLanes-1:0] spad_rsp_valid;
  spad_rsp_t [NumSpadLanes-1:0] spad_rsp;
  logic [NumSpadLanes-1:0] spad_wr_done;

  // Register port
  fn_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .run_i            (run),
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
      .kv_cap_next_o    (kv_cap_next),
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

  // A context takes an arm at once while it has no step to wait for
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_status
    assign ctx_idle[ctx] = !run_active || ctx_state[ctx] == CtxParked;
    assign ctx_status[ctx].state = ctx_state[ctx];
    assign ctx_status[ctx].epoch = epoch[ctx];
    assign ctx_status[ctx].kv_len = kv_len[ctx];
    assign ctx_status[ctx].drained = ctx_drained[ctx];
    assign ctx_status[ctx].queue_empty = ctx_queue_empty[ctx];
    assign ring_reset[ctx] = step_start[ctx] || abort[ctx];
    assign engine_busy[ctx] = tensor_busy[ctx] || vec_busy[ctx] || rot_busy[ctx] ||
        vqdec_busy[ctx] || dma_rd_busy[ctx];
  end

  // Command scheduler
  fn_sched u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .ctx_cfg_i        (ctx_cfg),
      .layer_marker_o   (layer_marker),
      .step_start_o     (step_start),
      .bank_switch_o    (bank_switch),
      .prog_load_valid_i(prog_load_valid),
      .prog_load_ready_o(prog_load_ready),
      .prog_load_i      (prog_load),
      .prog_load_done_o (prog_load_done),
      .prog_load_error_o(prog_load_error),
      .bank_valid_o     (bank_valid),
      .active_bank_o    (active_bank),
      .bank_hold_i      (bank_hold),
      .prog_rd_valid_o  (prog_rd_valid),
      .prog_rd_ready_i  (prog_rd_ready),
      .prog_rd_o        (prog_rd),
      .prog_data_valid_i(prog_data_valid),
      .prog_data_i      (prog_data),
      .launch_valid_i   (launch_valid),
      .launch_ready_o   (launch_ready),
      .launch_i         (launch),
      .step_o           (step),
      .end_valid_o      (end_valid),
      .end_ctx_o        (end_ctx),
      .first_issue_o    (first_issue),
      .squash_req_i     (squash_req),
      .squash_epoch_i   (epoch),
      .abort_req_i      (abort_req),
      .abort_epoch_i    (abort_epoch),
      .squash_done_o    (squash_done),
      .squash_fault_o   (squash_fault),
      .abort_o          (abort),
      .epoch_o          (epoch),
      .dma_wr_busy_i    (dma_wr_busy),
      .engine_busy_i    (engine_busy),
      .fault_valid_o    (sched_fault_valid),
      .fault_o          (sched_fault),
      .ctx_has_work_o   (ctx_has_work),
      .ctx_progress_o   (ctx_progress),
      .drained_o        (ctx_drained),
      .queue_empty_o    (ctx_queue_empty),
      .ld_cmd_valid_o   (ld_cmd_valid),
      .ld_cmd_ready_i   (ld_cmd_ready),
      .ld_cmd_o         (ld_cmd),
      .ld_cpl_valid_i   (ld_cpl_valid),
      .ld_cpl_i         (ld_cpl),
      .st_cmd_valid_o   (st_cmd_valid),
      .st_cmd_ready_i   (st_cmd_ready),
      .st_cmd_o         (st_cmd),
      .st_cpl_valid_i   (st_cpl_valid),
      .st_cpl_i         (st_cpl),
      .dwl_cmd_valid_o  (dwl_cmd_valid),
      .dwl_cmd_ready_i  (dwl_cmd_ready),
      .dwl_cmd_o        (dwl_cmd),
      .dwl_cpl_valid_i  (dwl_cpl_valid),
      .dwl_cpl_i        (dwl_cpl),
      .cmp_cmd_valid_o  (cmp_cmd_valid),
      .cmp_cmd_ready_i  (cmp_cmd_ready),
      .cmp_cmd_o        (cmp_cmd),
      .cmp_cpl_valid_i  (cmp_cpl_valid),
      .cmp_cpl_i        (cmp_cpl)
  );

  // DMA
  fn_dma u_dma (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .m_axi_lpr0_req_o   (m_axi_lpr0_req_o),
      .m_axi_lpr0_rsp_i   (m_axi_lpr0_rsp_i),
      .m_axi_lpr1_req_o   (m_axi_lpr1_req_o),
      .m_axi_lpr1_rsp_i   (m_axi_lpr1_rsp_i),
      .m_axi_lpw_req_o    (m_axi_lpw_req_o),
      .m_axi_lpw_rsp_i    (m_axi_lpw_rsp_i),
      .ctx_cfg_i          (ctx_cfg),
      .step_i             (step),
      .epoch_i            (epoch),
      .abort_i            (abort),
      .wr_busy_o          (dma_wr_busy),
      .rd_busy_o          (dma_rd_busy),
      .ld_cmd_valid_i     (ld_cmd_valid),
      .ld_cmd_ready_o     (ld_cmd_ready),
      .ld_cmd_i           (ld_cmd),
      .ld_cpl_valid_o     (ld_cpl_valid),
      .ld_cpl_o           (ld_cpl),
      .st_cmd_valid_i     (st_cmd_valid),
      .st_cmd_ready_o     (st_cmd_ready),
      .st_cmd_i           (st_cmd),
      .st_cpl_valid_o     (st_cpl_valid),
      .st_cpl_o           (st_cpl),
      .prog_rd_valid_i    (prog_rd_valid),
      .prog_rd_ready_o    (prog_rd_ready),
      .prog_rd_i          (prog_rd),
      .prog_data_valid_o  (prog_data_valid),
      .prog_data_o        (prog_data),
      .hist_req_valid_i   (hist_req_valid),
      .hist_req_ready_o   (hist_req_ready),
      .hist_req_i         (hist_req),
      .hist_rsp_valid_o   (hist_rsp_valid),
      .hist_rsp_o         (hist_rsp),
      .wb_landed_o        (wb_landed),
      .wb_release_i       (wb_release),
      .kvb_landed_o       (kvb_landed),
      .kvb_release_i      (kvb_release),
      .ring_reset_i       (ring_reset),
      .spad_wr_valid_o    (spad_req_valid[LaneDmaWrite1:LaneDmaWrite0]),
      .spad_wr_ready_i    (spad_req_ready[LaneDmaWrite1:LaneDmaWrite0]),
      .spad_wr_o          (spad_req[LaneDmaWrite1:LaneDmaWrite0]),
      .spad_wr_done_i     (spad_wr_done[LaneDmaWrite1:LaneDmaWrite0]),
      .spad_rd_valid_o    (spad_req_valid[LaneDmaRead]),
      .spad_rd_ready_i    (spad_req_ready[LaneDmaRead]),
      .spad_rd_o          (spad_req[LaneDmaRead]),
      .spad_rd_rsp_valid_i(spad_rsp_valid[LaneDmaRead]),
      .spad_rd_rsp_i      (spad_rsp[LaneDmaRead]),
      .fault_valid_o      (dma_fault_valid),
      .fault_o            (dma_fault),
      .stale_errors_o     (dma_stale_errors)
  );

  // Scratchpad
  fn_spad u_spad (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .req_valid_i(spad_req_valid),
      .req_ready_o(spad_req_ready),
      .req_i      (spad_req),
      .rsp_valid_o(spad_rsp_valid),
      .rsp_o      (spad_rsp),
      .wr_done_o  (spad_wr_done)
  );

  // Tensor engine
  fn_tensor u_tensor (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .cmd_valid_i         (cmp_cmd_valid[EngineTensor]),
      .cmd_ready_o         (cmp_cmd_ready[EngineTensor]),
      .cmd_i               (cmp_cmd[EngineTensor]),
      .cpl_valid_o         (cmp_cpl_valid[EngineTensor]),
      .cpl_o               (cmp_cpl[EngineTensor]),
      .epoch_i             (epoch),
      .abort_i             (abort),
      .busy_o              (tensor_busy),
      .step_i              (step),
      .wb_landed_i         (wb_landed),
      .wb_release_o        (wb_release),
      .kvb_landed_i        (kvb_landed),
      .kvb_release_o       (kvb_release),
      .ring_reset_i        (ring_reset),
      .draft_valid_i       (draft_valid),
      .draft_ready_o       (draft_ready),
      .draft_i             (draft_beat),
      .spad_act_valid_o    (spad_req_valid[LaneTensorAct]),
      .spad_act_ready_i    (spad_req_ready[LaneTensorAct]),
      .spad_act_o          (spad_req[LaneTensorAct]),
      .spad_act_rsp_valid_i(spad_rsp_valid[LaneTensorAct]),
      .spad_act_rsp_i      (spad_rsp[LaneTensorAct]),
      .spad_w_valid_o      (spad_req_valid[LaneTensorW3:LaneTensorW0]),
      .spad_w_ready_i      (spad_req_ready[LaneTensorW3:LaneTensorW0]),
      .spad_w_o            (spad_req[LaneTensorW3:LaneTensorW0]),
      .spad_w_rsp_valid_i  (spad_rsp_valid[LaneTensorW3:LaneTensorW0]),
      .spad_w_rsp_i        (spad_rsp[LaneTensorW3:LaneTensorW0]),
      .spad_out_valid_o    (spad_req_valid[LaneTensorOut]),
      .spad_out_ready_i    (spad_req_ready[LaneTensorOut]),
      .spad_out_o          (spad_req[LaneTensorOut]),
      .spad_out_done_i     (spad_wr_done[LaneTensorOut]),
      .argmax_valid_o      (argmax_valid),
      .argmax_o            (argmax),
      .mac_busy_o          (mac_busy)
  );

  // Vector unit
  fn_vec u_vec (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .cmd_valid_i        (cmp_cmd_valid[EngineVector]),
      .cmd_ready_o        (cmp_cmd_ready[EngineVector]),
      .cmd_i              (cmp_cmd[EngineVector]),
      .cpl_valid_o        (cmp_cpl_valid[EngineVector]),
      .cpl_o              (cmp_cpl[EngineVector]),
      .epoch_i            (epoch),
      .abort_i            (abort),
      .busy_o             (vec_busy),
      .step_i             (step),
      .ctx_cfg_i          (ctx_cfg),
      .spad_rd_valid_o    (spad_req_valid[LaneVecRead3:LaneVecRead0]),
      .spad_rd_ready_i    (spad_req_ready[LaneVecRead3:LaneVecRead0]),
      .spad_rd_o          (spad_req[LaneVecRead3:LaneVecRead0]),
      .spad_rd_rsp_valid_i(spad_rsp_valid[LaneVecRead3:LaneVecRead0]),
      .spad_rd_rsp_i      (spad_rsp[LaneVecRead3:LaneVecRead0]),
      .spad_wr_valid_o    (spad_req_valid[LaneVecWrite1:LaneVecWrite0]),
      .spad_wr_ready_i    (spad_req_ready[LaneVecWrite1:LaneVecWrite0]),
      .spad_wr_o          (spad_req[LaneVecWrite1:LaneVecWrite0]),
      .spad_wr_done_i     (spad_wr_done[LaneVecWrite1:LaneVecWrite0])
  );

  // Draft decompressor
  fn_vqdec u_vqdec (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .m_axi_nm_req_o (m_axi_nm_req_o),
      .m_axi_nm_rsp_i (m_axi_nm_rsp_i),
      .epoch_i        (epoch),
      .abort_i        (abort),
      .busy_o         (vqdec_busy),
      .cmd_valid_i    (dwl_cmd_valid),
      .cmd_ready_o    (dwl_cmd_ready),
      .cmd_i          (dwl_cmd),
      .cpl_valid_o    (dwl_cpl_valid),
      .cpl_o          (dwl_cpl),
      .draft_valid_o  (draft_valid),
      .draft_ready_i  (draft_ready),
      .draft_o        (draft_beat),
      .spad_wr_valid_o(spad_req_valid[LaneDraftWrite1:LaneDraftWrite0]),
      .spad_wr_ready_i(spad_req_ready[LaneDraftWrite1:LaneDraftWrite0]),
      .spad_wr_o      (spad_req[LaneDraftWrite1:LaneDraftWrite0]),
      .spad_wr_done_i (spad_wr_done[LaneDraftWrite1:LaneDraftWrite0]),
      .fault_valid_o  (nms_fault_valid),
      .fault_o        (nms_fault),
      .stale_error_o  (nms_stale_error),
      .cb_read_o      (perf_events.cb_read),
      .weights_o      (perf_events.weights)
  );

  // Speculation controller
  fn_spec u_spec (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .run_cfg_i              (run_cfg),
      .run_start_i            (run_start),
      .run_stop_i             (run_stop),
      .kv_seed_len_i          (kv_seed_len),
      .bank_valid_i           (bank_valid),
      .draft_load_start_i     (prog_load_valid[1] && prog_load_ready[1]),
      .draft_load_done_i      (prog_load_done[1]),
      .draft_load_error_i     (prog_load_error[1]),
      .draft_cap_log2_i       (kv_cap_next[1]),
      .bank_hold_o            (bank_hold),
      .launch_valid_o         (launch_valid),
      .launch_ready_i         (launch_ready),
      .launch_o               (launch),
      .end_valid_i            (end_valid),
      .end_ctx_i              (end_ctx),
      .squash_req_o           (squash_req),
      .squash_done_i          (squash_done),
      .fault_abort_i          (fault_abort),
      .retry_allowed_i        (retry_allowed),
      .parked_o               (parked),
      .ctx_state_o            (ctx_state),
      .hist_fault_valid_o     (hist_fault_valid),
      .hist_fault_addr_o      (hist_fault_addr),
      .hist_read_fault_valid_o(hist_read_fault_valid),
      .hist_read_fault_o      (hist_read_fault),
      .cmd_valid_i            (cmp_cmd_valid[EngineSpec]),
      .cmd_ready_o            (cmp_cmd_ready[EngineSpec]),
      .cmd_i                  (cmp_cmd[EngineSpec]),
      .cpl_valid_o            (cmp_cpl_valid[EngineSpec]),
      .cpl_o                  (cmp_cpl[EngineSpec]),
      .epoch_i                (epoch),
      .argmax_valid_i         (argmax_valid),
      .argmax_i               (argmax),
      .hist_req_valid_o       (hist_req_valid),
      .hist_req_ready_i       (hist_req_ready),
      .hist_req_o             (hist_req),
      .hist_rsp_valid_i       (hist_rsp_valid),
      .hist_rsp_i             (hist_rsp),
      .run_active_o           (run_active),
      .run_done_o             (run_done),
      .committed_o            (committed),
      .generated_o            (generated),
      .kv_len_o               (kv_len),
      .token_commit_o         (token_commit),
      .accepted_o             (accepted),
      .rejected_o             (rejected),
      .squash_event_o         (squash_event)
  );

  // Fault unit
  fn_fault u_fault (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .run_start_i            (run_start),
      .epoch_i                (epoch),
      .squash_done_i          (squash_done),
      .ctx_has_work_i         (ctx_has_work),
      .ctx_progress_i         (ctx_progress),
      .wdog_limit_i           (wdog_limit),
      .retry_budget_i         (retry_budget),
      .sched_fault_valid_i    (sched_fault_valid),
      .sched_fault_i          (sched_fault),
      .dma_fault_valid_i      (dma_fault_valid),
      .dma_fault_i            (dma_fault),
      .dma_stale_errors_i     (dma_stale_errors),
      .nms_fault_valid_i      (nms_fault_valid),
      .nms_fault_i            (nms_fault),
      .nms_stale_error_i      (nms_stale_error),
      .hist_fault_valid_i     (hist_fault_valid),
      .hist_fault_addr_i      (hist_fault_addr),
      .hist_read_fault_valid_i(hist_read_fault_valid),
      .hist_read_fault_i      (hist_read_fault),
      .host_abort_i           (ctx_abort),
      .fault_valid_o          (fault_valid),
      .fault_o                (fault),
      .abort_req_o            (abort_req),
      .abort_epoch_o          (abort_epoch),
      .fault_abort_o          (fault_abort),
      .aborting_o             (fault_aborting),
      .retry_allowed_o        (retry_allowed),
      .dropped_o              (perf_events.squash_faults)
  );

  // Restart latency, from the abort or the last data write response to the first issue
  logic [NumCtx-1:0] write_response;

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_write_response
    assign write_response[ctx] = m_axi_lpw_rsp_i.b_valid && m_axi_lpw_req_o.b_ready &&
        m_axi_lpw_rsp_i.b.id.ctx == 1'(ctx) && m_axi_lpw_rsp_i.b.id.client == ClientData;
  end

  fn_restart_meter u_restart_meter (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .abort_i         (abort),
      .write_response_i(write_response),
      .squash_done_i   (squash_done),
      .first_issue_i   (first_issue),
      .restart_valid_o (perf_events.restart_valid),
      .restart_cycles_o(perf_events.restart_cycles)
  );

  assign perf_events.mac_busy = mac_busy;
  assign perf_events.accepted = accepted;
  assign perf_events.rejected = rejected;
  assign perf_events.squash = squash_event;
  assign perf_events.step = end_valid;

  // Rotation unit
  fn_rot u_rot (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .cmd_valid_i        (cmp_cmd_valid[EngineRotate]),
      .cmd_ready_o        (cmp_cmd_ready[EngineRotate]),
      .cmd_i              (cmp_cmd[EngineRotate]),
      .cpl_valid_o        (cmp_cpl_valid[EngineRotate]),
      .cpl_o              (cmp_cpl[EngineRotate]),
      .epoch_i            (epoch),
      .abort_i            (abort),
      .busy_o             (rot_busy),
      .ctx_cfg_i          (ctx_cfg),
      .step_i             (step),
      .spad_rd_valid_o    (spad_req_valid[LaneRotRead1:LaneRotRead0]),
      .spad_rd_ready_i    (spad_req_ready[LaneRotRead1:LaneRotRead0]),
      .spad_rd_o          (spad_req[LaneRotRead1:LaneRotRead0]),
      .spad_rd_rsp_valid_i(spad_rsp_valid[LaneRotRead1:LaneRotRead0]),
      .spad_rd_rsp_i      (spad_rsp[LaneRotRead1:LaneRotRead0]),
      .spad_wr_valid_o    (spad_req_valid[LaneRotWrite1:LaneRotWrite0]),
      .spad_wr_ready_i    (spad_req_ready[LaneRotWrite1:LaneRotWrite0]),
      .spad_wr_o          (spad_req[LaneRotWrite1:LaneRotWrite0]),
      .spad_wr_done_i     (spad_wr_done[LaneRotWrite1:LaneRotWrite0])
  );

  // Assertions
  `FN_ASSERT_KNOWN(a_irq_known, irq_o)

endmodule
