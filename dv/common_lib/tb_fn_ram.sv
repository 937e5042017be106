// Testbench for the RAM wrappers in flops and in tiled macros

module tb_fn_ram;

  localparam int BENCHES_1P = 4;
  localparam int BENCHES_1R1W = 3;
  localparam int OPERATIONS = 6000;
  localparam int WATCHDOG_CYCLES = OPERATIONS + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors_1p[BENCHES_1P];
  int errors_1r1w[BENCHES_1R1W];
  int collisions[BENCHES_1R1W];
  logic [BENCHES_1P-1:0] done_1p;
  logic [BENCHES_1R1W-1:0] done_1r1w;

  always #5 clk = ~clk;

  // Flops, 2 x 2 tiles of 256 x 256, two 64 x 256 side by side, one 64 x 256 part used
  ram_1p_bench #(
      .WIDTH(64),
      .DEPTH(32),
      .OPERATIONS(OPERATIONS)
  ) u_1p_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors_1p[0]),
      .done_o  (done_1p[0])
  );

  ram_1p_bench #(
      .WIDTH(300),
      .DEPTH(512),
      .OPERATIONS(OPERATIONS)
  ) u_1p_tiled (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors_1p[1]),
      .done_o  (done_1p[1])
  );

  ram_1p_bench #(
      .WIDTH(512),
      .DEPTH(64),
      .OPERATIONS(OPERATIONS)
  ) u_1p_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors_1p[2]),
      .done_o  (done_1p[2])
  );

  ram_1p_bench #(
      .WIDTH(200),
      .DEPTH(32),
      .OPERATIONS(OPERATIONS)
  ) u_1p_shallow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors_1p[3]),
      .done_o  (done_1p[3])
  );

  // Flops, the tensor engine's 128 x 256, and 4 x 2 tiles of 128 x 64
  ram_1r1w_bench #(
      .WIDTH(64),
      .DEPTH(16),
      .OPERATIONS(OPERATIONS)
  ) u_1r1w_flops (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .errors_o    (errors_1r1w[0]),
      .collisions_o(collisions[0]),
      .done_o      (done_1r1w[0])
  );

  ram_1r1w_bench #(
      .WIDTH(256),
      .DEPTH(128),
      .OPERATIONS(OPERATIONS)
  ) u_1r1w_tensor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .errors_o    (errors_1r1w[1]),
      .collisions_o(collisions[1]),
      .done_o      (done_1r1w[1])
  );

  ram_1r1w_bench #(
      .WIDTH(100),
      .DEPTH(512),
      .OPERATIONS(OPERATIONS)
  ) u_1r1w_tiled (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .errors_o    (errors_1r1w[2]),
      .collisions_o(collisions[2]),
      .done_o      (done_1r1w[2])
  );

  initial begin
    automatic int errors = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done_1p && &done_1r1w);
    foreach (errors_1p[index]) errors += errors_1p[index];
    foreach (errors_1r1w[index]) begin
      errors += errors_1r1w[index];
      if (collisions[index] == 0) begin
        errors++;
        $error("bench %0d never read the word being written", index);
      end
    end
    if (errors == 0) begin
      $display("PASS tb_fn_ram");
    end else begin
      $display("FAIL tb_fn_ram: %0d mismatches", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_fn_ram: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
