// Testbench for the format conversions against the C reference

module tb_fn_fp_cvt;
  import fn_fp_pkg::*;
  import fp_stimulus_pkg::*;

  localparam int VECTORS = 40000;
  localparam int FP16_CODES = 1 << 16;
  localparam int WATCHDOG_CYCLES = 2 * (VECTORS + FP16_CODES) + 1000;
  localparam int MAX_REPORTS = 20;
  localparam int UNITS = 4;
  localparam int INT_TO_FP = 0;
  localparam int HALF_TO_FP = 1;
  localparam int FP_TO_HALF = 2;
  localparam int FP_TO_INT8 = 3;

  typedef struct {
    longint      due;
    int unsigned operand;
    int unsigned expected;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checked[UNITS];
  string names[UNITS] = '{"int32_to_fp32", "fp16_to_fp32", "fp32_to_fp16", "fp32_to_int8"};
  int unsigned latencies[UNITS] = '{
      INT32_TO_FP32_LATENCY,
      FP16_TO_FP32_LATENCY,
      FP32_TO_FP16_LATENCY,
      FP32_TO_INT8_LATENCY
  };

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Units under test
  logic [UNITS-1:0] valid_in, valid_out;
  logic signed [31:0] int_operand;
  fp16_t half_operand;
  fp32_t single_operand, single_operand_int8;
  fp32_t int_result, half_result;
  fp16_t narrow_result;
  logic signed [7:0] int8_result;
  logic [31:0] results[UNITS];

  fn_int32_to_fp32 u_int32_to_fp32 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[INT_TO_FP]),
      .used_i (1'b1),
      .value_i (int_operand),
      .valid_o (valid_out[INT_TO_FP]),
      .result_o(int_result)
  );

  fn_fp16_to_fp32 u_fp16_to_fp32 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[HALF_TO_FP]),
      .used_i (1'b1),
      .value_i (half_operand),
      .valid_o (valid_out[HALF_TO_FP]),
      .result_o(half_result)
  );

  fn_fp32_to_fp16 u_fp32_to_fp16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[FP_TO_HALF]),
      .used_i (1'b1),
      .value_i (single_operand),
      .valid_o (valid_out[FP_TO_HALF]),
      .result_o(narrow_result)
  );

  fn_fp32_to_int8 u_fp32_to_int8 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in[FP_TO_INT8]),
      .used_i (1'b1),
      .value_i (single_operand_int8),
      .valid_o (valid_out[FP_TO_INT8]),
      .result_o(int8_result)
  );

  assign results[INT_TO_FP]  = int_result;
  assign results[HALF_TO_FP] = half_result;
  assign results[FP_TO_HALF] = {16'b0, narrow_result};
  assign results[FP_TO_INT8] = {{24{int8_result[7]}}, int8_result};

  expect_t queues[UNITS][$];

  // Output checks
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (valid_out[unit]) begin
          if (queues[unit].size() == 0 || queues[unit][0].due != cycle) begin
            errors++;
            $error("%s: unexpected valid_o at cycle %0d", names[unit], cycle);
          end else begin
            automatic expect_t entry = queues[unit].pop_front();
            if (results[unit] !== entry.expected) begin
              errors++;
              if (errors <= MAX_REPORTS) begin
                $error("%s: operand %08h expected %08h got %08h", names[unit], entry.operand,
                       entry.expected, results[unit]);
              end
            end
            checked[unit]++;
          end
        end else if (queues[unit].size() != 0 && queues[unit][0].due <= cycle) begin
          errors++;
          $error("%s: valid_o missing at cycle %0d", names[unit], cycle);
          void'(queues[unit].pop_front());
        end
      end
    end
  end

  function automatic void expect_result(int unit, int unsigned operand, int unsigned expected);
    expect_t entry;
    entry = '{due: cycle + longint'(latencies[unit]), operand: operand, expected: expected};
    queues[unit].push_back(entry);
  endfunction

  // Integers near powers of two and rounding ties
  function automatic int random_int32();
    int unsigned power = $urandom_range(0, 31);
    case ($urandom_range(
        0, 5
    ))
      0: return int'($urandom_range(0, 255)) - 128;
      1: return int'((32'd1 << power) + $urandom_range(0, 3) - 2);
      2: return -int'(32'd1 << power) + int'($urandom_range(0, 3)) - 2;
      3: return int'(((32'd1 << 24) | $urandom_range(0, 32'hFF_FFFF)) << $urandom_range(0, 7));
      4:
      return $urandom_range(
          0, 1
      ) == 1 ? 32'sh7FFF_FFFF - int'($urandom_range(
          0, 200
      )) : 32'sh8000_0000 + int'($urandom_range(
          0, 200
      ));
      default: return int'($urandom);
    endcase
  endfunction

  // FP32 values around the FP16 range, its subnormals and its rounding ties
  function automatic int unsigned random_fp32_for_half();
    bit sign = 1'($urandom);
    int unsigned low_bits;
    case ($urandom_range(
        0, 5
    ))
      0: return pack(sign, $urandom_range(98, 143), $urandom);
      1: begin
        low_bits = $urandom_range(0, 2) == 0 ?
            32'h1000 : ($urandom_range(0, 1) == 1 ? 32'h0FFF : 32'h1001);
        return pack(sign, $urandom_range(112, 142), ($urandom & 32'h7F_E000) | low_bits);
      end
      2:
      return pack(
          sign,
          $urandom_range(
              97, 113
          ),
          $urandom_range(
              0, 1) == 1 ? ($urandom & 32'h7F_0000) : $urandom
      );
      3: return pack(sign, 142, 32'h7F_E000 | $urandom_range(0, 32'h1FFF));
      default: return random_fp32();
    endcase
  endfunction

  // FP32 values near integers, half-integers and the saturation bound
  function automatic int unsigned random_fp32_for_int8();
    bit sign = 1'($urandom);
    int unsigned halves = $urandom_range(1, 260);
    int unsigned value;
    case ($urandom_range(
        0, 4
    ))
      0: begin
        // A multiple of one half, give or take one unit in the last place
        value = fp_ref_int32_to_fp32(int'(halves)) - (32'd1 << 23);
        return {sign, value[30:0]} + $urandom_range(0, 2) - 1;
      end
      1: return pack(sign, $urandom_range(120, 135), $urandom);
      2: return pack(sign, 133, 32'h7F_0000 | $urandom_range(0, 32'hFFFF));
      default: return random_fp32();
    endcase
  endfunction

  initial begin
    int signed int_value;
    int unsigned single_value, int8_value;
    logic [15:0] half_value;
    valid_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < VECTORS + FP16_CODES; index++) begin
      @(negedge clk);
      while ($urandom_range(
          0, 9
      ) == 0) begin
        valid_in = '0;
        int_operand = $urandom;
        @(negedge clk);
      end
      int_value = random_int32();
      half_value = 16'(index);
      single_value = random_fp32_for_half();
      int8_value = random_fp32_for_int8();

      valid_in[INT_TO_FP] = index < VECTORS;
      int_operand = int_value;
      if (valid_in[INT_TO_FP]) begin
        expect_result(INT_TO_FP, int_value, fp_ref_int32_to_fp32(int_value));
      end

      // Every FP16 code goes through once
      valid_in[HALF_TO_FP] = index < FP16_CODES;
      half_operand = half_value;
      if (valid_in[HALF_TO_FP]) begin
        expect_result(HALF_TO_FP, {16'b0, half_value}, fp_ref_fp16_to_fp32({16'b0, half_value}));
      end

      valid_in[FP_TO_HALF] = index < VECTORS;
      single_operand = single_value;
      if (valid_in[FP_TO_HALF]) begin
        expect_result(FP_TO_HALF, single_value, fp_ref_fp32_to_fp16(single_value));
      end

      valid_in[FP_TO_INT8] = index < VECTORS;
      single_operand_int8  = int8_value;
      if (valid_in[FP_TO_INT8]) begin
        expect_result(FP_TO_INT8, int8_value, fp_ref_fp32_to_int8(int8_value));
      end
    end
    @(negedge clk);
    valid_in = '0;
    repeat (8) @(negedge clk);

    for (int unit = 0; unit < UNITS; unit++) begin
      if (queues[unit].size() != 0) begin
        errors++;
        $error("%s: results outstanding at the end", names[unit]);
      end
      $display("%s: checked %0d", names[unit], checked[unit]);
    end
    if (errors == 0 && checked[INT_TO_FP] == VECTORS && checked[HALF_TO_FP] == FP16_CODES &&
        checked[FP_TO_HALF] == VECTORS && checked[FP_TO_INT8] == VECTORS) begin
      $display("PASS tb_fn_fp_cvt");
    end else begin
      $display("FAIL tb_fn_fp_cvt: %0d mismatches", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_fn_fp_cvt: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
