// Testbench of the rotation unit against the reference model's ROTATE and a float64 rotation
`timescale 1ns / 1ps

module tb_fn_rot;
  import fn_pkg::*;
  import fn_regs_pkg::*;

  localparam int unsigned ChannelsMax = 16384;
  localparam int unsigned CommandTimeout = 400_000;
  localparam int unsigned AbortTimeout = 5_000;
  localparam int unsigned PerfLimit = 8_000;
  localparam real SnrLimit = 70.0;

  logic clk = 1'b0;
  logic rst_n;
  always #1.3 clk = !clk;

  // DUT
  logic cmd_valid, cmd_ready, cpl_valid;
  cmd_t cmd;
  cpl_t cpl;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] abort, busy;
  ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  // Every token lane of a row carries data, so every lane is checked
  step_t [NumCtx-1:0] step;

  always_comb begin
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      step[context_index] = '0;
      step[context_index].tokens = 4'(TokenLanes);
    end
  end
  logic [1:0] rd_valid, rd_ready, rd_rsp_valid;
  spad_req_t [1:0] rd_req;
  spad_rsp_t [1:0] rd_rsp;
  logic [1:0] wr_valid, wr_ready, wr_done;
  spad_req_t [1:0] wr_req;

  fn_rot u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .cpl_valid_o(cpl_valid),
      .cpl_o(cpl),
      .epoch_i(epoch),
      .abort_i(abort),
      .busy_o(busy),
      .ctx_cfg_i(ctx_cfg),
      .step_i(step),
      .spad_rd_valid_o(rd_valid),
      .spad_rd_ready_i(rd_ready),
      .spad_rd_o(rd_req),
      .spad_rd_rsp_valid_i(rd_rsp_valid),
      .spad_rd_rsp_i(rd_rsp),
      .spad_wr_valid_o(wr_valid),
      .spad_wr_ready_i(wr_ready),
      .spad_wr_o(wr_req),
      .spad_wr_done_i(wr_done)
  );

  // Scratchpad model as the scratchpad serves each lane: a request stage of two entries, ready
  // while it holds at most one, whose head is granted at random. A read is made at its grant and
  // answered two cycles later, and a write is made at its grant and reported written one cycle
  // later, so a sweep that reads before the last write of the sweep before it is reported
  // written reads stale rows.
  word_t memory[TbWords];
  int unsigned ready_percent = 100;
  bit write_holds = 1'b0;
  int unsigned hold_left = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned write_low[2], write_high[2];
  tb_addr_t rd_stage[2][$];
  spad_req_t wr_stage[2][$];
  logic [1:0] rd_pipe_valid;
  word_t [1:0] rd_pipe_data;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (rd_stage[lane]) rd_stage[lane].delete();
      foreach (wr_stage[lane]) wr_stage[lane].delete();
      rd_ready <= '0;
      wr_ready <= '0;
      rd_pipe_valid <= '0;
      rd_rsp_valid <= '0;
      wr_done <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        rd_rsp_valid[lane]  <= rd_pipe_valid[lane];
        rd_rsp[lane].rdata  <= rd_pipe_data[lane];
        rd_pipe_valid[lane] <= 1'b0;
        if (rd_stage[lane].size() != 0 && $urandom_range(99) < ready_percent) begin
          rd_pipe_valid[lane] <= 1'b1;
          rd_pipe_data[lane]  <= memory[rd_stage[lane].pop_front()];
        end
        if (rd_valid[lane] && rd_ready[lane]) begin
          if (rd_req[lane].write) begin
            $error("read lane %0d issued a write", lane);
            errors++;
          end
          rd_stage[lane].push_back(rd_req[lane].addr[TbAddrW-1:0]);
        end
        rd_ready[lane] <= rd_stage[lane].size() < 2;

        wr_done[lane]  <= 1'b0;
        if (wr_stage[lane].size() != 0 && hold_left == 0 && $urandom_range(
                99
            ) < ready_percent) begin
          spad_req_t request;
          request = wr_stage[lane].pop_front();
          memory[request.addr[TbAddrW-1:0]] = request.wdata;
          wr_done[lane] <= 1'b1;
        end
        if (wr_valid[lane] && wr_ready[lane]) begin
          int unsigned address;
          address = int'(wr_req[lane].addr);
          if (!wr_req[lane].write || address >= TbWords) begin
            $error("write lane %0d: bad request to %0d", lane, address);
            errors++;
          end else if (!((address >= write_low[0] && address < write_high[0]) ||
                         (address >= write_low[1] && address < write_high[1]))) begin
            $error("write to TB word %0d outside work and dest", address);
            errors++;
          end else begin
            wr_stage[lane].push_back(wr_req[lane]);
          end
        end
        wr_ready[lane] <= wr_stage[lane].size() < 2;
      end
    end
  end

  // Writes held back on both lanes for a stretch now and then, as another client of the same
  // banks would
  always @(posedge clk) begin
    if (!rst_n || !write_holds) begin
      hold_left <= 0;
    end else if (hold_left != 0) begin
      hold_left <= hold_left - 1;
    end else if ($urandom_range(299) == 0) begin
      hold_left <= $urandom_range(400, 40);
    end
  end

  // A hold that stops the reads of a pass: the command has read work rows and written no dest
  // word yet, no read is taken for ReadStall cycles of the hold, and work rows are read again
  // after it, so the hold reached back through the output lanes and the order-m stage
  localparam int unsigned ReadStall = 24;
  int unsigned pass_stalls = 0;
  int unsigned read_idle = 0;

  // Holds that kept both write lanes of a pass shown and not taken for WriteWait cycles
  localparam int unsigned WriteWait = 16;
  int unsigned held_outputs = 0;
  int unsigned write_wait = 0;
  bit in_pass = 1'b0;
  bit stalled = 1'b0;
  int unsigned work_low = 0, work_high = 0, dest_low = 0, dest_high = 0;

  always @(posedge clk) begin
    if (rst_n && expect_cpl) begin
      bit work_read;
      work_read = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (rd_valid[lane] && rd_ready[lane] && int'(rd_req[lane].addr) >= work_low &&
            int'(rd_req[lane].addr) < work_high)
          work_read = 1'b1;
        if (wr_valid[lane] && wr_ready[lane] && int'(wr_req[lane].addr) >= dest_low &&
            int'(wr_req[lane].addr) < dest_high)
          in_pass <= 1'b0;
      end
      if (work_read) begin
        if (stalled && in_pass) pass_stalls <= pass_stalls + 1;
        stalled <= 1'b0;
        in_pass <= 1'b1;
      end
      if ((rd_valid & rd_ready) != '0) read_idle <= 0;
      else read_idle <= read_idle + 1;
      if (hold_left != 0 && in_pass && read_idle >= ReadStall) stalled <= 1'b1;
      if (hold_left != 0 && in_pass && wr_valid == 2'b11 && wr_ready == 2'b00) begin
        write_wait <= write_wait + 1;
        if (write_wait + 1 == WriteWait) held_outputs <= held_outputs + 1;
      end else begin
        write_wait <= 0;
      end
    end else begin
      in_pass <= 1'b0;
      stalled <= 1'b0;
      read_idle <= 0;
      write_wait <= 0;
    end
  end

  // Completion monitor: only the running command's completion, with the current epoch
  logic expect_cpl = 1'b0;
  int unsigned cpl_count = 0;
  ctx_t run_ctx;

  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      if (!expect_cpl || cpl.ctx != run_ctx || cpl.epoch != epoch[cpl.ctx]) begin
        $error("unexpected completion ctx %0d epoch %0d (current %0d)", cpl.ctx, cpl.epoch,
               epoch[cpl.ctx]);
        errors++;
      end
      cpl_count <= cpl_count + 1;
    end
  end

  // Case data
  string case_dir;
  int case_fd;
  word_t input_words[ChannelsMax/2];
  word_t work_words[ChannelsMax];
  word_t dest_words[ChannelsMax/4+1];
  logic [63:0] reference_bits[ChannelsMax*8];
  real worst_snr = 1.0e9;
  longint unsigned perf_cycles = 0;

  typedef struct {
    int n;
    int src;
    int dest;
    int work;
    int ctx;
    int upper_k;
    int upper_m;
    int upper_blocks;
    int lower_k;
    int lower_m;
    int lower_blocks;
    int abort_at;
    int ready;
    int perf;
    logic [31:0] hmat_upper[32];
    logic [31:0] hmat_lower[32];
  } case_t;

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  task automatic read_case(output case_t c);
    int count;
    count = $fscanf(
        case_fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        c.n,
        c.src,
        c.dest,
        c.work,
        c.ctx,
        c.upper_k,
        c.upper_m,
        c.upper_blocks,
        c.lower_k,
        c.lower_m,
        c.lower_blocks,
        c.abort_at,
        c.ready,
        c.perf
    );
    if (count != 14) fail($sformatf("case line has %0d fields", count));
    for (int row = 0; row < 32; row++) count = $fscanf(case_fd, "%h", c.hmat_upper[row]);
    for (int row = 0; row < 32; row++) count = $fscanf(case_fd, "%h", c.hmat_lower[row]);
  endtask

  // FP32 bits as a real, decoded by hand: Verilator keeps no shortreal, so $bitstoshortreal reads
  // the 32 bits as the low half of a double there
  function automatic real fp32_value(logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 8'hFF) magnitude = 1.0e300;
    else if (bits[30:23] == '0) magnitude = real'(bits[22:0]) * 2.0 ** -149;
    else magnitude = (1.0 + real'(bits[22:0]) / 8388608.0) * 2.0 ** (real'(bits[30:23]) - 127.0);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  function automatic rot_pass_t pass_of(int k, int m, int blocks);
    rot_pass_t pass;
    pass.k = 3'(k);
    pass.m = 6'(m);
    pass.blocks = 8'(blocks);
    return pass;
  endfunction

  task automatic setup(input case_t c);
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      for (int index = 0; index < $bits(ctx_cfg_t); index++) begin
        ctx_cfg[context_index][index] = 1'($urandom_range(1));
      end
    end
    ctx_cfg[c.ctx].rot.n = 15'(c.n);
    ctx_cfg[c.ctx].rot.upper = pass_of(c.upper_k, c.upper_m, c.upper_blocks);
    ctx_cfg[c.ctx].rot.lower = pass_of(c.lower_k, c.lower_m, c.lower_blocks);
    for (int row = 0; row < 32; row++) begin
      ctx_cfg[c.ctx].rot.hmat_upper[row] = c.hmat_upper[row];
      ctx_cfg[c.ctx].rot.hmat_lower[row] = c.hmat_lower[row];
    end
    write_low[0] = c.work;
    write_high[0] = c.work + c.n;
    write_low[1] = c.dest;
    write_high[1] = c.dest + c.n / 4 + 1;
    work_low = c.work;
    work_high = c.work + c.n;
    dest_low = c.dest;
    dest_high = c.dest + c.n / 4 + 1;
    ready_percent = c.ready;
  endtask

  task automatic fill_memory(input case_t c);
    for (int word = 0; word < TbWords; word++) begin
      for (int part = 0; part < 8; part++) memory[word][32*part+:32] = $urandom();
    end
    for (int word = 0; word < c.n / 2; word++) memory[c.src+word] = input_words[word];
  endtask

  // Issue one ROTATE; returns 1 when it completed, with its cycle count
  task automatic run_rotate(input case_t c, input bit do_abort, output bit completed,
                            output longint unsigned cycles);
    rotate_ops_t ops;
    longint unsigned start;
    ops = '0;
    ops.src = tb_addr_t'(c.src);
    ops.dest = tb_addr_t'(c.dest);
    ops.work = tb_addr_t'(c.work);
    ops.length = '{indirect: 1'b0, value: size_t'(c.n)};
    cmd = '0;
    cmd.ctx = ctx_t'(c.ctx);
    cmd.epoch = epoch[c.ctx];
    cmd.opcode = OpRotate;
    cmd.operands = ops;
    cmd.size_a = size_t'(c.n);
    run_ctx = ctx_t'(c.ctx);
    expect_cpl = 1'b1;
    cpl_count = 0;
    completed = 1'b0;
    @(negedge clk);
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    start = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;
    if (do_abort) begin
      // A command that completes before the abort point is simply run again
      for (int wait_cycle = 0; wait_cycle < c.abort_at; wait_cycle++) begin
        @(negedge clk);
        if (cpl_count != 0) begin
          $display("abort at cycle %0d of the command: completed before it", c.abort_at);
          return;
        end
      end
      expect_cpl   = 1'b0;
      abort[c.ctx] = 1'b1;
      epoch[c.ctx] = epoch[c.ctx] + 1'b1;
      @(negedge clk);
      abort[c.ctx] = 1'b0;
      for (int wait_cycle = 0; busy[c.ctx]; wait_cycle++) begin
        if (wait_cycle > AbortTimeout) begin
          fail("unit still busy after the abort");
          break;
        end
        @(negedge clk);
      end
      $display("abort at cycle %0d of the command: idle %0d cycles later", c.abort_at,
               cycle - start - c.abort_at);
      repeat (20) @(negedge clk);
      if (busy != '0) fail("busy after the aborted command settled");
    end else begin
      while (!cpl_valid) begin
        @(posedge clk);
        if (cycle - start > CommandTimeout) begin
          fail("ROTATE timed out");
          return;
        end
      end
      completed = 1'b1;
      cycles = cycle - start;
      @(negedge clk);
      expect_cpl = 1'b0;
      if (busy != '0) fail("busy after the completion");
    end
  endtask

  // Bit-exact results and the float64 comparison of the FP32 rows before quantization
  task automatic check(input case_t c, input int index);
    int mismatches;
    real signal[8], noise[8];
    mismatches = 0;
    for (int channel = 0; channel < c.n; channel++) begin
      if (memory[c.work+channel] !== work_words[channel]) begin
        if (mismatches < 5) begin
          $display("case %0d work row %0d: got %h", index, channel, memory[c.work+channel]);
          $display("case %0d work row %0d: exp %h", index, channel, work_words[channel]);
        end
        mismatches++;
      end
    end
    for (int word = 0; word <= c.n / 4; word++) begin
      if (memory[c.dest+word] !== dest_words[word]) begin
        if (mismatches < 10) begin
          $display("case %0d dest word %0d: got %h", index, word, memory[c.dest+word]);
          $display("case %0d dest word %0d: exp %h", index, word, dest_words[word]);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("case %0d: %0d words differ", index, mismatches));
    for (int token = 0; token < 8; token++) begin
      signal[token] = 0.0;
      noise[token]  = 0.0;
    end
    for (int channel = 0; channel < c.n; channel++) begin
      for (int token = 0; token < 8; token++) begin
        real got, expected;
        got = fp32_value(memory[c.work+channel][32*token+:32]);
        expected = $bitstoreal(reference_bits[8*channel+token]);
        signal[token] += expected * expected;
        noise[token] += (got - expected) * (got - expected);
      end
    end
    for (int token = 0; token < 8; token++) begin
      real snr;
      if (signal[token] == 0.0) begin
        if (noise[token] != 0.0)
          fail($sformatf("case %0d token %0d: zero token not zero", index, token));
        continue;
      end
      snr = noise[token] == 0.0 ? 1.0e9 : 10.0 * $log10(signal[token] / noise[token]);
      if (snr < worst_snr) worst_snr = snr;
      if (snr < SnrLimit) begin
        fail($sformatf("case %0d token %0d: %0.1f dB against float64", index, token, snr));
      end
    end
  endtask

  initial begin
    int cases, count, status;
    string suite, command;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    abort = '0;
    epoch = '0;
    ctx_cfg = '0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR for the generated cases");
    end
    if (!$value$plusargs("suite=%s", suite)) suite = "main";
    write_holds = suite == "held";
    if (!$value$plusargs("seed=%d", status)) status = 1;
    command = $sformatf("python3 dv/rot/gen_rot_case.py %s --seed %0d --suite %s", case_dir, status,
                        suite);
    if (!$test$plusargs("keep_case")) begin
      status = $system(command);
      if (status != 0) $fatal(1, "case generator exited with %0d", status);
    end
    case_fd = $fopen({case_dir, "/cases.txt"}, "r");
    if (case_fd == 0) $fatal(1, "cannot open %s/cases.txt", case_dir);
    count = $fscanf(case_fd, "%d", cases);
    epoch[0] = 8'($urandom());
    epoch[1] = 8'($urandom());
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int index = 0; index < cases; index++) begin
      case_t c;
      bit completed;
      longint unsigned cycles;
      read_case(c);
      $readmemh($sformatf("%s/in%0d.hex", case_dir, index), input_words, 0, c.n / 2 - 1);
      $readmemh($sformatf("%s/work%0d.hex", case_dir, index), work_words, 0, c.n - 1);
      $readmemh($sformatf("%s/dest%0d.hex", case_dir, index), dest_words, 0, c.n / 4);
      $readmemh($sformatf("%s/ref%0d.hex", case_dir, index), reference_bits, 0, 8 * c.n - 1);
      setup(c);
      fill_memory(c);
      if (c.abort_at != 0) begin
        run_rotate(c, 1'b1, completed, cycles);
      end
      run_rotate(c, 1'b0, completed, cycles);
      if (!completed) continue;
      check(c, index);
      $display(
          "case %0d: n %0d upper (k %0d, m %0d, %0d blocks) lower (k %0d, m %0d, %0d blocks) ready %0d%%: %0d cycles",
          index, c.n, c.upper_k, c.upper_m, c.upper_blocks, c.lower_k, c.lower_m, c.lower_blocks,
          c.ready, cycles);
      if (c.perf != 0) begin
        perf_cycles = cycles;
        if (cycles > PerfLimit) begin
          fail($sformatf("ROTATE of %0d channels took %0d cycles, limit %0d", c.n, cycles, PerfLimit
               ));
        end
      end
    end
    $fclose(case_fd);
    if (perf_cycles != 0) $display("ROTATE of 1,792 channels: %0d cycles", perf_cycles);
    $display("worst SNR against float64: %0.1f dB over %0d cases", worst_snr, cases);
    if (write_holds) begin
      $display("write holds that kept both lanes of a pass waiting %0d cycles: %0d", WriteWait,
               held_outputs);
      $display("write holds that stopped the reads of a pass: %0d", pass_stalls);
      if (held_outputs == 0) fail("no write hold kept the writes of a pass waiting");
      if (pass_stalls == 0) fail("no write hold reached back to the reads of a pass");
    end
    if (errors == 0) $display("PASS tb_fn_rot");
    else $fatal(1, "FAIL tb_fn_rot: %0d errors", errors);
    $finish;
  end

endmodule
