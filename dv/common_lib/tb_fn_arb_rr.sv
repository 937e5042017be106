// Testbench for the round-robin arbiter against a pointer model, and for the reset synchronizer

module tb_fn_arb_rr;

  localparam int SMALL = 5;
  localparam int LARGE = 32;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = CYCLES + 2000;
  localparam int MAX_REPORTS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   accepted_small = 0;
  int   accepted_large = 0;

  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", message);
  endfunction

  // Arbiters under test
  logic [SMALL-1:0] request_small, grant_small;
  logic [LARGE-1:0] request_large, grant_large;
  logic [2:0] index_small;
  logic [4:0] index_large;
  logic accept_small, accept_large;

  fn_arb_rr #(
      .N(SMALL)
  ) u_arb_small (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .request_i    (request_small),
      .accept_i     (accept_small),
      .grant_o      (grant_small),
      .grant_index_o(index_small)
  );

  fn_arb_rr #(
      .N(LARGE)
  ) u_arb_large (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .request_i    (request_large),
      .accept_i     (accept_large),
      .grant_o      (grant_large),
      .grant_index_o(index_large)
  );

  // Model: the first requester at or after the pointer wins
  function automatic int model_grant(logic [LARGE-1:0] request, int pointer, int count);
    for (int offset = 0; offset < count; offset++) begin
      int index = (pointer + offset) % count;
      if (request[index]) return index;
    end
    return -1;
  endfunction

  function automatic logic [LARGE-1:0] random_request(int count, int density);
    logic [LARGE-1:0] request = '0;
    for (int index = 0; index < count; index++) begin
      request[index] = $urandom_range(0, 99) < density;
    end
    return request;
  endfunction

  int pointer_small = 0;
  int pointer_large = 0;
  int density = 50;

  always @(negedge clk) begin
    if (rst_n) begin
      int expected;
      if ($urandom_range(0, 199) == 0) density = $urandom_range(3, 100);
      request_small = SMALL'(random_request(SMALL, density));
      request_large = random_request(LARGE, density);
      #1;

      expected = model_grant(LARGE'(request_small), pointer_small, SMALL);
      if (expected < 0 ? grant_small !== '0 : grant_small !== SMALL'(1 << expected)) begin
        fail($sformatf(
             "small: request %b pointer %0d grant %b", request_small, pointer_small, grant_small));
      end else if (expected >= 0 && index_small !== 3'(expected)) begin
        fail($sformatf("small: grant index %0d, expected %0d", index_small, expected));
      end
      accept_small = expected >= 0 && $urandom_range(0, 9) < 7;
      if (accept_small) begin
        pointer_small = (expected + 1) % SMALL;
        accepted_small++;
      end

      expected = model_grant(request_large, pointer_large, LARGE);
      if (expected < 0 ? grant_large !== '0 : grant_large !== LARGE'(1 << expected)) begin
        fail($sformatf(
             "large: request %h pointer %0d grant %h", request_large, pointer_large, grant_large));
      end else if (expected >= 0 && index_large !== 5'(expected)) begin
        fail($sformatf("large: grant index %0d, expected %0d", index_large, expected));
      end
      accept_large = expected >= 0 && $urandom_range(0, 9) < 7;
      if (accept_large) begin
        pointer_large = (expected + 1) % LARGE;
        accepted_large++;
      end
    end
  end

  // Reset synchronizers under test
  logic sync_reset_n;
  logic sync_out_two, sync_out_three, sync_run_two, sync_run_three;

  fn_rst_sync #(
      .STAGES(2)
  ) u_sync_two (
      .clk_i (clk),
      .rst_ni(sync_reset_n),
      .rst_no(sync_out_two),
      .run_o (sync_run_two)
  );

  fn_rst_sync #(
      .STAGES(3)
  ) u_sync_three (
      .clk_i (clk),
      .rst_ni(sync_reset_n),
      .rst_no(sync_out_three),
      .run_o (sync_run_three)
  );

  task automatic check_synchronizer();
    for (int trial = 0; trial < 20; trial++) begin
      int edges = 0;
      // Assert between clock edges: both outputs must drop at once
      #($urandom_range(1, 9));
      sync_reset_n = 1'b0;
      #1;
      if (sync_out_two !== 1'b0 || sync_out_three !== 1'b0) fail("reset not asserted at once");
      if (sync_run_two !== 1'b0 || sync_run_three !== 1'b0) fail("run flag not cleared at once");
      repeat ($urandom_range(1, 4)) @(posedge clk);
      @(negedge clk);
      sync_reset_n = 1'b1;
      while (edges < 3) begin
        @(posedge clk);
        edges++;
        #1;
        if (sync_run_two !== sync_out_two || sync_run_three !== sync_out_three) begin
          fail($sformatf("run flags %b %b after %0d edges", sync_run_two, sync_run_three, edges));
        end
        if (sync_out_two !== (edges >= 2)) begin
          fail($sformatf("two-stage output %b after %0d edges", sync_out_two, edges));
        end
        if (sync_out_three !== (edges >= 3)) begin
          fail($sformatf("three-stage output %b after %0d edges", sync_out_three, edges));
        end
      end
    end
  endtask

  initial begin
    request_small = '0;
    request_large = '0;
    accept_small  = 1'b0;
    accept_large  = 1'b0;
    sync_reset_n  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_synchronizer();
    repeat (CYCLES) @(posedge clk);

    // Under full load every requester is served once per round
    if (accepted_small < CYCLES / 4 || accepted_large < CYCLES / 4) fail("too few grants accepted");
    $display("accepted %0d grants of %0d and %0d of %0d", accepted_small, SMALL, accepted_large,
             LARGE);
    if (errors == 0) begin
      $display("PASS tb_fn_arb_rr");
    end else begin
      $display("FAIL tb_fn_arb_rr: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $display("FAIL tb_fn_arb_rr: watchdog expired");
    $fatal(1, "watchdog expired");
  end

endmodule
