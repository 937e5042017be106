// Control outputs of the decompressor netlist

`include "fn_known.svh"

module fn_vqdec_known
  import fn_pkg::*;
  import fn_axi_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input nm_rd_req_t              m_axi_nm_req_o,
    input logic       [NumCtx-1:0] busy_o,
    input logic       [NumCtx-1:0] cmd_ready_o,
    input logic       [NumCtx-1:0] cpl_valid_o,
    input logic                    draft_valid_o,
    input logic       [       1:0] spad_wr_valid_o,
    input logic                    fault_valid_o,
    input logic       [NumCtx-1:0] stale_error_o,
    input logic                    cb_read_o
);

  `FN_KNOWN_OUTPUTS("fn_vqdec", {m_axi_nm_req_o.ar_valid, m_axi_nm_req_o.r_ready, busy_o,
                                 cmd_ready_o, cpl_valid_o, draft_valid_o, spad_wr_valid_o,
                                 fault_valid_o, stale_error_o, cb_read_o})

endmodule

bind fn_vqdec fn_vqdec_known u_known (.*);
