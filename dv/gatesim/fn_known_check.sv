// Outputs of a unit netlist that must be known once reset has been applied

module fn_known_check #(
    parameter string       Unit  = "unit",
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] outputs_i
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
      if ($isunknown(outputs_i)) $error("%s: a control output is unknown after reset", Unit);
    end
  end

  final begin
    if (checked_cycles == 0) $error("%s: reset never released, no output checked", Unit);
    else $display("gate level: %s control outputs known over %0d cycles", Unit, checked_cycles);
  end

endmodule
