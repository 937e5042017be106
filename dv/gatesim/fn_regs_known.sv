// Control outputs of the register file netlist must be known once reset has been applied

module fn_regs_known
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_regs_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input lite_rsp_t              s_axil_rsp_o,
    input logic                   irq_o,
    input logic      [NumCtx-1:0] prog_load_valid_o,
    input logic                   run_start_o,
    input logic                   run_stop_o,
    input logic      [NumCtx-1:0] ctx_abort_o
);

  logic reset_seen;
  int unsigned checked_cycles;

  initial begin
    reset_seen = 1'b0;
    checked_cycles = 0;
  end

  always @(negedge rst_ni) reset_seen <= 1'b1;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_ni === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(
              {
                s_axil_rsp_o.aw_ready,
                s_axil_rsp_o.w_ready,
                s_axil_rsp_o.b_valid,
                s_axil_rsp_o.ar_ready,
                s_axil_rsp_o.r_valid,
                irq_o,
                prog_load_valid_o,
                run_start_o,
                run_stop_o,
                ctx_abort_o
              }
          )) begin
        $error("fn_regs: a control output is unknown after reset");
      end
    end
  end

  final begin
    if (checked_cycles == 0) $error("fn_regs: reset never released, no output checked");
    else $display("gate level: fn_regs control outputs known over %0d cycles", checked_cycles);
  end

endmodule

bind fn_regs fn_regs_known u_known (.*);
