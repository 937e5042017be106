// Shadow and active register set of one context, with arming.
// Host writes go to the shadow set and mark each register dirty. ARM turns the dirty bits into
// an armed mask, and the armed registers are copied into the active set at a layer marker, a
// step start or the first step start after a new program has loaded.

`include "fn_assert.svh"

module fn_regs_ctx
  import fn_pkg::*;
  import fn_regs_pkg::*;
#(
    parameter ctx_t CTX = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Host access, already decoded to this bank. The offset of an access arrives with
    // accept_i, a cycle ahead of its write_i or read_i.
    input  logic             accept_i,
    input  reg_addr_t        accept_offset_i,
    input  logic             write_i,
    input  logic             read_i,
    input  reg_addr_t        offset_i,
    input  logic      [31:0] wdata_i,
    input  logic             run_active_i,
    output logic             error_o,
    output logic      [31:0] rdata_o,

    // Arming events
    input  logic layer_marker_i,
    input  logic step_start_i,
    input  logic bank_switch_i,
    input  logic ctx_idle_i,
    output logic arm_taken_o,
    output logic load_fault_o,

    // Program load
    output logic       prog_load_valid_o,
    input  logic       prog_load_ready_i,
    output prog_load_t prog_load_o,
    input  logic       prog_load_done_i,
    input  logic       prog_load_error_i,
    input  logic       bank_valid_i,
    input  logic       active_bank_i,

    // Direct registers and status
    output ctx_cfg_t           cfg_o,
    output logic        [31:0] kv_seed_len_o,
    output logic        [31:0] wdog_limit_o,
    output logic        [ 7:0] retry_budget_o,
    output logic        [ 3:0] kv_cap_next_o,
    input  ctx_status_t        status_i,
    input  logic        [15:0] squash_faults_i,
    input  logic               fault_valid_i,
    input  fault_t             fault_i
);

  // Shadow register indices
  typedef logic [6:0] shadow_index_t;
  localparam shadow_index_t RegProgBaseLo = 7'd0;
  localparam shadow_index_t RegProgBaseHi = 7'd1;
  localparam shadow_index_t RegProgLen = 7'd2;
  localparam shadow_index_t RegLayerSize = 7'd3;  // four registers
  localparam shadow_index_t RegKvBaseLo = 7'd7;
  localparam shadow_index_t RegKvBaseHi = 7'd8;
  localparam shadow_index_t RegKvCap = 7'd9;
  localparam shadow_index_t RegTbWinBase = 7'd10;
  localparam shadow_index_t RegTbWinLimit = 7'd11;
  localparam shadow_index_t RegBase = 7'd12;  // twelve registers, LO and HI of BASE2 to BASE7
  localparam shadow_index_t RegRotN = 7'd24;
  localparam shadow_index_t RegRotUpper = 7'd25;
  localparam shadow_index_t RegRotLower = 7'd26;
  localparam shadow_index_t RegHmatUpper = 7'd27;  // 32 rows
  localparam shadow_index_t RegHmatLower = 7'd59;  // 32 rows
  localparam int unsigned NumShadow = 91;

  localparam int unsigned MaxProgLen = ProgDepth;
  localparam int unsigned RotNMax = 16384;

  typedef logic [NumShadow-1:0] shadow_mask_t;

  // Register classes
  function automatic shadow_mask_t class_mask(int unsigned first, int unsigned count);
    shadow_mask_t mask;
    mask = '0;
    for (int unsigned index = 0; index < NumShadow; index++) begin
      if (index >= first && index < first + count) begin
        mask[index] = 1'b1;
      end
    end
    return mask;
  endfunction

  localparam shadow_mask_t ProgramClass = class_mask(32'(RegProgBaseLo), 3);
  localparam shadow_mask_t LayerClass = class_mask(32'(RegLayerSize), NumLayerSizes);

  // Load tracking
  typedef enum logic [1:0] {
    LoadIdle    = 2'd0,
    LoadRequest = 2'd1,
    LoadBusy    = 2'd2,
    LoadDone    = 2'd3
  } load_state_e;

  logic [NumShadow-1:0][31:0] shadow_q;
  logic [NumShadow-1:0][31:0] active_q;
  shadow_mask_t dirty_q, dirty_d;
  shadow_mask_t armed_q, armed_d;
  shadow_mask_t take;
  load_state_e load_state_q, load_state_d;
  logic [31:0] kv_seed_len_q;
  logic [31:0] wdog_limit_q;
  logic [7:0] retry_budget_q;
  logic [3:0] fault_cause_q;
  epoch_t fault_epoch_q;
  logic fault_valid_q;
  ext_addr_t fault_addr_q;

  logic pending;
  logic loading;
  logic shadow_hit_q;
  shadow_index_t shadow_index_q;
  logic value_ok;
  logic write_shadow;
  logic arm_write;
  logic direct_write;

  assign pending = |armed_q;
  assign loading = load_state_q inside {LoadRequest, LoadBusy};

  // Shadow register at a bank offset
  typedef struct packed {
    logic hit;
    shadow_index_t index;
  } shadow_decode_t;

  function automatic shadow_decode_t decode_shadow(reg_addr_t offset);
    shadow_decode_t decode;
    decode.hit   = 1'b1;
    decode.index = '0;
    casez (offset)
      CtxProgBaseLo: decode.index = RegProgBaseLo;
      CtxProgBaseHi: decode.index = RegProgBaseHi;
      CtxProgLen: decode.index = RegProgLen;
      CtxLayerSize0: decode.index = RegLayerSize;
      CtxLayerSize1: decode.index = RegLayerSize + 7'd1;
      CtxLayerSize2: decode.index = RegLayerSize + 7'd2;
      CtxLayerSize3: decode.index = RegLayerSize + 7'd3;
      CtxKvBaseLo: decode.index = RegKvBaseLo;
      CtxKvBaseHi: decode.index = RegKvBaseHi;
      CtxKvCapLog2: decode.index = RegKvCap;
      CtxTbWinBase: decode.index = RegTbWinBase;
      CtxTbWinLimit: decode.index = RegTbWinLimit;
      CtxRotN: decode.index = RegRotN;
      CtxRotUpper: decode.index = RegRotUpper;
      CtxRotLower: decode.index = RegRotLower;
      default: begin
        if (offset >= CtxBaseLo2 && offset < CtxBaseLo2 + 12'h30) begin
          decode.index = RegBase + 7'((offset - CtxBaseLo2) >> 2);
        end else if (offset >= CtxHmatUpper && offset < CtxHmatUpper + 12'h100) begin
          decode.index = RegHmatUpper + 7'((offset - CtxHmatUpper) >> 2);
        end else begin
          decode.hit = 1'b0;
        end
      end
    endcase
    return decode;
  endfunction

  function automatic shadow_mask_t select_of(logic hit, shadow_index_t index);
    return hit ? shadow_mask_t'(1) << index : '0;
  endfunction

  // Offset decode, registered as the port takes the access. The shadow word enables then start
  // from flops, because decoding them from the access address took the whole period.
  shadow_decode_t accept_decode;
  shadow_mask_t   shadow_select_q;

  assign accept_decode = decode_shadow(accept_offset_i);

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      shadow_hit_q <= accept_decode.hit;
      shadow_index_q <= accept_decode.index;
      shadow_select_q <= select_of(accept_decode.hit, accept_decode.index);
    end
  end

  // Value checks
  always_comb begin
    value_ok = 1'b1;
    if (shadow_select_q[RegProgBaseLo] && wdata_i[4:0] != '0) value_ok = 1'b0;
    if (shadow_select_q[RegProgLen] && (wdata_i == '0 || wdata_i > MaxProgLen)) value_ok = 1'b0;
    if (shadow_select_q[RegKvCap] && (wdata_i < KvCapLog2Min || wdata_i > KvCapLog2Max)) begin
      value_ok = 1'b0;
    end
    if (shadow_select_q[RegTbWinLimit] && wdata_i > TbWords) value_ok = 1'b0;
    if (shadow_select_q[RegRotN] && wdata_i >= RotNMax) value_ok = 1'b0;
    if ((shadow_select_q[RegRotUpper] || shadow_select_q[RegRotLower]) &&
        (wdata_i[2:0] < 3'd1 || wdata_i[2:0] > 3'd6)) begin
      value_ok = 1'b0;
    end
  end

  // Write decode
  always_comb begin
    write_shadow = 1'b0;
    arm_write = 1'b0;
    direct_write = 1'b0;
    error_o = 1'b0;
    if (write_i) begin
      if (shadow_hit_q) begin
        if (pending || !value_ok) begin
          error_o = 1'b1;
        end else begin
          write_shadow = 1'b1;
        end
      end else begin
        case (offset_i)
          CtxArm: begin
            if (pending) begin
              error_o = 1'b1;
            end else begin
              arm_write = wdata_i[0];
            end
          end
          CtxKvSeedLen: begin
            if (run_active_i) begin
              error_o = 1'b1;
            end else begin
              direct_write = 1'b1;
            end
          end
          CtxWdogLimit, CtxRetryBudget: direct_write = 1'b1;
          default: error_o = 1'b1;
        endcase
      end
    end else if (read_i) begin
      case (offset_i)
        CtxArm, CtxKvSeedLen, CtxKvLen, CtxWdogLimit, CtxRetryBudget, CtxFaultInfo, CtxFaultAddrLo,
            CtxFaultAddrHi, CtxStatus, CtxSquashFaults:
        error_o = 1'b0;
        default: error_o = !shadow_hit_q;
      endcase
    end
  end

  // Take rules
  logic load_ok;
  assign load_ok = load_state_q == LoadDone;

  always_comb begin
    take = '0;
    if ((armed_q & ProgramClass) != '0) begin
      if (load_ok && (ctx_idle_i || (step_start_i && bank_switch_i))) begin
        take = armed_q;
      end
    end else if (ctx_idle_i || step_start_i) begin
      take = armed_q;
    end else if (layer_marker_i) begin
      take = armed_q & LayerClass;
    end
  end

  // Arming and dirty bits
  always_comb begin
    armed_d = armed_q & ~take;
    dirty_d = dirty_q;
    if (write_shadow) begin
      dirty_d = dirty_d | shadow_select_q;
    end
    if (arm_write) begin
      armed_d = dirty_q;
      dirty_d = '0;
    end
    if (load_state_q == LoadBusy && prog_load_done_i && prog_load_error_i) begin
      armed_d = '0;
    end
  end

  // A failed program load drops the armed set without taking it and is recorded as a fault,
  // while the running program carries on from its own bank
  logic load_failed;
  assign load_failed  = load_state_q == LoadBusy && prog_load_done_i && prog_load_error_i;
  assign arm_taken_o  = pending && armed_d == '0 && !load_failed;
  assign load_fault_o = load_failed;

  // Program load sequence
  always_comb begin
    load_state_d = load_state_q;
    case (load_state_q)
      LoadIdle: begin
        if (arm_write && (dirty_q & ProgramClass) != '0) begin
          load_state_d = LoadRequest;
        end
      end
      LoadRequest: begin
        if (prog_load_ready_i) begin
          load_state_d = LoadBusy;
        end
      end
      LoadBusy: begin
        if (prog_load_done_i) begin
          load_state_d = prog_load_error_i ? LoadIdle : LoadDone;
        end
      end
      LoadDone: begin
        if ((take & ProgramClass) != '0) begin
          load_state_d = LoadIdle;
        end
      end
      default: load_state_d = LoadIdle;
    endcase
  end

  assign prog_load_valid_o  = load_state_q == LoadRequest;
  assign prog_load_o.base   = {shadow_q[RegProgBaseHi][7:0], shadow_q[RegProgBaseLo]};
  assign prog_load_o.length = shadow_q[RegProgLen][ProgAddrW:0];

  // Shadow and active values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      active_q <= '0;
      shadow_q[RegProgLen] <= 32'd1;
      active_q[RegProgLen] <= 32'd1;
      shadow_q[RegKvCap] <= 32'(KvCapLog2Min);
      active_q[RegKvCap] <= 32'(KvCapLog2Min);
      shadow_q[RegTbWinLimit] <= 32'(TbWords);
      active_q[RegTbWinLimit] <= 32'(TbWords);
      shadow_q[RegRotUpper] <= 32'd1;
      active_q[RegRotUpper] <= 32'd1;
      shadow_q[RegRotLower] <= 32'd1;
      active_q[RegRotLower] <= 32'd1;
    end else begin
      for (int unsigned index = 0; index < NumShadow; index++) begin
        if (write_shadow && shadow_select_q[index]) begin
          shadow_q[index] <= wdata_i;
        end
        if (take[index]) begin
          active_q[index] <= shadow_q[index];
        end
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
      armed_q <= '0;
      load_state_q <= LoadIdle;
      kv_seed_len_q <= '0;
      wdog_limit_q <= '0;
      retry_budget_q <= '0;
      fault_valid_q <= 1'b0;
      fault_cause_q <= '0;
      fault_epoch_q <= '0;
      fault_addr_q <= '0;
    end else begin
      dirty_q <= dirty_d;
      armed_q <= armed_d;
      load_state_q <= load_state_d;
      if (direct_write) begin
        case (offset_i)
          CtxKvSeedLen: kv_seed_len_q <= wdata_i;
          CtxWdogLimit: wdog_limit_q <= wdata_i;
          CtxRetryBudget: retry_budget_q <= wdata_i[7:0];
          default: ;
        endcase
      end
      if (fault_valid_i) begin
        fault_valid_q <= 1'b1;
        fault_cause_q <= fault_i.cause;
        fault_epoch_q <= fault_i.epoch;
        fault_addr_q  <= fault_i.addr;
      end else if (load_failed) begin
        fault_valid_q <= 1'b1;
        fault_cause_q <= FaultAxiSlverr;
        fault_epoch_q <= status_i.epoch;
        fault_addr_q  <= prog_load_o.base;
      end
    end
  end

  // Read data
  always_comb begin
    rdata_o = '0;
    if (shadow_hit_q) begin
      rdata_o = shadow_q[shadow_index_q];
    end else begin
      case (offset_i)
        CtxArm: rdata_o = 32'({active_bank_i, bank_valid_i, loading, pending});
        CtxKvSeedLen: rdata_o = kv_seed_len_q;
        CtxKvLen: rdata_o = status_i.kv_len;
        CtxWdogLimit: rdata_o = wdog_limit_q;
        CtxRetryBudget: rdata_o = 32'(retry_budget_q);
        CtxFaultInfo: rdata_o = {fault_valid_q, 15'd0, fault_epoch_q, 4'd0, fault_cause_q};
        CtxFaultAddrLo: rdata_o = fault_addr_q[31:0];
        CtxFaultAddrHi: rdata_o = 32'(fault_addr_q[ExtAddrW-1:32]);
        CtxSquashFaults: rdata_o = 32'(squash_faults_i);
        CtxStatus: begin
          rdata_o = 32'({
            status_i.queue_empty,
            status_i.drained,
            bank_valid_i,
            active_bank_i,
            status_i.epoch,
            5'd0,
            status_i.state
          });
        end
        default: rdata_o = '0;
      endcase
    end
  end

  // Active configuration
  always_comb begin
    cfg_o = '0;
    for (int unsigned index = 0; index < NumLayerSizes; index++) begin
      cfg_o.layer_size[index] = active_q[32'(RegLayerSize)+index][SizeW-1:0];
    end
    cfg_o.kv_base = {active_q[RegKvBaseHi][7:0], active_q[RegKvBaseLo]};
    cfg_o.kv_cap_log2 = active_q[RegKvCap][3:0];
    cfg_o.tb_win_base = active_q[RegTbWinBase][TbAddrW-1:0];
    cfg_o.tb_win_limit = active_q[RegTbWinLimit][TbAddrW:0];
    for (int unsigned index = 0; index < NumBaseRegsFromHost; index++) begin
      cfg_o.base[index] = {active_q[32'(RegBase)+2*index+1][7:0], active_q[32'(RegBase)+2*index]};
    end
    cfg_o.rot.n = active_q[RegRotN][14:0];
    cfg_o.rot.upper.k = active_q[RegRotUpper][2:0];
    cfg_o.rot.upper.m = 6'(active_q[RegRotUpper][12:8]) + 6'd1;
    cfg_o.rot.upper.blocks = active_q[RegRotUpper][23:16];
    cfg_o.rot.lower.k = active_q[RegRotLower][2:0];
    cfg_o.rot.lower.m = 6'(active_q[RegRotLower][12:8]) + 6'd1;
    cfg_o.rot.lower.blocks = active_q[RegRotLower][23:16];
    for (int unsigned row = 0; row < HmatOrderMax; row++) begin
      cfg_o.rot.hmat_upper[row] = active_q[32'(RegHmatUpper)+row];
      cfg_o.rot.hmat_lower[row] = active_q[32'(RegHmatLower)+row];
    end
  end

  assign kv_seed_len_o  = kv_seed_len_q;
  assign wdog_limit_o   = wdog_limit_q;
  assign retry_budget_o = retry_budget_q;

  // Capacity a pending program switch will activate. Shadow writes are refused while an arm is
  // pending, so the shadow value is the armed one until the switch takes it.
  assign kv_cap_next_o  = shadow_q[RegKvCap][3:0];

  // Assertions
  `FN_ASSERT(a_take_only_armed, (take & ~armed_q) == '0)
  `FN_ASSERT(a_no_shadow_write_pending, !(write_shadow && pending))
  `FN_ASSERT(a_load_done_only_busy, prog_load_done_i |-> load_state_q == LoadBusy)
  `FN_ASSERT(a_one_access, !(write_i && read_i))
  `FN_ASSERT(a_select_matches_index, write_i || read_i |-> shadow_select_q == select_of(
                                     shadow_hit_q, shadow_index_q))
  `FN_ASSERT(a_fault_ctx, fault_valid_i |-> fault_i.ctx == CTX)

endmodule
