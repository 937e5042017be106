// AXI4-Lite register port: run control, status, interrupts, counters and both context banks.
// One access is handled at a time, and a write that meets a read goes first. The access is
// registered as it is taken and performed in the next cycle, and its response is held until the
// manager takes it.

`include "fn_assert.svh"

module fn_regs
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Out-of-reset flag from a flop beside the reset synchronizer's last stage: low in reset,
    // high from the first cycle after it
    input logic run_i,

    input  lite_req_t s_axil_req_i,
    output lite_rsp_t s_axil_rsp_o,
    output logic      irq_o,

    // Active sets and arming
    output ctx_cfg_t   [NumCtx-1:0] ctx_cfg_o,
    input  logic       [NumCtx-1:0] layer_marker_i,
    input  logic       [NumCtx-1:0] step_start_i,
    input  logic       [NumCtx-1:0] bank_switch_i,
    output logic       [NumCtx-1:0] prog_load_valid_o,
    input  logic       [NumCtx-1:0] prog_load_ready_i,
    output prog_load_t [NumCtx-1:0] prog_load_o,
    input  logic       [NumCtx-1:0] prog_load_done_i,
    input  logic       [NumCtx-1:0] prog_load_error_i,
    input  logic       [NumCtx-1:0] bank_valid_i,
    input  logic       [NumCtx-1:0] active_bank_i,
    input  logic       [NumCtx-1:0] ctx_idle_i,

    // Run control
    output run_cfg_t                    run_cfg_o,
    output logic                        run_start_o,
    output logic                        run_stop_o,
    output logic     [NumCtx-1:0]       ctx_abort_o,
    output logic     [NumCtx-1:0][31:0] kv_seed_len_o,
    output logic     [NumCtx-1:0][31:0] wdog_limit_o,
    output logic     [NumCtx-1:0][ 7:0] retry_budget_o,
    output logic     [NumCtx-1:0][ 3:0] kv_cap_next_o,

    // Status
    input logic                     run_active_i,
    input logic                     run_done_i,
    input logic        [      31:0] committed_i,
    input logic        [      31:0] generated_i,
    input ctx_status_t [NumCtx-1:0] ctx_status_i,
    input logic                     token_commit_i,
    input logic        [NumCtx-1:0] parked_i,

    // Faults
    input logic   fault_valid_i,
    input fault_t fault_i,

    // Performance events
    input perf_events_t perf_i
);

  localparam int unsigned HistSizeLog2Min = 6;
  localparam int unsigned HistSizeLog2Max = 24;

  // Handshake
  logic accept_write;
  logic accept_read;
  logic write_go;
  logic read_go;
  logic access_q;
  logic access_write_q;
  reg_addr_t request_addr;
  logic [NumCtx-1:0] request_bank;
  reg_addr_t request_offset;
  reg_addr_t access_addr_q;
  logic [NumCtx-1:0] access_bank_q;
  logic [31:0] access_wdata_q;
  logic [3:0] access_strobe_q;
  logic b_valid_q;
  resp_e b_resp_q;
  logic r_valid_q;
  lite_r_t r_q;
  logic busy;

  // A write is taken with its address and data together. The out-of-reset flag gates the
  // readies, so no transfer is taken in reset and the first one is taken in the first cycle
  // after it, while the reset net feeds only reset pins
  assign busy = b_valid_q || r_valid_q || access_q || !run_i;
  assign accept_write = s_axil_req_i.aw_valid && s_axil_req_i.w_valid && !busy;
  assign accept_read = s_axil_req_i.ar_valid && !accept_write && !busy;

  // Context bank that holds an address, if any
  function automatic logic [NumCtx-1:0] bank_of(reg_addr_t address);
    bank_of[0] = address >= CtxBankBase0 && address < CtxBankBase0 + 12'(CtxBankBytes);
    bank_of[1] = address >= CtxBankBase1 && address < CtxBankBase1 + 12'(CtxBankBytes);
  endfunction

  // Bank and bank offset of the request being taken
  assign request_addr   = accept_write ? s_axil_req_i.aw.addr : s_axil_req_i.ar.addr;
  assign request_bank   = bank_of(request_addr);
  assign request_offset = request_addr - (request_bank[1] ? CtxBankBase1 : CtxBankBase0);

  // Taken requests are registered, with their bank and the context banks' shadow decode, so
  // the port's input delay and the write enables of the registers fall in different cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      access_write_q <= 1'b0;
      access_bank_q <= '0;
    end else begin
      access_q <= accept_write || accept_read;
      access_write_q <= accept_write;
      if (accept_write || accept_read) access_bank_q <= request_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_write || accept_read) begin
      access_addr_q   <= request_addr;
      access_wdata_q  <= s_axil_req_i.w.data;
      access_strobe_q <= s_axil_req_i.w.strb;
    end
  end

  assign write_go = access_q && access_write_q;
  assign read_go  = access_q && !access_write_q;

  reg_addr_t addr;
  assign addr = access_addr_q;

  // Bank decode
  logic [NumCtx-1:0] bank_hit;
  reg_addr_t bank_offset;
  assign bank_hit = access_bank_q;
  assign bank_offset = addr - (bank_hit[1] ? CtxBankBase1 : CtxBankBase0);

  logic strobe_ok;
  assign strobe_ok = access_strobe_q == 4'hF;

  logic [31:0] wdata;
  assign wdata = access_wdata_q;

  // Global registers
  run_cfg_reg_t run_cfg_q;
  logic [31:0] max_tokens_q;
  token_t eos_id_q;
  ext_addr_t hist_base_q;
  logic [4:0] hist_size_log2_q;
  logic [31:0] prompt_len_q;
  sample_cfg_t sample_q;
  tree_shape_t tree_shape_q;
  logic [NumIrqs-1:0] irq_status_q, irq_status_d;
  logic run_done_q, run_done_d;
  logic [NumIrqs-1:0] irq_enable_q;
  logic perf_freeze_q;
  logic irq_q;

  logic [NumCtx-1:0] bank_error;
  logic [NumCtx-1:0][31:0] bank_rdata;
  logic [NumCtx-1:0] arm_taken;
  logic [NumCtx-1:0] load_fault;
  logic perf_hit;
  logic [31:0] perf_rdata;
  logic [NumCtx-1:0][15:0] squash_faults;

  logic global_error;
  logic [31:0] global_rdata;
  logic global_write;
  logic perf_clear;

  // Global write checks
  spec_mode_e write_mode;
  logic [2:0] write_depth;
  logic write_eos_enable;
  assign write_mode = spec_mode_e'(wdata[1:0]);
  assign write_depth = wdata[6:4];
  assign write_eos_enable = wdata[7];

  // 1/T must be a positive normal number
  logic inv_temp_ok;
  assign inv_temp_ok = !wdata[31] && wdata[30:23] != '0 && wdata[30:23] != '1;

  // Tree shape fields, one nibble each
  function automatic tree_shape_t shape_of_word(logic [31:0] word);
    shape_of_word.nodes = word[2:0];
    for (int unsigned node = 1; node <= MaxTreeNodes; node++) begin
      shape_of_word.parent[node] = word[4*node+:3];
    end
  endfunction

  function automatic logic [31:0] word_of_shape(tree_shape_t shape);
    word_of_shape = 32'(shape.nodes);
    for (int unsigned node = 1; node <= MaxTreeNodes; node++) begin
      word_of_shape[4*node+:3] = shape.parent[node];
    end
  endfunction

  // Nodes above the count are not checked. Only nodes numbered above a parent count as its
  // children, because any other child already fails the order check.
  function automatic logic shape_legal(tree_shape_t shape);
    logic [MaxTreeNodes:1] in_use;
    logic [2:0] children;
    shape_legal = shape.nodes != '0;
    for (int unsigned node = 1; node <= MaxTreeNodes; node++) begin
      in_use[node] = 3'(node) <= shape.nodes;
      if (in_use[node] && shape.parent[node] >= 3'(node)) shape_legal = 1'b0;
    end
    for (int unsigned parent = 0; parent < MaxTreeNodes; parent++) begin
      children = '0;
      for (int unsigned node = parent + 1; node <= MaxTreeNodes; node++) begin
        children = children + 3'(in_use[node] && shape.parent[node] == 3'(parent));
      end
      if (children > 3'(TreeMaxChildren)) shape_legal = 1'b0;
    end
  endfunction

  tree_shape_t write_shape;
  logic write_shape_ok;
  assign write_shape = shape_of_word(wdata);
  assign write_shape_ok = shape_legal(write_shape);

  always_comb begin
    global_error = 1'b0;
    global_write = 1'b0;
    if (write_go && bank_hit == '0) begin
      case (addr)
        RegRunCtrl, RegMaxTokens, RegEosId, RegIrqStatus, RegIrqEnable, RegCtxAbort, RegPerfCtrl:
        global_write = 1'b1;
        RegRunCfg: begin
          global_error = write_depth == '0;
          global_write = !global_error;
        end
        RegHistBaseLo: begin
          global_error = run_active_i || wdata[1:0] != '0;
          global_write = !global_error;
        end
        RegHistBaseHi: begin
          global_error = run_active_i;
          global_write = !global_error;
        end
        RegHistSizeLog2: begin
          global_error = run_active_i || wdata < HistSizeLog2Min || wdata > HistSizeLog2Max;
          global_write = !global_error;
        end
        RegPromptLen: begin
          global_error = run_active_i || wdata == '0;
          global_write = !global_error;
        end
        RegSampleCtrl, RegSampleSeedLo, RegSampleSeedHi: begin
          global_error = run_active_i;
          global_write = !global_error;
        end
        RegSampleInvTemp: begin
          global_error = run_active_i || !inv_temp_ok;
          global_write = !global_error;
        end
        RegTreeShape: begin
          global_error = !write_shape_ok;
          global_write = !global_error;
        end
        default: global_error = 1'b1;
      endcase
    end
  end

  // Global read data
  always_comb begin
    global_rdata = '0;
    case (addr)
      RegId: global_rdata = IdValue;
      RegVersion: global_rdata = VersionValue;
      RegRunCfg: global_rdata = 32'(run_cfg_q);
      RegMaxTokens: global_rdata = max_tokens_q;
      RegEosId: global_rdata = 32'(eos_id_q);
      RegHistBaseLo: global_rdata = hist_base_q[31:0];
      RegHistBaseHi: global_rdata = 32'(hist_base_q[ExtAddrW-1:32]);
      RegHistSizeLog2: global_rdata = 32'(hist_size_log2_q);
      RegPromptLen: global_rdata = prompt_len_q;
      RegSampleCtrl: global_rdata = 32'(sample_q.enable);
      RegSampleSeedLo: global_rdata = sample_q.seed[31:0];
      RegSampleSeedHi: global_rdata = sample_q.seed[63:32];
      RegSampleInvTemp: global_rdata = sample_q.inv_temp;
      RegTreeShape: global_rdata = word_of_shape(tree_shape_q);
      RegCommitted: global_rdata = committed_i;
      RegGenerated: global_rdata = generated_i;
      RegStatus: begin
        global_rdata = 32'({
          5'd0, ctx_status_i[1].state, 1'b0, ctx_status_i[0].state, 2'd0, run_done_q, run_active_i
        });
      end
      RegIrqStatus: global_rdata = 32'(irq_status_q);
      RegIrqEnable: global_rdata = 32'(irq_enable_q);
      RegPerfCtrl: global_rdata = 32'({perf_freeze_q, 1'b0});
      default: global_rdata = perf_rdata;
    endcase
  end

  // The done bit outlives the interrupt, so the host can clear IRQ_STATUS before it reads STATUS
  always_comb begin
    run_done_d = run_done_q;
    if (run_done_i) run_done_d = 1'b1;
    else if (run_active_i) run_done_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_done_q <= 1'b0;
    end else begin
      run_done_q <= run_done_d;
    end
  end

  logic global_read_ok;
  always_comb begin
    case (addr)
      RegId, RegVersion, RegRunCfg, RegMaxTokens, RegEosId, RegHistBaseLo, RegHistBaseHi,
          RegHistSizeLog2, RegPromptLen, RegCommitted, RegGenerated, RegStatus, RegIrqStatus,
          RegIrqEnable, RegPerfCtrl, RegRunCtrl, RegCtxAbort, RegSampleCtrl, RegSampleSeedLo,
          RegSampleSeedHi, RegSampleInvTemp, RegTreeShape:
      global_read_ok = 1'b1;
      default: global_read_ok = perf_hit;
    endcase
  end

  logic global_commit;
  assign global_commit = global_write && strobe_ok;

  // Interrupt status
  always_comb begin
    irq_status_d = irq_status_q;
    if (global_commit && addr == RegIrqStatus) begin
      irq_status_d = irq_status_q & ~wdata[NumIrqs-1:0];
    end
    if (run_done_i) irq_status_d[IrqDone] = 1'b1;
    if (fault_valid_i && fault_i.ctx == 1'b0 || load_fault[0]) irq_status_d[IrqFault0] = 1'b1;
    if (fault_valid_i && fault_i.ctx == 1'b1 || load_fault[1]) irq_status_d[IrqFault1] = 1'b1;
    if (parked_i[0]) irq_status_d[IrqParked0] = 1'b1;
    if (parked_i[1]) irq_status_d[IrqParked1] = 1'b1;
    if (token_commit_i) irq_status_d[IrqToken] = 1'b1;
    if (arm_taken[0]) irq_status_d[IrqArmTaken0] = 1'b1;
    if (arm_taken[1]) irq_status_d[IrqArmTaken1] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cfg_q <= '0;
      run_cfg_q.depth <= 3'd1;
      max_tokens_q <= '0;
      eos_id_q <= '0;
      hist_base_q <= '0;
      hist_size_log2_q <= 5'(HistSizeLog2Min);
      prompt_len_q <= 32'd1;
      sample_q <= '0;
      sample_q.inv_temp <= SampleInvTempReset;
      tree_shape_q <= shape_of_word(TreeShapeReset);
      irq_status_q <= '0;
      irq_enable_q <= '0;
      perf_freeze_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_q);
      if (global_commit) begin
        case (addr)
          RegRunCfg: begin
            run_cfg_q <= '0;
            run_cfg_q.mode <= write_mode;
            run_cfg_q.depth <= write_depth;
            run_cfg_q.eos_enable <= write_eos_enable;
          end
          RegMaxTokens: max_tokens_q <= wdata;
          RegEosId: eos_id_q <= wdata[TokenW-1:0];
          RegHistBaseLo: hist_base_q[31:0] <= wdata;
          RegHistBaseHi: hist_base_q[ExtAddrW-1:32] <= wdata[ExtAddrW-33:0];
          RegHistSizeLog2: hist_size_log2_q <= wdata[4:0];
          RegPromptLen: prompt_len_q <= wdata;
          RegSampleCtrl: sample_q.enable <= wdata[SampleCtrlEnable];
          RegSampleSeedLo: sample_q.seed[31:0] <= wdata;
          RegSampleSeedHi: sample_q.seed[63:32] <= wdata;
          RegSampleInvTemp: sample_q.inv_temp <= wdata;
          RegTreeShape: tree_shape_q <= write_shape;
          RegIrqEnable: irq_enable_q <= wdata[NumIrqs-1:0];
          RegPerfCtrl: perf_freeze_q <= wdata[PerfFreeze];
          default: ;
        endcase
      end
    end
  end

  // Pulses
  assign run_start_o = global_commit && addr == RegRunCtrl && wdata[RunCtrlStart];
  assign run_stop_o = global_commit && addr == RegRunCtrl && wdata[RunCtrlStop];
  assign ctx_abort_o = (global_commit && addr == RegCtxAbort) ? wdata[NumCtx-1:0] : '0;
  assign perf_clear = global_commit && addr == RegPerfCtrl && wdata[PerfClear];
  assign irq_o = irq_q;

  always_comb begin
    run_cfg_o.mode = run_cfg_q.mode;
    run_cfg_o.depth = run_cfg_q.depth;
    run_cfg_o.max_tokens = max_tokens_q;
    run_cfg_o.eos_enable = run_cfg_q.eos_enable;
    run_cfg_o.eos_id = eos_id_q;
    run_cfg_o.hist_base = hist_base_q;
    run_cfg_o.hist_size_log2 = hist_size_log2_q;
    run_cfg_o.prompt_len = prompt_len_q;
    run_cfg_o.sample = sample_q;
    run_cfg_o.tree_shape = tree_shape_q;
  end

  // Context banks
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx
    fn_regs_ctx #(
        .CTX(ctx_t'(ctx))
    ) u_ctx (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .accept_i         (accept_write || accept_read),
        .accept_offset_i  (request_offset),
        .write_i          (write_go && bank_hit[ctx] && strobe_ok),
        .read_i           (read_go && bank_hit[ctx]),
        .offset_i         (bank_offset),
        .wdata_i          (wdata),
        .run_active_i     (run_active_i),
        .error_o          (bank_error[ctx]),
        .rdata_o          (bank_rdata[ctx]),
        .layer_marker_i   (layer_marker_i[ctx]),
        .step_start_i     (step_start_i[ctx]),
        .bank_switch_i    (bank_switch_i[ctx]),
        .ctx_idle_i       (ctx_idle_i[ctx]),
        .arm_taken_o      (arm_taken[ctx]),
        .load_fault_o     (load_fault[ctx]),
        .prog_load_valid_o(prog_load_valid_o[ctx]),
        .prog_load_ready_i(prog_load_ready_i[ctx]),
        .prog_load_o      (prog_load_o[ctx]),
        .prog_load_done_i (prog_load_done_i[ctx]),
        .prog_load_error_i(prog_load_error_i[ctx]),
        .bank_valid_i     (bank_valid_i[ctx]),
        .active_bank_i    (active_bank_i[ctx]),
        .cfg_o            (ctx_cfg_o[ctx]),
        .kv_seed_len_o    (kv_seed_len_o[ctx]),
        .wdog_limit_o     (wdog_limit_o[ctx]),
        .retry_budget_o   (retry_budget_o[ctx]),
        .kv_cap_next_o    (kv_cap_next_o[ctx]),
        .status_i         (ctx_status_i[ctx]),
        .squash_faults_i  (squash_faults[ctx]),
        .fault_valid_i    (fault_valid_i && fault_i.ctx == ctx_t'(ctx)),
        .fault_i          (fault_i)
    );
  end

  // Counters
  fn_regs_perf u_perf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .count_i        (run_active_i && !perf_freeze_q),
      .clear_i        (perf_clear),
      .events_i       (perf_i),
      .read_i         (read_go),
      .addr_i         (addr),
      .hit_o          (perf_hit),
      .rdata_o        (perf_rdata),
      .squash_faults_o(squash_faults)
  );

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q <= RespOkay;
      r_valid_q <= 1'b0;
      r_q <= '0;
    end else begin
      if (write_go) begin
        b_valid_q <= 1'b1;
        if (!strobe_ok) begin
          b_resp_q <= RespSlverr;
        end else if (bank_hit != '0) begin
          b_resp_q <= (bank_error & bank_hit) != '0 ? RespSlverr : RespOkay;
        end else begin
          b_resp_q <= global_error ? RespSlverr : RespOkay;
        end
      end else if (s_axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
      if (read_go) begin
        r_valid_q <= 1'b1;
        if (bank_hit != '0) begin
          r_q.data <= bank_rdata[bank_hit[1]];
          r_q.resp <= (bank_error & bank_hit) != '0 ? RespSlverr : RespOkay;
        end else begin
          r_q.data <= global_read_ok ? global_rdata : '0;
          r_q.resp <= global_read_ok ? RespOkay : RespSlverr;
        end
      end else if (s_axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    s_axil_rsp_o = '0;
    s_axil_rsp_o.aw_ready = accept_write;
    s_axil_rsp_o.w_ready = accept_write;
    s_axil_rsp_o.ar_ready = accept_read;
    s_axil_rsp_o.b_valid = b_valid_q;
    s_axil_rsp_o.b_resp = b_resp_q;
    s_axil_rsp_o.r_valid = r_valid_q;
    s_axil_rsp_o.r = r_q;
  end

  // Assertions
  `FN_ASSERT(a_one_access, !(write_go && read_go))
  `FN_ASSERT_ONEHOT0(a_bank_onehot, bank_hit)
  `FN_ASSERT(a_bank_matches_addr, access_q |-> bank_hit == bank_of(addr))
  `FN_ASSERT(a_b_hold, b_valid_q && !s_axil_req_i.b_ready |=> b_valid_q && $stable(b_resp_q))
  `FN_ASSERT(a_r_hold, r_valid_q && !s_axil_req_i.r_ready |=> r_valid_q && $stable(r_q))
  `FN_ASSERT_KNOWN(a_irq_known, irq_o)
  `FN_ASSERT(a_sample_stopped, run_active_i |=> $stable(sample_q))
  `FN_ASSERT(a_tree_shape_legal, shape_legal(tree_shape_q))

endmodule
