// Control outputs of the scheduler netlist

`include "fn_known.svh"

module fn_sched_known
  import fn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [       NumCtx-1:0] layer_marker_o,
    input logic [       NumCtx-1:0] step_start_o,
    input logic [       NumCtx-1:0] bank_switch_o,
    input logic [       NumCtx-1:0] prog_load_ready_o,
    input logic [       NumCtx-1:0] prog_load_done_o,
    input logic [       NumCtx-1:0] prog_load_error_o,
    input logic [       NumCtx-1:0] bank_valid_o,
    input logic [       NumCtx-1:0] active_bank_o,
    input logic [       NumCtx-1:0] first_issue_o,
    input logic [       NumCtx-1:0] squash_done_o,
    input logic [       NumCtx-1:0] squash_fault_o,
    input logic [       NumCtx-1:0] abort_o,
    input logic [       NumCtx-1:0] ctx_has_work_o,
    input logic [       NumCtx-1:0] ctx_progress_o,
    input logic [       NumCtx-1:0] ld_cmd_valid_o,
    input logic [       NumCtx-1:0] st_cmd_valid_o,
    input logic [       NumCtx-1:0] dwl_cmd_valid_o,
    input logic                     prog_rd_valid_o,
    input logic                     launch_ready_o,
    input logic                     end_valid_o,
    input logic                     fault_valid_o,
    input logic [NumCmpEngines-1:0] cmp_cmd_valid_o
);

  `FN_KNOWN_OUTPUTS("fn_sched", {layer_marker_o, step_start_o, bank_switch_o, prog_load_ready_o,
                                 prog_load_done_o, prog_load_error_o, bank_valid_o, active_bank_o,
                                 first_issue_o, squash_done_o, squash_fault_o, abort_o,
                                 ctx_has_work_o, ctx_progress_o, ld_cmd_valid_o, st_cmd_valid_o,
                                 dwl_cmd_valid_o, prog_rd_valid_o, launch_ready_o, end_valid_o,
                                 fault_valid_o, cmp_cmd_valid_o})

endmodule

bind fn_sched fn_sched_known u_known (.*);
