// Clock, reset, the register port with its side ports, and the host access tasks shared by the
// register testbenches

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

int unsigned errors = 0;
int unsigned checks = 0;

task automatic check(input string what, input logic [63:0] seen, input logic [63:0] expected);
  checks++;
  if (seen !== expected) begin
    errors++;
    $error("%s: expected %h, seen %h", what, expected, seen);
  end
endtask

// Host accesses with random valid delays and ready stalls
task automatic write(input reg_addr_t addr, input logic [31:0] data, input resp_e expected,
                     input logic [3:0] strobe = 4'hF);
  repeat ($urandom_range(0, 2)) @(negedge clk_i);
  @(negedge clk_i);
  req.aw_valid = 1'b1;
  req.aw.addr  = addr;
  req.w_valid  = 1'b1;
  req.w.data   = data;
  req.w.strb   = strobe;
  req.b_ready  = 1'b0;
  do @(posedge clk_i); while (!rsp.aw_ready);
  @(negedge clk_i);
  req.aw_valid = 1'b0;
  req.w_valid  = 1'b0;
  repeat ($urandom_range(0, 3)) @(negedge clk_i);
  req.b_ready = 1'b1;
  do @(posedge clk_i); while (!rsp.b_valid);
  check($sformatf("write %h response", addr), 64'(rsp.b_resp), 64'(expected));
  @(negedge clk_i);
  req.b_ready = 1'b0;
endtask

task automatic read(input reg_addr_t addr, output logic [31:0] data, input resp_e expected);
  repeat ($urandom_range(0, 2)) @(negedge clk_i);
  @(negedge clk_i);
  req.ar_valid = 1'b1;
  req.ar.addr  = addr;
  req.r_ready  = 1'b0;
  do @(posedge clk_i); while (!rsp.ar_ready);
  @(negedge clk_i);
  req.ar_valid = 1'b0;
  repeat ($urandom_range(0, 3)) @(negedge clk_i);
  req.r_ready = 1'b1;
  do @(posedge clk_i); while (!rsp.r_valid);
  data = rsp.r.data;
  check($sformatf("read %h response", addr), 64'(rsp.r.resp), 64'(expected));
  @(negedge clk_i);
  req.r_ready = 1'b0;
endtask

task automatic read_check(input reg_addr_t addr, input logic [31:0] expected);
  logic [31:0] data;
  read(addr, data, RespOkay);
  check($sformatf("read %h", addr), 64'(data), 64'(expected));
endtask
