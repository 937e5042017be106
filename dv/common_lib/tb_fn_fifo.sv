// Testbench for the FIFO and the skid buffer against queue models, with random stalls

module tb_fn_fifo;

  localparam int WIDTH = 16;
  localparam int CHANNELS = 3;
  localparam int RANDOM_CYCLES = 20000;
  localparam int STREAM_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = RANDOM_CYCLES + 4 * STREAM_CYCLES + 1000;
  localparam int MAX_REPORTS = 20;
  localparam int SKID = 2;
  localparam int DEPTHS[CHANNELS] = '{2, 8, 2};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int transfers[CHANNELS];
  int full_push_pop[CHANNELS];
  int stream_pushes[CHANNELS];
  bit streaming = 1'b0;
  bit accepted[CHANNELS];
  bit drain_only = 1'b0;

  always #5 clk = ~clk;

  logic in_valid[CHANNELS], in_ready[CHANNELS], out_valid[CHANNELS], out_ready[CHANNELS];
  logic [WIDTH-1:0] in_data[CHANNELS], out_data[CHANNELS];
  logic [1:0] count_small;
  logic [3:0] count_large;

  // Units under test
  fn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_fifo_small (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid[0]),
      .in_ready_o (in_ready[0]),
      .in_data_i  (in_data[0]),
      .out_valid_o(out_valid[0]),
      .out_ready_i(out_ready[0]),
      .out_data_o (out_data[0]),
      .count_o    (count_small)
  );

  fn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(8)
  ) u_fifo_large (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid[1]),
      .in_ready_o (in_ready[1]),
      .in_data_i  (in_data[1]),
      .out_valid_o(out_valid[1]),
      .out_ready_i(out_ready[1]),
      .out_data_o (out_data[1]),
      .count_o    (count_large)
  );

  fn_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid[SKID]),
      .in_ready_o (in_ready[SKID]),
      .in_data_i  (in_data[SKID]),
      .out_valid_o(out_valid[SKID]),
      .out_ready_i(out_ready[SKID]),
      .out_data_o (out_data[SKID])
  );

  logic [WIDTH-1:0] models[CHANNELS][$];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", message);
  endfunction

  // Stimulus and checks, once per cycle between the clock edges
  always @(negedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        // Upstream holds a beat until it is taken
        if (!in_valid[channel] || accepted[channel]) begin
          in_valid[channel] = drain_only ? 1'b0 : (streaming || $urandom_range(0, 9) < 7);
          in_data[channel]  = WIDTH'($urandom);
        end
        out_ready[channel] = streaming || $urandom_range(0, 9) < 6;
      end

      #1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        automatic int size = models[channel].size();
        if (out_valid[channel] !== (size > 0)) begin
          fail($sformatf(
               "channel %0d: out_valid %b with %0d held", channel, out_valid[channel], size));
        end
        if ((channel == 0 && count_small !== 2'(size)) || (channel == 1 && count_large !== 4'(size)))
        begin
          fail($sformatf("channel %0d: count_o wrong with %0d held", channel, size));
        end
        if (channel == SKID) begin
          if (in_ready[channel] !== (size < 2)) begin
            fail($sformatf("skid: in_ready %b with %0d held", in_ready[channel], size));
          end
        end else if (in_ready[channel] !== (size < DEPTHS[channel] || out_ready[channel])) begin
          fail($sformatf("channel %0d: in_ready %b with %0d held", channel, in_ready[channel], size
               ));
        end

        if (out_valid[channel] && out_ready[channel] && size > 0) begin
          automatic logic [WIDTH-1:0] expected = models[channel].pop_front();
          if (out_data[channel] !== expected) begin
            fail($sformatf("channel %0d: expected %h got %h", channel, expected, out_data[channel]
                 ));
          end
          transfers[channel]++;
        end
        accepted[channel] = in_valid[channel] && in_ready[channel];
        if (accepted[channel]) begin
          if (channel != SKID && size == DEPTHS[channel]) full_push_pop[channel]++;
          if (streaming) stream_pushes[channel]++;
          models[channel].push_back(in_data[channel]);
        end
      end
    end
  end

  initial begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      in_valid[channel]  = 1'b0;
      out_ready[channel] = 1'b0;
      in_data[channel]   = '0;
    end
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;

    repeat (RANDOM_CYCLES) @(posedge clk);

    // Full-rate stream: one beat per cycle in and out
    streaming = 1'b1;
    repeat (STREAM_CYCLES) @(posedge clk);
    streaming  = 1'b0;

    drain_only = 1'b1;
    repeat (200) @(posedge clk);

    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (models[channel].size() != 0) fail($sformatf("channel %0d not drained", channel));
      if (stream_pushes[channel] < STREAM_CYCLES - 2) begin
        fail($sformatf(
             "channel %0d: %0d beats in %0d streaming cycles",
             channel,
             stream_pushes[channel],
             STREAM_CYCLES
             ));
      end
      $display("channel %0d: %0d transfers, %0d pushes while full and popping", channel,
               transfers[channel], full_push_pop[channel]);
    end
    if (full_push_pop[0] == 0 || full_push_pop[1] == 0) fail("no push while full");

    if (errors == 0) begin
      $display("PASS tb_fn_fifo");
    end else begin
      $display("FAIL tb_fn_fifo: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_fn_fifo: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
