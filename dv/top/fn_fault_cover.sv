// Test plan cover point at the fault unit's ports, bound into the top-level testbenches

module fn_fault_cover
  import fn_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input epoch_t [NumCtx-1:0] epoch_i,
    input logic                sched_fault_valid_i,
    input fault_t              sched_fault_i
);

  // Decode and counter faults are registered in the scheduler, so one found in the cycle an
  // abort or squash bumps the epoch arrives here a cycle later with the epoch before the bump
  cp_fault_at_abort_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_fault_valid_i && sched_fault_i.epoch != epoch_i[sched_fault_i.ctx]);

endmodule

bind fn_fault fn_fault_cover u_fn_fault_cover (.*);
