// Control outputs of the register file netlist

`include "fn_known.svh"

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

  `FN_KNOWN_OUTPUTS("fn_regs", {s_axil_rsp_o.aw_ready, s_axil_rsp_o.w_ready, s_axil_rsp_o.b_valid,
                                s_axil_rsp_o.ar_ready, s_axil_rsp_o.r_valid, irq_o,
                                prog_load_valid_o, run_start_o, run_stop_o, ctx_abort_o})

endmodule

bind fn_regs fn_regs_known u_known (.*);
