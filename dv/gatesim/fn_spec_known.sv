// Control outputs of the speculation controller netlist

`include "fn_known.svh"

module fn_spec_known
  import fn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    launch_valid_o,
    input logic       [NumCtx-1:0] squash_req_o,
    input logic       [NumCtx-1:0] parked_o,
    input ctx_state_e [NumCtx-1:0] ctx_state_o,
    input logic                    hist_fault_valid_o,
    input logic                    hist_read_fault_valid_o,
    input logic                    cmd_ready_o,
    input logic                    cpl_valid_o,
    input logic                    hist_req_valid_o,
    input logic                    run_active_o,
    input logic                    run_done_o,
    input logic                    token_commit_o,
    input logic                    squash_event_o
);

  `FN_KNOWN_OUTPUTS("fn_spec", {launch_valid_o, squash_req_o, parked_o, ctx_state_o,
                                hist_fault_valid_o, hist_read_fault_valid_o, cmd_ready_o,
                                cpl_valid_o, hist_req_valid_o, run_active_o, run_done_o,
                                token_commit_o, squash_event_o})

endmodule

bind fn_spec fn_spec_known u_known (.*);
