// Control outputs of the speculation controller netlist must be known once reset has been applied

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
    input logic                    cmd_ready_o,
    input logic                    cpl_valid_o,
    input logic                    hist_req_valid_o,
    input logic                    run_active_o,
    input logic                    run_done_o,
    input logic                    token_commit_o,
    input logic                    squash_event_o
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
                launch_valid_o,
                squash_req_o,
                parked_o,
                ctx_state_o,
                hist_fault_valid_o,
                cmd_ready_o,
                cpl_valid_o,
                hist_req_valid_o,
                run_active_o,
                run_done_o,
                token_commit_o,
                squash_event_o
              }
          )) begin
        $error("fn_spec: a control output is unknown after reset");
      end
    end
  end

  final begin
    if (checked_cycles == 0) $error("fn_spec: reset never released, no output checked");
    else $display("gate level: fn_spec control outputs known over %0d cycles", checked_cycles);
  end

endmodule

bind fn_spec fn_spec_known u_known (.*);
