// Control outputs of the fault unit netlist

`include "fn_known.svh"

module fn_fault_known
  import fn_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fault_valid_o,
    input logic [NumCtx-1:0] abort_req_o,
    input logic [NumCtx-1:0] fault_abort_o,
    input logic [NumCtx-1:0] aborting_o,
    input logic [NumCtx-1:0] retry_allowed_o
);

  `FN_KNOWN_OUTPUTS("fn_fault", {fault_valid_o, abort_req_o, fault_abort_o, aborting_o,
                                 retry_allowed_o})

endmodule

bind fn_fault fn_fault_known u_known (.*);
