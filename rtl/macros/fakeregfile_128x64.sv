// Simulation model of the PDK's 128 x 64 register file macro with one read and one write port

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // Words start unknown, so a read of a word never written returns X in a four-state simulator
  logic [63:0] storage[128];

  // A read of the word being written returns the old contents
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

`ifndef SYNTHESIS
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read control input");
    end
  end

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown({waddr_in, wmask_in}))) begin
      $error("%m: unknown write control input");
    end
  end
`endif

endmodule
