// Register port testbench of the sampling run settings: reset values, read-back, the 1/T range,
// partial strobes and the refusal of every write while a run is active

`timescale 1ns / 1ps

module tb_fn_regs_sample;
  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_axi_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Rounds = 60;

  `include "regs_tb_dut.svh"

  int unsigned refused = 0;

  // Model of the group
  logic model_enable;
  logic [63:0] model_seed;
  logic [31:0] model_inv_temp;

  function automatic bit inv_temp_ok(logic [31:0] value);
    return !value[31] && value[30:23] != 8'h00 && value[30:23] != 8'hFF;
  endfunction

  function automatic logic [31:0] random_inv_temp();
    case ($urandom_range(
        7, 0
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000 | $urandom;
      2: return 32'h7F80_0000;
      3: return 32'h7FC0_0000 | $urandom_range(32'h3F_FFFF, 0);
      4: return $urandom_range(32'h007F_FFFF, 1);
      5: return {1'b0, 8'hFE, 23'($urandom)};
      6: return {1'b0, 8'h01, 23'($urandom)};
      default: return {1'b0, 8'($urandom_range(254, 1)), 23'($urandom)};
    endcase
  endfunction

  task automatic check_group(input string when);
    read_check(RegSampleCtrl, 32'(model_enable));
    read_check(RegSampleSeedLo, model_seed[31:0]);
    read_check(RegSampleSeedHi, model_seed[63:32]);
    read_check(RegSampleInvTemp, model_inv_temp);
    check({"run_cfg_o enable ", when}, 64'(run_cfg.sample.enable), 64'(model_enable));
    check({"run_cfg_o seed ", when}, run_cfg.sample.seed, model_seed);
    check({"run_cfg_o 1/T ", when}, 64'(run_cfg.sample.inv_temp), 64'(model_inv_temp));
  endtask

  // One random write to the group, refused while the run is active
  task automatic random_write();
    logic [31:0] value;
    logic [3:0] strobe;
    bit ok;
    reg_addr_t addr;
    strobe = $urandom_range(9, 0) == 0 ? 4'($urandom_range(14, 0)) : 4'hF;
    value  = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: addr = RegSampleCtrl;
      1: addr = RegSampleSeedLo;
      2: addr = RegSampleSeedHi;
      default: begin
        addr  = RegSampleInvTemp;
        value = random_inv_temp();
      end
    endcase
    ok = !run_active && strobe == 4'hF && (addr != RegSampleInvTemp || inv_temp_ok(value));
    write(addr, value, ok ? RespOkay : RespSlverr, strobe);
    if (!ok) refused++;
    if (ok) begin
      case (addr)
        RegSampleCtrl: model_enable = value[SampleCtrlEnable];
        RegSampleSeedLo: model_seed[31:0] = value;
        RegSampleSeedHi: model_seed[63:32] = value;
        default: model_inv_temp = value;
      endcase
    end
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "FAIL tb_fn_regs_sample: watchdog");
  end

  initial begin
    req = '0;
    layer_marker = '0;
    step_start = '0;
    bank_switch = '0;
    ctx_idle = '1;
    run_active = 1'b0;
    run_done = 1'b0;
    ctx_status = '0;
    token_commit = 1'b0;
    parked = '0;
    fault_valid = 1'b0;
    fault = '0;
    perf = '0;
    prog_load_ready = '0;
    prog_load_done = '0;
    prog_load_error = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Reset values
    model_enable = 1'b0;
    model_seed = '0;
    model_inv_temp = SampleInvTempReset;
    check_group("after reset");

    // Stopped and running by turns
    for (int round = 0; round < Rounds; round++) begin
      @(negedge clk_i);
      run_active = round % 3 == 2;
      repeat (8) random_write();
      check_group(run_active ? "while running" : "while stopped");
    end

    // Every write refused once more while running, whatever its value
    @(negedge clk_i);
    run_active = 1'b1;
    write(RegSampleCtrl, ~32'(model_enable), RespSlverr);
    write(RegSampleSeedLo, ~model_seed[31:0], RespSlverr);
    write(RegSampleSeedHi, ~model_seed[63:32], RespSlverr);
    write(RegSampleInvTemp, 32'h4000_0000 ^ {9'd0, model_inv_temp[22:0]}, RespSlverr);
    check_group("after refused writes");
    @(negedge clk_i);
    run_active = 1'b0;

    $display("tb_fn_regs_sample: %0d checks, %0d writes refused", checks, refused);
    if (refused == 0) begin
      errors++;
      $error("no write was refused");
    end
    if (errors == 0) $display("PASS tb_fn_regs_sample");
    else $display("FAIL tb_fn_regs_sample: %0d errors", errors);
    $finish;
  end

endmodule
