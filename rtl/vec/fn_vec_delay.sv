// Fixed delay line for side data of the vector pipelines

module fn_vec_delay #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  if (DEPTH == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_shift
    logic [WIDTH-1:0] stage_q[DEPTH];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int index = 1; index < DEPTH; index++) begin
        stage_q[index] <= stage_q[index-1];
      end
    end

    assign data_o = stage_q[DEPTH-1];
  end

endmodule
