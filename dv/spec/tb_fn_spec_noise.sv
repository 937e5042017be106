// Testbench of the sampling generator and noise lane against the C reference

module tb_fn_spec_noise;
  import fn_spec_pkg::*;

  localparam int RandomWords = 200000;
  localparam int RandomCounters = 20000;
  localparam int MaxReports = 20;
  localparam real Bound = 2.0 ** -18;

  import "DPI-C" function void sample_threefry(
    input  int unsigned c0,
    input  int unsigned c1,
    input  int unsigned k0,
    input  int unsigned k1,
    output int unsigned y0,
    output int unsigned y1
  );
  import "DPI-C" function int unsigned sample_noise_fp32(input int unsigned w);
  import "DPI-C" function real sample_noise_exact(input int unsigned w);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int errors = 0;
  int checked_words = 0;
  int checked_counters = 0;
  int known_answers = 0;
  real worst = 0.0;
  int unsigned worst_word = 0;

  always #5 clk = ~clk;

  // Units under test
  logic threefry_valid;
  draw_pair_t counter, result;
  threefry_key_t key;
  logic noise_valid, noise_valid_out;
  draw_t word, noise;

  fn_spec_threefry u_threefry (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (threefry_valid),
      .counter_i(counter),
      .key_i    (key),
      .result_o (result)
  );

  fn_spec_noise u_noise (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(noise_valid),
      .word_i (word),
      .valid_o(noise_valid_out),
      .noise_o(noise)
  );

  // Every noise value is a normal number or zero, and widens exactly to float64
  function automatic real fp32_real(draw_t bits);
    if (bits[30:23] == 0) return 0.0;
    return $bitstoreal({bits[31], 11'(bits[30:23]) + 11'd896, bits[22:0], 29'd0});
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s", text);
  endfunction

  // Expected results, in the order they leave the pipelines
  draw_pair_t expected_pairs[$];
  draw_pair_t sent_counters[$];
  threefry_key_t sent_keys[$];
  draw_t sent_words[$];
  logic [ThreefryStages-1:0] threefry_shift = '0;

  task automatic send_counter(draw_t c0, draw_t c1, draw_t k0, draw_t k1, draw_t y0, draw_t y1,
                              bit known);
    draw_pair_t want;
    counter.x0   = c0;
    counter.x1   = c1;
    key.words[0] = k0;
    key.words[1] = k1;
    key.words[2] = 32'h1BD1_1BDA ^ k0 ^ k1;
    for (int s = 1; s <= ThreefryInjections; s++) key.tweak[s] = key.words[(s+1)%3] + draw_t'(s);
    if (!known) sample_threefry(c0, c1, k0, k1, y0, y1);
    want.x0 = y0;
    want.x1 = y1;
    threefry_valid = 1'b1;
    expected_pairs.push_back(want);
    sent_counters.push_back(counter);
    @(posedge clk);
    #1;
  endtask

  // The key input is not pipelined, so each known answer runs alone through the stages
  task automatic known_answer(draw_t c0, draw_t c1, draw_t k0, draw_t k1, draw_t y0, draw_t y1);
    send_counter(c0, c1, k0, k1, y0, y1, 1'b1);
    threefry_valid = 1'b0;
    repeat (ThreefryStages) @(posedge clk);
    #1;
    known_answers++;
  endtask

  always @(posedge clk) begin
    threefry_shift <= {threefry_shift[ThreefryStages-2:0], threefry_valid};
    if (threefry_shift[ThreefryStages-1]) begin
      draw_pair_t want, sent;
      want = expected_pairs.pop_front();
      sent = sent_counters.pop_front();
      checked_counters++;
      if (result !== want) begin
        report($sformatf(
               "threefry counter %h %h: got %h %h, expected %h %h",
               sent.x0,
               sent.x1,
               result.x0,
               result.x1,
               want.x0,
               want.x1
               ));
      end
    end
  end

  always @(posedge clk) begin
    if (noise_valid_out) begin
      draw_t sent, want;
      real error;
      sent  = sent_words.pop_front();
      want  = sample_noise_fp32(sent);
      error = fp32_real(noise) - sample_noise_exact(sent);
      if (error < 0) error = -error;
      checked_words++;
      if (noise !== want) begin
        report($sformatf("noise of %h: got %h, expected %h", sent, noise, want));
      end
      if (error > worst) begin
        worst = error;
        worst_word = sent;
      end
      if (!(error <= Bound)) begin
        report($sformatf("noise of %h: error %g above the bound", sent, error));
      end
    end
  end

  task automatic send_word(draw_t value);
    word = value;
    noise_valid = 1'b1;
    sent_words.push_back(value);
    @(posedge clk);
    #1;
  endtask

  initial begin
    draw_t value;
    threefry_valid = 1'b0;
    noise_valid = 1'b0;
    counter = '0;
    key = '0;
    word = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Known answers of Random123
    known_answer(32'h0, 32'h0, 32'h0, 32'h0, 32'h6b20_0159, 32'h99ba_4efe);
    known_answer('1, '1, '1, '1, 32'h1cb9_96fc, 32'hbb00_2be7);
    known_answer(32'h243f_6a88, 32'h85a3_08d3, 32'h1319_8a2e, 32'h0370_7344, 32'hc492_3a9c,
                 32'h483d_f7a0);

    // Random counters under one random key
    begin
      draw_t k0, k1;
      k0 = $urandom;
      k1 = $urandom;
      for (int i = 0; i < RandomCounters; i++) begin
        send_counter($urandom, $urandom, k0, k1, '0, '0, 1'b0);
      end
      threefry_valid = 1'b0;
    end

    // Noise: the ends of both halves, powers of two, then random words back to back
    for (int i = 0; i < 64; i++) begin
      send_word(draw_t'(i));
      send_word(~draw_t'(i));
      send_word(32'h8000_0000 + draw_t'(i));
      send_word(32'h7FFF_FFFF - draw_t'(i));
    end
    for (int shift = 0; shift < 32; shift++) begin
      value = 32'h1 << shift;
      send_word(value);
      send_word(value - 1);
      send_word(~value);
      send_word(~(value - 1));
    end
    for (int i = 0; i < RandomWords; i++) begin
      send_word($urandom);
    end
    noise_valid = 1'b0;
    repeat (NoiseStages + ThreefryStages + 4) @(posedge clk);

    $display("tb_fn_spec_noise: %0d known answers, %0d counters, %0d words, worst error %g at %h",
             known_answers, checked_counters, checked_words, worst, worst_word);
    if (checked_counters != RandomCounters + 3 || checked_words != RandomWords + 384) begin
      report("not every result came out");
    end
    if (errors == 0) $display("PASS tb_fn_spec_noise");
    else $display("FAIL tb_fn_spec_noise: %0d errors", errors);
    $finish;
  end

endmodule
