// Clock, reset and the register port with its side ports, shared by the register testbenches

logic clk_i = 1'b0;
logic rst_ni = 1'b0;
always #1 clk_i = ~clk_i;

lite_req_t req;
lite_rsp_t rsp;
logic irq;
ctx_cfg_t [NumCtx-1:0] ctx_cfg;
logic [NumCtx-1:0] layer_marker;
logic [NumCtx-1:0] step_start;
logic [NumCtx-1:0] bank_switch;
logic [NumCtx-1:0] prog_load_valid;
logic [NumCtx-1:0] prog_load_ready;
prog_load_t [NumCtx-1:0] prog_load;
logic [NumCtx-1:0] prog_load_done;
logic [NumCtx-1:0] prog_load_error;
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
ctx_status_t [NumCtx-1:0] ctx_status;
logic token_commit;
logic [NumCtx-1:0] parked;
logic fault_valid;
fault_t fault;
perf_events_t perf;

fn_regs dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .run_i            (rst_ni),
    .s_axil_req_i     (req),
    .s_axil_rsp_o     (rsp),
    .irq_o            (irq),
    .ctx_cfg_o        (ctx_cfg),
    .layer_marker_i   (layer_marker),
    .step_start_i     (step_start),
    .bank_switch_i    (bank_switch),
    .prog_load_valid_o(prog_load_valid),
    .prog_load_ready_i(prog_load_ready),
    .prog_load_o      (prog_load),
    .prog_load_done_i (prog_load_done),
    .prog_load_error_i(prog_load_error),
    .bank_valid_i     (2'b01),
    .active_bank_i    (2'b10),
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
    .committed_i      (32'd1234),
    .generated_i      (32'd56),
    .ctx_status_i     (ctx_status),
    .token_commit_i   (token_commit),
    .parked_i         (parked),
    .fault_valid_i    (fault_valid),
    .fault_i          (fault),
    .perf_i           (perf)
);
