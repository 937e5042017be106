// Simulation model of the PDK's 64 x 256 one-port RAM macro

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // Words start unknown, so a read of a word never written returns X in a four-state simulator
  logic [255:0] storage[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%m: unknown control input");
    end
  end
`endif

endmodule
