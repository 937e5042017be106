// Testbench for the FP32 adder, multiplier and compare unit against the C reference

module tb_fn_fp32;
  import fn_fp_pkg::*;
  import fp_stimulus_pkg::*;

  localparam int VECTORS = 40000;
  localparam int WATCHDOG_CYCLES = 4 * VECTORS;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    longint      due;
    int unsigned a;
    int unsigned b;
    int unsigned expected;
    int unsigned flags;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checked_add = 0;
  int checked_mul = 0;
  int checked_max = 0;

  always #5 clk = ~clk;

  // Units under test
  logic add_valid, add_subtract, add_valid_out;
  fp32_t add_a, add_b, add_result;
  logic mul_valid, mul_valid_out;
  fp32_t mul_a, mul_b, mul_result;
  logic max_valid, max_valid_out, max_greater, max_equal, max_unordered;
  fp32_t max_a, max_b, max_result;

  fn_fp32_add u_add (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (add_valid),
      .used_i    (1'b1),
      .a_i       (add_a),
      .b_i       (add_b),
      .subtract_i(add_subtract),
      .valid_o   (add_valid_out),
      .result_o  (add_result)
  );

  fn_fp32_mul u_mul (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (mul_valid),
      .used_i  (1'b1),
      .a_i     (mul_a),
      .b_i     (mul_b),
      .valid_o (mul_valid_out),
      .result_o(mul_result)
  );

  fn_fp32_max u_max (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (max_valid),
      .used_i     (1'b1),
      .a_i        (max_a),
      .b_i        (max_b),
      .valid_o    (max_valid_out),
      .greater_o  (max_greater),
      .equal_o    (max_equal),
      .unordered_o(max_unordered),
      .max_o      (max_result)
  );

  expect_t add_queue[$];
  expect_t mul_queue[$];
  expect_t max_queue[$];

  // Directed operand pairs
  int unsigned directed_a[] = '{
      32'h3F80_0000,
      32'h8000_0000,
      32'h0000_0000,
      32'h7F80_0000,
      32'h7F7F_FFFF,
      32'h0080_0001,
      32'h3F80_0000,
      32'h3F80_0001,
      32'h0000_0001,
      32'h7FC0_0001,
      32'h0080_0000,
      32'h4B80_0000,
      32'h3F80_0000,
      32'h7F80_0000,
      32'h1F80_0000,
      32'h0000_0000,
      32'hFF80_0000,
      32'h3FFF_FFFF
  };
  int unsigned directed_b[] = '{
      32'hBF80_0000,
      32'h8000_0000,
      32'h8000_0000,
      32'hFF80_0000,
      32'h7F7F_FFFF,
      32'h8080_0000,
      32'h3380_0000,
      32'h3380_0000,
      32'h8000_0001,
      32'h3F80_0000,
      32'h3F00_0000,
      32'h3F80_0000,
      32'hB380_0000,
      32'h0000_0000,
      32'h1F80_0000,
      32'h0000_0001,
      32'h0000_0000,
      32'h3FFF_FFFF
  };

  function automatic void report(string unit, expect_t entry, int unsigned got);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s a=%08h b=%08h expected %08h got %08h", unit, entry.a, entry.b, entry.expected,
             got);
    end
  endfunction

  // Output checks
  always @(negedge clk) begin
    if (rst_n) begin
      if (add_valid_out) begin
        if (add_queue.size() == 0 || add_queue[0].due != cycle) begin
          errors++;
          $error("add: unexpected valid_o at cycle %0d", cycle);
        end else begin
          automatic expect_t entry = add_queue.pop_front();
          if (add_result !== entry.expected) report("add", entry, add_result);
          checked_add++;
        end
      end
      if (add_queue.size() != 0 && add_queue[0].due <= cycle && !add_valid_out) begin
        errors++;
        $error("add: valid_o missing at cycle %0d", cycle);
        void'(add_queue.pop_front());
      end

      if (mul_valid_out) begin
        if (mul_queue.size() == 0 || mul_queue[0].due != cycle) begin
          errors++;
          $error("mul: unexpected valid_o at cycle %0d", cycle);
        end else begin
          automatic expect_t entry = mul_queue.pop_front();
          if (mul_result !== entry.expected) report("mul", entry, mul_result);
          checked_mul++;
        end
      end
      if (mul_queue.size() != 0 && mul_queue[0].due <= cycle && !mul_valid_out) begin
        errors++;
        $error("mul: valid_o missing at cycle %0d", cycle);
        void'(mul_queue.pop_front());
      end

      if (max_valid_out) begin
        if (max_queue.size() == 0 || max_queue[0].due != cycle) begin
          errors++;
          $error("max: unexpected valid_o at cycle %0d", cycle);
        end else begin
          automatic expect_t entry = max_queue.pop_front();
          if (max_result !== entry.expected) report("max", entry, max_result);
          if ({max_unordered, max_equal, max_greater} !== entry.flags[2:0]) begin
            report("compare flags", entry, {29'b0, max_unordered, max_equal, max_greater});
          end
          checked_max++;
        end
      end
      if (max_queue.size() != 0 && max_queue[0].due <= cycle && !max_valid_out) begin
        errors++;
        $error("max: valid_o missing at cycle %0d", cycle);
        void'(max_queue.pop_front());
      end
    end
  end

  // One operation of each kind, with random gaps between them
  task automatic drive(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
    bit subtract = $urandom_range(0, 3) == 0;
    expect_t entry;
    add_valid <= 1'b1;
    add_a <= a;
    add_b <= b;
    add_subtract <= subtract;
    entry = '{due: cycle + longint'(FP32_ADD_LATENCY), a: a, b: b, expected: 0, flags: 0};
    entry.expected = fp_ref_add(a, b ^ {subtract, 31'b0});
    add_queue.push_back(entry);

    mul_valid <= 1'b1;
    mul_a <= c;
    mul_b <= d;
    entry = '{
        due: cycle + longint'(FP32_MUL_LATENCY),
        a: c,
        b: d,
        expected: fp_ref_mul(c, d),
        flags: 0
    };
    mul_queue.push_back(entry);

    max_valid <= 1'b1;
    max_a <= a;
    max_b <= b;
    entry = '{
        due: cycle + longint'(FP32_MAX_LATENCY),
        a: a,
        b: b,
        expected: fp_ref_max(a, b),
        flags: fp_ref_compare(a, b)
    };
    max_queue.push_back(entry);
  endtask

  task automatic idle();
    add_valid <= 1'b0;
    mul_valid <= 1'b0;
    max_valid <= 1'b0;
    add_a <= $urandom;
    add_b <= $urandom;
    mul_a <= $urandom;
    mul_b <= $urandom;
    max_a <= $urandom;
    max_b <= $urandom;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int unsigned a, b, c, d;
    idle();
    add_subtract <= 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (directed_a[index]) begin
      @(negedge clk);
      drive(directed_a[index], directed_b[index], directed_a[index], directed_b[index]);
      @(negedge clk);
      drive(directed_b[index], directed_a[index], directed_b[index], directed_a[index]);
    end

    for (int index = 0; index < VECTORS; index++) begin
      @(negedge clk);
      while ($urandom_range(
          0, 9
      ) == 0) begin
        idle();
        @(negedge clk);
      end
      a = random_fp32();
      b = $urandom_range(0, 1) == 1 ? random_addend(a) : random_fp32();
      c = random_fp32();
      d = $urandom_range(0, 1) == 1 ? random_factor(c) : random_fp32();
      drive(a, b, c, d);
    end
    @(negedge clk);
    idle();
    repeat (FP32_ADD_LATENCY + 4) @(negedge clk);

    if (add_queue.size() != 0 || mul_queue.size() != 0 || max_queue.size() != 0) begin
      errors++;
      $error("results outstanding at the end");
    end
    $display("checked %0d additions, %0d products, %0d comparisons, %0d errors", checked_add,
             checked_mul, checked_max, errors);
    if (errors == 0 && checked_add >= VECTORS && checked_mul >= VECTORS && checked_max >= VECTORS)
    begin
      $display("PASS tb_fn_fp32");
    end else begin
      $display("FAIL tb_fn_fp32: %0d mismatches", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_fn_fp32: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
