// Testbench of the vector unit against the C model of the vector numerics
`timescale 1ns / 1ps

module tb_fn_vec;
  import fn_pkg::*;
  import fn_regs_pkg::*;

  localparam int unsigned MemWords = 2048;
  localparam int unsigned Commands = 160;
  localparam int unsigned CommandTimeout = 40000;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  import "DPI-C" function void vec_model_write(
    input int address,
    input bit [255:0] word
  );
  import "DPI-C" function void vec_model_read(
    input int address,
    output bit [255:0] word
  );
  import "DPI-C" function void vec_model_run(
    input int function_code,
    input int src_a,
    input int src_b,
    input int dest,
    input int count,
    input int imm,
    input int elem,
    input longint position,
    input longint floor_position,
    input int capacity
  );
  import "DPI-C" function void vec_model_region(
    input int tokens,
    input longint base,
    input int lane_offsets,
    input int slot_offsets,
    input longint visible
  );
  import "DPI-C" function int vec_model_bound_failures();
  import "DPI-C" function int vec_model_bound_checks();
  import "DPI-C" function int vec_model_table_seen(
    input int function_code,
    input int kind
  );

  logic clk = 1'b0;
  logic rst_n;
  always #1.3 clk = !clk;

  // DUT
  logic cmd_valid, cmd_ready, cpl_valid;
  cmd_t cmd;
  cpl_t cpl;
  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] abort, busy;
  step_t [NumCtx-1:0] step;
  ctx_cfg_t [NumCtx-1:0] ctx_cfg;
  logic [3:0] rd_valid, rd_ready, rd_rsp_valid;
  spad_req_t [3:0] rd_req;
  spad_rsp_t [3:0] rd_rsp;
  logic [1:0] wr_valid, wr_ready, wr_done;
  spad_req_t [1:0] wr_req;

  fn_vec u_dut (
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
      .step_i(step),
      .ctx_cfg_i(ctx_cfg),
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
  // later.
  word_t memory[MemWords];
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned stall_percent = 30;

  spad_addr_t rd_stage[4][$];
  logic [3:0] rd_pipe_valid;
  word_t [3:0] rd_pipe_data;
  spad_req_t wr_stage[2][$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rd_stage[lane]) rd_stage[lane].delete();
      foreach (wr_stage[lane]) wr_stage[lane].delete();
      rd_ready <= '0;
      wr_ready <= '0;
      rd_rsp_valid <= '0;
      rd_pipe_valid <= '0;
      wr_done <= '0;
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        // Answer of the read granted two cycles ago, grant of this cycle, then the new request
        rd_rsp_valid[lane]  <= rd_pipe_valid[lane];
        rd_rsp[lane].rdata  <= rd_pipe_data[lane];
        rd_pipe_valid[lane] <= 1'b0;
        if (rd_stage[lane].size() != 0 && $urandom_range(99) >= stall_percent) begin
          rd_pipe_valid[lane] <= 1'b1;
          rd_pipe_data[lane]  <= memory[rd_stage[lane].pop_front()%MemWords];
        end
        if (rd_valid[lane] && rd_ready[lane]) begin
          if (rd_req[lane].write || rd_req[lane].addr >= MemWords) begin
            $error("read lane %0d: bad request to %0h", lane, rd_req[lane].addr);
            errors++;
          end
          rd_stage[lane].push_back(rd_req[lane].addr);
        end
        rd_ready[lane] <= rd_stage[lane].size() < 2;
      end
      for (int lane = 0; lane < 2; lane++) begin
        wr_done[lane] <= 1'b0;
        if (wr_stage[lane].size() != 0 && $urandom_range(99) >= stall_percent) begin
          spad_req_t request;
          request = wr_stage[lane].pop_front();
          memory[request.addr] = request.wdata;
          wr_done[lane] <= 1'b1;
        end
        if (wr_valid[lane] && wr_ready[lane]) begin
          if (!wr_req[lane].write || wr_req[lane].addr >= MemWords) begin
            $error("write lane %0d: bad request to %0h", lane, wr_req[lane].addr);
            errors++;
          end else begin
            wr_stage[lane].push_back(wr_req[lane]);
          end
        end
        wr_ready[lane] <= wr_stage[lane].size() < 2;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_vec: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Completions are checked against the command in flight
  logic expect_cpl = 1'b0;
  int unsigned cpl_seen = 0;
  cpl_t cpl_expected;

  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      if (!expect_cpl || cpl !== cpl_expected) begin
        $error("unexpected completion ctx %0d epoch %0d", cpl.ctx, cpl.epoch);
        errors++;
      end
      cpl_seen++;
    end
  end

  // Stimulus values
  function automatic logic [31:0] random_fp32(int unsigned kind);
    logic [31:0] value;
    int unsigned pick;
    value = $urandom;
    pick  = $urandom_range(99);
    if (kind == 1) begin
      value[30:23] = 8'($urandom_range(118, 132));
      if (pick < 2) value = {value[31], 31'd0};
      return value;
    end
    if (pick < 70) value[30:23] = 8'($urandom_range(112, 136));
    else if (pick < 80) value[30:23] = 8'($urandom_range(1, 254));
    else if (pick < 84) value = {value[31], 31'd0};
    else if (pick < 87) value[30:23] = 8'd0;
    else if (pick < 89) value = {value[31], 8'hFF, 23'd0};
    else if (pick < 91) value[30:23] = 8'hFF;
    else if (pick < 95) value[30:23] = 8'($urandom_range(130, 134));
    else value[30:23] = 8'($urandom_range(100, 110));
    return value;
  endfunction

  task automatic fill_random(int unsigned base, int unsigned words, int unsigned kind);
    for (int unsigned word = 0; word < words; word++) begin
      for (int lane = 0; lane < 8; lane++) begin
        memory[(base+word)%MemWords][lane*32+:32] = random_fp32(kind);
      end
    end
  endtask

  // With +region, SOFTMAX is modelled with the step region instead of the chain rule
  bit region_model;

  // One command
  int unsigned function_count[12];
  int unsigned aborted = 0;

  task automatic run_command(vec_func_e func, int unsigned src_a, int unsigned src_b,
                             int unsigned dest, int unsigned count, logic [31:0] imm,
                             elem_type_e elem, bit do_abort);
    vector_ops_t ops;
    word_t expected;
    ctx_t context_index;
    int unsigned waited, mismatches;
    longint position, floor_position;
    int capacity;

    context_index = ctx_t'($urandom_range(1));
    position = longint'(step[context_index].position);
    floor_position = longint'(step[context_index].floor);
    capacity = 1 << ctx_cfg[context_index].kv_cap_log2;

    for (int address = 0; address < MemWords; address++) begin
      vec_model_write(address, memory[address]);
    end
    if (func == VecSoftmax && region_model) begin
      vec_model_region(int'(step[context_index].tokens), longint'(step[context_index].region.base),
                       int'(step[context_index].region.lane_offset),
                       int'(step[context_index].region.slot_offset),
                       longint'(step[context_index].region.visible));
    end
    vec_model_run(int'(func), int'(src_a), int'(src_b), int'(dest), int'(count), int'(imm),
                  int'(elem), position, floor_position, capacity);

    ops = '0;
    ops.func = func;
    ops.src_a = tb_addr_t'(src_a);
    ops.src_b = tb_addr_t'(src_b);
    ops.dest = tb_addr_t'(dest);
    ops.length = '{indirect: 1'b0, value: size_t'(count)};
    ops.imm = imm;
    ops.elem = elem;

    @(negedge clk);
    cmd = '0;
    cmd.ctx = context_index;
    cmd.epoch = epoch[context_index];
    cmd.opcode = OpVector;
    cmd.operands = ops;
    cmd.size_a = size_t'(count);
    cmd_valid = 1'b1;
    cpl_expected = '{ctx: context_index, epoch: epoch[context_index]};
    expect_cpl = 1'b1;
    cpl_seen = 0;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = cmd_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

    if (do_abort) begin
      repeat ($urandom_range(1, 150)) @(negedge clk);
      // A command that completed before the abort keeps its completion
      expect_cpl = 1'b0;
      if ($urandom_range(1)) begin
        abort[context_index] = 1'b1;
        @(negedge clk);
        abort[context_index] = 1'b0;
      end else begin
        epoch[context_index] = epoch[context_index] + 1'b1;
      end
      waited = 0;
      while (busy != '0) begin
        @(negedge clk);
        if (++waited > CommandTimeout) begin
          $display("FAIL tb_fn_vec: still busy after abort of function %0d", func);
          $fatal(1, "abort");
        end
      end
      aborted++;
      cpl_seen = 0;
      return;
    end

    waited = 0;
    while (cpl_seen == 0) begin
      @(negedge clk);
      if (busy[context_index] !== 1'b1 || busy[!context_index] !== 1'b0) begin
        if (cpl_seen == 0) begin
          $error("busy_o %b while context %0d runs", busy, context_index);
          errors++;
        end
      end
      if (++waited > CommandTimeout) begin
        $display("FAIL tb_fn_vec: no completion for function %s count %0d", func.name(), count);
        $fatal(1, "timeout");
      end
    end
    cpl_seen   = 0;
    expect_cpl = 1'b0;
    @(negedge clk);
    if (busy != '0) begin
      $error("busy_o still set after completion");
      errors++;
    end

    mismatches = 0;
    for (int address = 0; address < MemWords; address++) begin
      vec_model_read(address, expected);
      if (memory[address] !== expected) begin
        if (mismatches < 4) begin
          $error("%s count %0d elem %0d imm %h: word %0d is %h, expected %h", func.name(), count,
                 elem, imm, address, memory[address], expected);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    function_count[func]++;
  endtask

  // Window of a softmax step
  task automatic random_step(output int unsigned length);
    int unsigned tokens, cap_log2, window, start;
    longint position, floor_position;
    cap_log2 = $urandom_range(6, 7);
    window = (1 << cap_log2) - 16;
    tokens = $urandom_range(1, 8);
    position = $urandom_range(0, 300);
    floor_position = ($urandom_range(2) == 0) ? $urandom_range(0, int'(position)) : 0;
    start = int'((position - window + 1 > floor_position) ? position - window + 1 : floor_position);
    length = int'(position) + tokens - start;
    if ($urandom_range(4) == 0) length = $urandom_range(1, 64);
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      step[context_index] = '0;
      step[context_index].tokens = 4'(tokens);
      step[context_index].position = pos_t'(position);
      step[context_index].floor = pos_t'(floor_position);
      step[context_index].region = chain_region(pos_t'(position));
      ctx_cfg[context_index] = '0;
      ctx_cfg[context_index].kv_cap_log2 = 4'(cap_log2);
    end
  endtask

  task automatic random_command(bit do_abort);
    vec_func_e func;
    int unsigned count, src_a, src_b, dest, head_dim, words;
    logic [31:0] imm;
    elem_type_e elem;

    func = vec_func_e'($urandom_range(11));
    count = $urandom_range(1, 72);
    src_a = $urandom_range(0, 500);
    src_b = $urandom_range(600, 1100);
    dest = $urandom_range(1200, 1900);
    elem = elem_type_e'($urandom_range(2));
    imm = random_fp32(1);
    stall_percent = $urandom_range(0, 60);
    fill_random(0, MemWords, 0);

    unique case (func)
      VecRmsNorm: imm = {1'b0, 8'($urandom_range(100, 118)), 23'($urandom)};
      VecRope: begin
        head_dim = 1 << $urandom_range(1, 7);
        imm = 32'(head_dim);
        count = 2 * $urandom_range(1, 36);
      end
      VecSoftmax: begin
        random_step(count);
        fill_random(src_a, count, 1);
        imm = {1'b0, 8'($urandom_range(122, 128)), 23'($urandom)};
      end
      VecQuantize: if ($urandom_range(7) == 0) fill_random(src_a, count, 1);
      VecTranspose: begin
        imm   = 32'($urandom_range(1));
        count = $urandom_range(1, 96);
      end
      VecCopy: count = $urandom_range(1, 120);
      default: ;
    endcase

    if (func inside {VecAdd, VecScale, VecRope, VecSwiglu} && $urandom_range(3) == 0) begin
      dest = src_a;
    end
    if ($urandom_range(9) == 0) begin
      words = $urandom_range(1, 4);
      fill_random(src_a, words, 0);
    end
    run_command(func, src_a, src_b, dest, count, imm, elem, do_abort);
  endtask


  // Directed sweeps of exp, rcp and rsqrt
  // Input kinds and results counted by the C model
  localparam int Kinds = 12;
  localparam string KindNames[Kinds] = '{
      "NaN",
      "+inf",
      "-inf",
      "+0",
      "-0",
      "+subnormal",
      "-subnormal",
      "+normal",
      "-normal",
      "gave inf",
      "gave zero",
      "gave 2^-126"
  };

  // Kinds each function must see. rcp only gets sums, FP16 scales and K through the unit, so
  // it never sees a negative, subnormal or -0 input, and rsqrt never sees -0 or a subnormal.
  localparam bit [Kinds-1:0] KindsNeeded[3] = '{
      12'b0111_1111_1111,
      12'b0100_1000_1011,
      12'b0001_1000_1111
  };

  localparam logic [31:0] ExpEdges[19] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3380_0000,
      32'hB380_0000
  };

  // 89 (special bound), 88.72 (overflow) and -87.34 (flush), visited ulp by ulp
  localparam logic [31:0] ExpThresholds[4] = '{
      32'h42B2_0000,
      32'hC2B2_0000,
      32'h42B1_7218,
      32'hC2AE_AC50
  };
  localparam int unsigned ThresholdUlps = 64;

  localparam logic [31:0] EpsilonEdges[15] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'hFF80_0001
  };

  function automatic logic [31:0] random_pattern(int unsigned low_field, int unsigned high_field);
    logic [31:0] value;
    value = $urandom;
    value[30:23] = 8'($urandom_range(low_field, high_field));
    return value;
  endfunction

  function automatic logic [31:0] exp_sweep_value(int unsigned index);
    int unsigned edges, thresholds, pick;
    logic [31:0] value;
    edges = $size(ExpEdges);
    thresholds = $size(ExpThresholds) * (2 * ThresholdUlps + 1);
    if (index < edges) return ExpEdges[index];
    index -= edges;
    if (index < thresholds) begin
      return ExpThresholds[index/(2*ThresholdUlps+1)] + index % (2 * ThresholdUlps + 1) -
          ThresholdUlps;
    end
    pick = $urandom_range(99);
    if (pick < 60) return random_pattern(100, 133);
    if (pick < 80) return random_pattern(0, 255);
    value = 32'($urandom_range(0, 32'h42B2_0000));
    value[31] = 1'($urandom);
    return value;
  endfunction

  function automatic void set_window(longint position, longint floor_position, int unsigned tokens,
                                     int unsigned cap_log2);
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      step[context_index] = '0;
      step[context_index].tokens = 4'(tokens);
      step[context_index].position = pos_t'(position);
      step[context_index].floor = pos_t'(floor_position);
      step[context_index].region = chain_region(pos_t'(position));
      ctx_cfg[context_index] = '0;
      ctx_cfg[context_index].kv_cap_log2 = 4'(cap_log2);
    end
  endfunction

  function automatic void put_row(int unsigned base, int unsigned row, int lane,
                                  logic [31:0] value);
    memory[(base+row)%MemWords][lane*32+:32] = value;
  endfunction

  // SWIGLU takes exp of -g over the whole range and rcp of 1 + exp(-g) from 1 to +inf
  task automatic sweep_swiglu(int unsigned commands);
    int unsigned rows, index;
    rows  = 64;
    index = 0;
    for (int unsigned command = 0; command < commands; command++) begin
      fill_random(0, MemWords, 0);
      for (int unsigned row = 0; row < rows; row++) begin
        for (int lane = 0; lane < 8; lane++) begin
          put_row(100, row, lane, exp_sweep_value(index) ^ 32'h8000_0000);
          put_row(700, row, lane, 32'h3F80_0000);
          index++;
        end
      end
      run_command(VecSwiglu, 100, 700, 1300, rows, '0, ElemFp32, 1'b0);
    end
  endtask

  // SOFTMAX with the maximum 0 in the last row, so exp sees every other row unchanged
  task automatic sweep_softmax(int unsigned commands);
    int unsigned rows, index;
    logic [31:0] value;
    rows  = 112;
    index = 0;
    set_window(longint'(rows - 1), 0, 8, 7);
    for (int unsigned command = 0; command < commands; command++) begin
      fill_random(0, MemWords, 0);
      for (int unsigned row = 0; row < rows; row++) begin
        for (int lane = 0; lane < 8; lane++) begin
          value = exp_sweep_value(index);
          index++;
          value[31] = 1'b1;
          if (value[30:23] == 8'hFF && value[22:0] != 0) value = 32'hFF80_0000;
          if (row == rows - 1) value = '0;
          put_row(100, row, lane, value);
        end
      end
      run_command(VecSoftmax, 100, 700, 1300, rows, 32'h3F80_0000, ElemFp32, 1'b0);
    end
  endtask

  // SOFTMAX with every score negative, so the maximum must start below zero
  task automatic sweep_softmax_negative(int unsigned commands);
    int unsigned rows;
    logic [31:0] value;
    rows = 16;
    set_window(longint'(rows - 1), 0, 8, 7);
    for (int unsigned command = 0; command < commands; command++) begin
      fill_random(0, MemWords, 0);
      for (int unsigned row = 0; row < rows; row++) begin
        for (int lane = 0; lane < 8; lane++) begin
          value = random_pattern(118, 130);
          value[31] = 1'b1;
          put_row(100, row, lane, value);
        end
      end
      run_command(VecSoftmax, 100, 700, 1300, rows, 32'h3F80_0000, ElemFp32, 1'b0);
    end
  endtask

  // QUANTIZE takes rcp of its FP16 scale: zero, subnormal, normal and infinite scales and NaN
  task automatic sweep_quantize(int unsigned commands);
    logic [31:0] amax;
    int unsigned pick;
    for (int unsigned command = 0; command < commands; command++) begin
      fill_random(0, MemWords, 0);
      for (int lane = 0; lane < 8; lane++) begin
        pick = $urandom_range(99);
        if (pick < 5) amax = '0;
        else if (pick < 8) amax = 32'h7F80_0000;
        else if (pick < 10) amax = 32'h7FC0_0000;
        else if (pick < 20) amax = random_pattern(127 - 40, 127 - 20);
        else if (pick < 30) amax = random_pattern(127 + 20, 127 + 30);
        else amax = random_pattern(127 - 32, 127 + 24);
        amax[31] = 1'($urandom);
        for (int unsigned row = 0; row < 4; row++) begin
          put_row(100, row, lane, row == 0 ? amax : random_pattern(0, 100));
        end
      end
      run_command(VecQuantize, 100, 700, 1300, 4, '0, ElemFp32, 1'b0);
    end
  endtask

  // RMSNORM over two rows: ms = x0^2 / 2 + epsilon, and row 1 holds 2^-64, whose square
  // flushes, so its output (2^-64 r) 2^64 shows r itself
  task automatic sweep_rmsnorm(int unsigned commands);
    logic [31:0] epsilon;
    for (int unsigned command = 0; command < commands; command++) begin
      fill_random(0, MemWords, 0);
      if (command < $size(EpsilonEdges)) epsilon = EpsilonEdges[command];
      else if (command % 2 == 0) epsilon = random_pattern(command % 256, command % 256);
      else epsilon = random_pattern(0, 255);
      for (int lane = 0; lane < 8; lane++) begin
        put_row(100, 0, lane, lane == 0 ? 32'h0 : lane == 1 ? 32'h3F80_0000 : random_pattern(
                lane == 7 ? 0 : 40, lane == 7 ? 255 : 190));
        put_row(100, 1, lane, 32'h1F80_0000);
      end
      memory[700][0+:32]  = 32'h3F80_0000;
      memory[700][32+:32] = 32'h5F80_0000;
      run_command(VecRmsNorm, 100, 700, 1300, 2, epsilon, ElemFp32, 1'b0);
    end
  endtask

  // Tree regions. A shape gives the parent of nodes 1 to nodes (parent[i] < i, at most four
  // children each), and depth[0] = 0 is the root.
  typedef struct {
    int nodes;
    int parent[8];
    int depth[8];
  } shape_t;

  int unsigned shared_four = 0, region_commands = 0;

  function automatic shape_t random_shape(int max_nodes);
    shape_t shape;
    int children[8];
    shape.nodes = $urandom_range(1, max_nodes);
    shape.depth[0] = 0;
    children = '{default: 0};
    shape.parent[1] = 0;
    shape.depth[1] = 1;
    children[0] = 1;
    for (int i = 2; i <= shape.nodes; i++) begin
      do shape.parent[i] = $urandom_range(0, i - 1); while (children[shape.parent[i]] == 4);
      children[shape.parent[i]]++;
      shape.depth[i] = shape.depth[shape.parent[i]] + 1;
    end
    return shape;
  endfunction

  function automatic bit is_ancestor(shape_t shape, int ancestor, int node);
    for (int x = node; x != 0; x = shape.parent[x]) if (x == ancestor) return 1'b1;
    return ancestor == 0;
  endfunction

  // Lanes the step does not use get random offsets and visibility, which the unit computes too
  function automatic region_t random_unused(region_t region, int tokens);
    for (int lane = tokens; lane < TokenLanes; lane++) begin
      region.lane_offset[lane] = LaneOffsetW'($urandom);
      region.visible[lane] = TokenLanes'($urandom);
    end
    return region;
  endfunction

  // Window of the region and the step around it, as the scheduler computes the window length
  function automatic int unsigned region_window(longint position, int unsigned tokens,
                                                region_t region, longint floor_position,
                                                int unsigned cap_log2);
    longint lowest, start;
    lowest = longint'(region.base) + longint'(region.lane_offset[0]);
    for (int lane = 1; lane < int'(tokens); lane++) begin
      if (longint'(region.base) + longint'(region.lane_offset[lane]) < lowest) begin
        lowest = longint'(region.base) + longint'(region.lane_offset[lane]);
      end
    end
    start = lowest - ((longint'(1) << cap_log2) - 16) + 1;
    if (floor_position > start) start = floor_position;
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      step[context_index] = '0;
      step[context_index].tokens = 4'(tokens);
      step[context_index].position = pos_t'(position);
      step[context_index].floor = pos_t'(floor_position);
      step[context_index].region = region;
      ctx_cfg[context_index] = '0;
      ctx_cfg[context_index].kv_cap_log2 = 4'(cap_log2);
    end
    return 32'(position + tokens - start);
  endfunction

  // Target verify: r pending lanes and the root at consecutive positions from P, then node i at
  // slot P + r + i and position P + r + depth(i)
  function automatic region_t verify_region(longint position, shape_t shape, int pending);
    region_t region;
    region = '0;
    region.base = pos_t'(position);
    for (int lane = 0; lane <= pending; lane++) begin
      region.lane_offset[lane] = LaneOffsetW'(lane);
      region.slot_offset[lane] = LaneOffsetW'(lane);
      for (int slot = 0; slot <= lane; slot++) region.visible[lane][slot] = 1'b1;
    end
    for (int i = 1; i <= shape.nodes; i++) begin
      int lane = pending + i;
      region.lane_offset[lane] = LaneOffsetW'(pending + shape.depth[i]);
      region.slot_offset[lane] = LaneOffsetW'(pending + shape.depth[i]);
      for (int slot = 0; slot <= pending; slot++) region.visible[lane][slot] = 1'b1;
      for (int node = 1; node <= i; node++) begin
        if (is_ancestor(shape, node, i)) region.visible[lane][pending+node] = 1'b1;
      end
    end
    return region;
  endfunction

  // Draft level step of depth level: the root at the base, then the nodes with children of each
  // depth in index order, and the lanes are those of depth level. Returns the first lane's slot.
  function automatic longint level_region(longint root, shape_t shape, int level,
                                          output region_t region, output int tokens);
    int slot_of[8];
    int slot;
    bit has_children[8];
    longint position;
    region = '0;
    region.base = pos_t'(root);
    has_children = '{default: 0};
    for (int i = 1; i <= shape.nodes; i++) has_children[shape.parent[i]] = 1'b1;
    slot_of[0] = 0;
    region.visible[0][0] = 1'b1;
    slot = 1;
    tokens = 0;
    position = root + 1;
    for (int depth = 1; depth <= level; depth++) begin
      for (int i = 1; i <= shape.nodes; i++) begin
        if (shape.depth[i] == depth && has_children[i]) begin
          slot_of[i] = slot;
          region.slot_offset[slot] = LaneOffsetW'(depth);
          if (depth == level) begin
            if (tokens == 0) position = root + slot;
            region.lane_offset[tokens] = LaneOffsetW'(depth);
            for (int node = 0; node <= i; node++) begin
              if (node == 0 || (shape.depth[node] < depth && is_ancestor(shape, node, i))) begin
                region.visible[tokens][slot_of[node]] = 1'b1;
              end
            end
            region.visible[tokens][slot] = 1'b1;
            tokens++;
          end
          slot++;
        end
      end
    end
    return position;
  endfunction

  // Count the slots of the window that share one position
  function automatic int unsigned most_shared(region_t region, longint position, int tokens);
    int unsigned count[8], most;
    count = '{default: 0};
    most  = 0;
    for (int slot = 0; slot < 8; slot++) begin
      if (longint'(region.base) + slot < position + tokens) begin
        count[region.slot_offset[slot]]++;
        if (count[region.slot_offset[slot]] > most) most = count[region.slot_offset[slot]];
      end
    end
    return most;
  endfunction

  task automatic region_command(region_t region, longint position, int unsigned tokens);
    int unsigned cap_log2, length;
    longint floor_position;
    cap_log2 = $urandom_range(6, 7);
    floor_position = ($urandom_range(3) == 0) ? longint'($urandom_range(0, int'(region.base))) : 0;
    region = random_unused(region, int'(tokens));
    length = region_window(position, tokens, region, floor_position, cap_log2);
    fill_random(0, MemWords, 0);
    fill_random(100, length, 1);
    if (most_shared(region, position, int'(tokens)) >= 4) shared_four++;
    region_commands++;
    run_command(VecSoftmax, 100, 700, 1300, length, {
                1'b0, 8'($urandom_range(122, 128)), 23'($urandom)}, ElemFp32, 1'b0);
  endtask

  // Verifies with four siblings first, at both parities of the window start, then random trees
  // of verifies and level steps, and chain steps through the region rule
  task automatic sweep_region(int unsigned commands);
    shape_t siblings;
    siblings.nodes  = 7;
    siblings.parent = '{0, 0, 0, 0, 0, 1, 1, 3};
    siblings.depth  = '{0, 1, 1, 1, 1, 2, 2, 2};
    for (int parity = 0; parity < 4; parity++) begin
      region_command(verify_region(longint'(200 + parity), siblings, 0), longint'(200 + parity), 8);
    end
    for (int unsigned command = 0; command < commands; command++) begin
      shape_t  shape;
      region_t region;
      int pending, tokens, pick, level;
      longint position, root;
      pick = $urandom_range(3);
      position = longint'($urandom_range(10, 300));
      if (pick == 0) begin
        tokens = $urandom_range(1, 8);
        region_command(chain_region(pos_t'(position)), position, tokens);
      end else if (pick == 1) begin
        pending = $urandom_range(0, 3);
        shape   = random_shape(7 - pending);
        region_command(verify_region(position, shape, pending), position,
                       pending + 1 + shape.nodes);
      end else begin
        do shape = random_shape(7); while (shape.depth[shape.nodes] < 2);
        root  = position;
        level = 1;
        for (int i = 1; i <= shape.nodes; i++) begin
          if (shape.depth[shape.parent[i]] > level - 1) level = shape.depth[shape.parent[i]];
        end
        level = $urandom_range(1, level);
        position = level_region(root, shape, level, region, tokens);
        region_command(region, position, tokens);
      end
    end
  endtask

  task automatic report_table_sweeps();
    string names[3] = '{"exp", "rcp", "rsqrt"};
    string line;
    int count;
    for (int function_code = 0; function_code < 3; function_code++) begin
      line = names[function_code];
      for (int kind = 0; kind < Kinds; kind++) begin
        count = vec_model_table_seen(function_code, kind);
        line  = {line, $sformatf(", %s %0d", KindNames[kind], count)};
        if (KindsNeeded[function_code][kind] && count == 0) begin
          $error("%s never saw %s", names[function_code], KindNames[kind]);
          errors++;
        end
      end
      $display("tb_fn_vec: %s", line);
    end
  endtask

  // Main sequence
  initial begin
    int unsigned seed_count;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    abort = '0;
    epoch = '0;
    step = '0;
    ctx_cfg = '0;
    rd_rsp_valid = '0;
    rd_rsp = '0;
    // Every token lane is in use until a softmax step sets its own count
    for (int context_index = 0; context_index < NumCtx; context_index++) begin
      step[context_index].tokens = 4'(TokenLanes);
      step[context_index].region = chain_region('0);
      ctx_cfg[context_index].kv_cap_log2 = 4'd6;
    end
    repeat (5) @(negedge clk);
    if (cmd_ready !== 1'b0 || rd_valid !== '0 || wr_valid !== '0 || cpl_valid !== 1'b0) begin
      $error("valid or ready output high in reset");
      errors++;
    end
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    stall_percent = 20;
    if ($test$plusargs("region")) begin
      region_model = 1'b1;
      sweep_region(200);
      $display("tb_fn_vec: %0d region softmax commands, %0d with four slots of one position",
               region_commands, shared_four);
      if (shared_four == 0) begin
        $error("no region had four slots of one position");
        errors++;
      end
      if (errors == 0) begin
        $display("PASS tb_fn_vec");
      end else begin
        $display("FAIL tb_fn_vec: %0d errors", errors);
      end
      $finish;
    end
    sweep_swiglu(24);
    sweep_softmax(8);
    sweep_softmax_negative(4);
    sweep_quantize(64);
    sweep_rmsnorm(320);

    for (int unsigned index = 0; index < Commands; index++) begin
      random_command(1'b0);
      if (index % 10 == 9) begin
        random_command(1'b1);
      end
    end

    seed_count = 0;
    for (int function_code = 0; function_code < 12; function_code++) begin
      if (function_count[function_code] == 0) begin
        $error("function %0d never checked", function_code);
        errors++;
      end
    end
    if (vec_model_bound_failures() != 0) begin
      $error("%0d of %0d table results outside the error bound", vec_model_bound_failures(),
             vec_model_bound_checks());
      errors++;
    end
    if (vec_model_bound_checks() == 0) begin
      $error("no table result checked");
      errors++;
    end
    report_table_sweeps();
    $display("tb_fn_vec: %0d commands, %0d aborted, %0d table results checked", Commands, aborted,
             vec_model_bound_checks());
    if (errors == 0) begin
      $display("PASS tb_fn_vec");
    end else begin
      $display("FAIL tb_fn_vec: %0d errors", errors);
    end
    $finish;
  end

endmodule
