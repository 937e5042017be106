// Control outputs of the fault unit netlist must be known once reset has been applied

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
              {fault_valid_o, abort_req_o, fault_abort_o, aborting_o, retry_allowed_o}
          )) begin
        $error("fn_fault: a control output is unknown after reset");
      end
    end
  end

  final begin
    if (checked_cycles == 0) $error("fn_fault: reset never released, no output checked");
    else $display("gate level: fn_fault control outputs known over %0d cycles", checked_cycles);
  end

endmodule

bind fn_fault fn_fault_known u_known (.*);
