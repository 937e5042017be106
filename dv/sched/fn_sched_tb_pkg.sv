// Program builders, random program generator and reference interpreter for tb_fn_sched
package fn_sched_tb_pkg;

  import fn_pkg::*;
  import fn_regs_pkg::*;

  // Expected command of one queue
  typedef struct {
    opcode_e opcode;
    logic [OperandW-1:0] operands;
    ext_addr_t ext_addr;
    size_t size_a;
    size_t size_b;
    queue_mask_t wait_mask;
    queue_mask_t signal_mask;
    int index;
  } expect_t;

  // Layer sizes after k layer markers of a step
  function automatic size_t layer_size_after(size_t base, int markers);
    return base + size_t'(32 * markers);
  endfunction

  function automatic logic [InstrW-1:0] encode(
      opcode_e op, queue_mask_t wait_mask, queue_mask_t signal_mask, logic [OperandW-1:0] operands);
    instr_t instr;
    instr.opcode = op;
    instr.wait_mask = wait_mask;
    instr.signal_mask = signal_mask;
    instr.operands = operands;
    return instr;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic size_op_t random_size(int max_immediate);
    size_op_t size;
    size.indirect = $urandom % 3 == 0;
    size.value = size.indirect ? SizeW'(random_range(0, 5)) :
        SizeW'(random_range(1, max_immediate));
    return size;
  endfunction

  // Aligned offsets keep every address 64-byte aligned
  function automatic logic [31:0] random_offset();
    return {$urandom % 32'h0100_0000} << 6;
  endfunction

  function automatic logic [BaseRegW-1:0] random_base();
    return BaseRegW'($urandom % NumBaseRegs);
  endfunction

  function automatic tb_addr_t random_tb(int limit);
    return tb_addr_t'($urandom % unsigned'(limit));
  endfunction

  // Rotated channels of each context in the random programs, whose ROTATE length is this
  // immediate. Context 1 uses the largest n, which ROT_N may also give as 0.
  function automatic int rotate_channels(int ctx);
    return ctx == 0 ? 1792 : 16384;
  endfunction

  // Rotation settings as decode must judge them, with n, U and L as plain integers
  function automatic int rotation_n(rot_cfg_t rot);
    return rot.n == '0 ? 16384 : int'(rot.n);
  endfunction

  function automatic int pass_channels(rot_pass_t pass);
    return int'(pass.blocks) * int'(pass.m) * (1 << pass.k);
  endfunction

  function automatic logic rotation_legal(rot_cfg_t rot, int length);
    int n, upper, lower;
    n = rotation_n(rot);
    upper = pass_channels(rot.upper);
    lower = pass_channels(rot.lower);
    return length == n && n % 64 == 0 && n <= 16384 && upper <= n && lower <= n &&
        upper + lower >= n;
  endfunction

  function automatic rot_pass_t make_pass(int k, int m, int blocks);
    rot_pass_t pass;
    pass.k = 3'(k);
    pass.m = 6'(m);
    pass.blocks = 8'(blocks);
    return pass;
  endfunction

  // Random passes of order m x 2^k that lie within n and cover it
  function automatic rot_cfg_t random_rotation(int n);
    rot_cfg_t rot;
    rot   = '0;
    rot.n = (n == 16384 && $urandom % 2) ? '0 : 15'(n);
    for (int attempt = 0; attempt < 100; attempt++) begin
      int k_upper, m_upper, k_lower, m_lower, unit_upper, unit_lower, most, least, upper;
      k_upper = random_range(1, 6);
      m_upper = random_range(1, 32);
      k_lower = random_range(1, 6);
      m_lower = random_range(1, 32);
      unit_upper = m_upper << k_upper;
      unit_lower = m_lower << k_lower;
      if (unit_upper > n || unit_lower > n) continue;
      most = n / unit_upper;
      if (most > 255) most = 255;
      rot.upper = make_pass(k_upper, m_upper, random_range(0, most));
      upper = pass_channels(rot.upper);
      least = (n - upper + unit_lower - 1) / unit_lower;
      most = n / unit_lower;
      if (most > 255) most = 255;
      if (least > most) continue;
      rot.lower = make_pass(k_lower, m_lower, random_range(least, most));
      return rot;
    end
    rot.upper = make_pass(6, 1, n / 64 > 255 ? 255 : n / 64);
    rot.lower = make_pass(6, 1, n / 64 - int'(rot.upper.blocks));
    return rot;
  endfunction

  // Operands of one queue instruction, legal for the context
  function automatic logic [OperandW-1:0] random_operands(opcode_e op, int ctx,
                                                          weight_src_e source);
    logic [OperandW-1:0] operands;
    operands = '0;
    case (op)
      OpLoad2d, OpStore2d: begin
        move_ops_t m;
        m.base = random_base();
        m.offset = random_offset();
        m.tb_addr = random_tb(8192);
        m.row_words = 12'(random_range(0, 16));
        m.rows = 12'(random_range(0, 8));
        m.ext_stride = 24'(random_range(0, 64)) << 5;
        m.tb_stride = tb_addr_t'(random_range(0, 64));
        operands = m;
      end
      OpGather: begin
        gather_ops_t g;
        g = '0;
        g.base = random_base();
        g.offset = random_offset();
        g.tb_addr = random_tb(8192);
        g.row_words = 12'(random_range(1, 8));
        g.tb_stride = tb_addr_t'(random_range(0, 32));
        g.index = gather_index_e'($urandom % 2);
        g.pitch_log2 = 5'(random_range(5, 12));
        operands = g;
      end
      OpWeightLoad: begin
        weight_load_ops_t w;
        w = '0;
        w.base = random_base();
        w.offset = random_offset();
        w.words = 24'(random_range(1, 100000));
        operands = w;
      end
      OpKvLoad: begin
        kv_load_ops_t k;
        k = '0;
        k.base = random_base();
        k.offset = random_offset();
        k.kind = kv_kind_e'($urandom % 2);
        k.head_dim = ($urandom % 2) ? 8'd128 : 8'd64;
        operands = k;
      end
      OpKvAppend: begin
        kv_append_ops_t k;
        k = '0;
        k.base = random_base();
        k.offset = random_offset();
        k.kind = kv_kind_e'($urandom % 2);
        k.head_dim = ($urandom % 2) ? 8'd128 : 8'd64;
        k.tb_addr = random_tb(8192);
        operands = k;
      end
      OpDraftLoad: begin
        draft_load_ops_t d;
        d = '0;
        d.base = random_base();
        d.index_offset = random_offset();
        d.codebook_offset = 24'(random_range(0, 1000)) << 6;
        d.k = random_size(4096);
        d.n = random_size(4096);
        d.block_lanes = 6'(1 << random_range(0, 5));
        d.block_span_log2 = 5'(random_range(0, 10));
        operands = d;
      end
      OpNmsCopy: begin
        nms_copy_ops_t n;
        n = '0;
        n.base = random_base();
        n.offset = random_offset();
        n.tb_addr = random_tb(8192);
        n.words = 16'(random_range(1, 512));
        operands = n;
      end
      OpMatmul: begin
        matmul_ops_t m;
        m = '0;
        m.act_addr = random_tb(8192);
        m.act_scale_addr = random_tb(8192);
        m.dest_addr = random_tb(8192);
        m.scale = 16'($urandom);
        m.k = random_size(4096);
        m.n = random_size(4096);
        m.weight_src = source;
        m.weight_fmt = weight_fmt_e'($urandom % 2);
        m.group_mode = group_mode_e'($urandom % 2);
        m.scale_mode = scale_mode_e'($urandom % 3);
        m.out_mode = out_mode_e'($urandom % 2);
        operands = m;
      end
      OpVector: begin
        vector_ops_t v;
        v = '0;
        v.func = vec_func_e'($urandom % 12);
        v.src_a = random_tb(8192);
        v.src_b = random_tb(8192);
        v.dest = random_tb(8192);
        v.length = random_size(4096);
        v.imm = $urandom;
        v.elem = elem_type_e'($urandom % 3);
        operands = v;
      end
      OpRotate: begin
        rotate_ops_t r;
        r = '0;
        r.src = random_tb(8192);
        r.dest = random_tb(8192);
        r.work = random_tb(8192);
        r.length = '{indirect: 1'b0, value: SizeW'(rotate_channels(ctx))};
        operands = r;
      end
      default: operands = '0;
    endcase
    return operands;
  endfunction

  function automatic logic [InstrW-1:0] loop_instr(opcode_e op, int level, int count);
    loop_ops_t l;
    l = '0;
    l.level = level[0];
    l.count = LoopCountW'(count);
    return encode(op, '0, '0, l);
  endfunction

  function automatic logic [InstrW-1:0] base_set_instr(int dest, ext_addr_t value);
    base_set_ops_t b;
    b = '0;
    b.dest = BaseRegW'(dest);
    b.value = value;
    return encode(OpBaseSet, '0, '0, b);
  endfunction

  function automatic logic [InstrW-1:0] base_add_instr(int dest, int source, ext_addr_t increment);
    base_add_ops_t b;
    b = '0;
    b.dest = BaseRegW'(dest);
    b.source = BaseRegW'(source);
    b.increment = increment;
    return encode(OpBaseAdd, '0, '0, b);
  endfunction

  // Random well-formed programs. Every wait consumes a signal made earlier in the same loop
  // body, so no step can deadlock, and no queue pair signals more than 14 times in a step, so
  // no counter can overflow whatever the engine timing.
  localparam int unsigned MaxSignals = 14;

  class program_gen;
    int ctx;
    logic [InstrW-1:0] words[$];
    int signals[NumQueues][NumQueues];

    function new(int context_id);
      ctx = context_id;
    endfunction

    function void queue_instr(queue_e q, ref int open[NumQueues][NumQueues], ref int streams[3],
                              input int weight, input logic flush);
      opcode_e op;
      weight_src_e source;
      queue_mask_t wait_mask, signal_mask;
      source = WeightFromWb;
      wait_mask = '0;
      signal_mask = '0;

      case (q)
        QueueLd: begin
          int pick;
          pick = flush ? 0 : random_range(0, 3);
          op = pick == 0 ? OpLoad2d : pick == 1 ? OpGather :
               (pick == 2 && ctx == 0) ? OpWeightLoad : OpKvLoad;
        end
        QueueDwl: op = (!flush && ctx == 1 && $urandom % 2 == 0) ? OpDraftLoad : OpNmsCopy;
        QueueSt:  op = (!flush && $urandom % 2 == 0) ? OpKvAppend : OpStore2d;
        default: begin
          int pick;
          pick = flush ? 0 : random_range(0, 5);
          op   = pick <= 1 ? OpVector : pick == 2 ? OpRotate : pick == 3 ? OpHandoff : OpMatmul;
          if (op == OpMatmul) begin
            int ring;
            ring = random_range(0, 2);
            if (streams[ring] == 0) begin
              op = OpVector;
            end else begin
              streams[ring]--;
              source = ring == 0 ? WeightFromWb : ring == 2 ? WeightFromDraft :
                  ($urandom % 2 ? WeightFromKvKeys : WeightFromKvVals);
            end
          end
        end
      endcase
      if (op == OpWeightLoad) streams[0]++;
      if (op == OpKvLoad) streams[1]++;
      if (op == OpDraftLoad) streams[2]++;

      if (!flush) begin
        for (int p = 0; p < NumQueues; p++) begin
          if (p != q && open[p][q] > 0 && $urandom % 2 == 0) begin
            wait_mask[p] = 1'b1;
            open[p][q]--;
          end
        end
        for (int c = 0; c < NumQueues; c++) begin
          if (c != q && $urandom % 100 < 30 && signals[q][c] + weight <= MaxSignals) begin
            signal_mask[c] = 1'b1;
            open[q][c]++;
            signals[q][c] += weight;
          end
        end
      end else begin
        for (int p = 0; p < NumQueues; p++) begin
          if (open[p][q] > 0) begin
            wait_mask[p] = 1'b1;
            open[p][q]--;
          end
        end
      end
      words.push_back(encode(op, wait_mask, signal_mask, random_operands(op, ctx, source)));
    endfunction

    function void body(int depth, int weight, int items);
      int open[NumQueues][NumQueues];
      int streams[3];
      open = '{default: 0};
      streams = '{default: 0};

      for (int i = 0; i < items; i++) begin
        int pick;
        pick = random_range(0, 99);
        if (pick < 8 && depth < LoopLevels) begin
          int count;
          count = random_range(1, 3);
          words.push_back(loop_instr(OpLoop, depth, count));
          body(depth + 1, weight * count, random_range(2, 8));
          words.push_back(loop_instr(OpEndLoop, depth, 0));
        end else if (pick < 13) begin
          words.push_back(base_set_instr(random_range(0, 15), {$urandom % 32'h0400_0000, 6'b0}));
        end else if (pick < 18) begin
          ext_addr_t increment;
          increment = ExtAddrW'({$urandom % 32'h0010_0000, 6'b0});
          if ($urandom % 2) increment = -increment;
          words.push_back(base_add_instr(random_range(0, 15), random_range(0, 15), increment));
        end else if (pick < 21) begin
          words.push_back(encode(OpLayer, '0, '0, '0));
        end else if (pick < 23) begin
          words.push_back(encode(OpNop, '0, '0, '0));
        end else begin
          queue_e q;
          q = queue_e'(random_range(0, 3));
          queue_instr(q, open, streams, weight, 1'b0);
        end
      end

      // Close the body: pair open streams, then consume open signals
      for (int r = 0; r < 3; r++) begin
        while (streams[r] > 0) begin
          weight_src_e source;
          source = r == 0 ? WeightFromWb : r == 1 ? WeightFromKvKeys : WeightFromDraft;
          streams[r]--;
          words.push_back(encode(OpMatmul, '0, '0, random_operands(OpMatmul, ctx, source)));
        end
      end
      for (int q = 0; q < NumQueues; q++) begin
        logic pending;
        pending = 1'b1;
        while (pending) begin
          pending = 1'b0;
          for (int p = 0; p < NumQueues; p++) begin
            if (open[p][q] > 0) pending = 1'b1;
          end
          if (pending) queue_instr(queue_e'(q), open, streams, weight, 1'b1);
        end
      end
    endfunction

    function void generate_program(int items);
      words.delete();
      signals = '{default: 0};
      body(0, 1, items);
      words.push_back(encode(OpEnd, '0, '0, '0));
    endfunction
  endclass

  // Lowest position of the step's lanes, base + lane_offset[i] over i < n
  function automatic longint lowest_position(step_t step);
    longint lowest;
    lowest = longint'(step.region.base) + longint'(step.region.lane_offset[0]);
    for (int lane = 1; lane < int'(step.tokens); lane++) begin
      longint position;
      position = longint'(step.region.base) + longint'(step.region.lane_offset[lane]);
      if (position < lowest) lowest = position;
    end
    return lowest;
  endfunction

  // Reference interpreter of one step: expected commands per queue, in order
  class interpreter;
    expect_t commands[NumQueues][$];
    int layers;

    function size_t resolve(size_op_t operand, size_t sizes[NumLayerSizes], longint window,
                            int tokens);
      if (!operand.indirect) return operand.value;
      case (operand.value[2:0])
        0, 1, 2, 3: return sizes[operand.value[1:0]];
        4: return size_t'(window);
        default: return size_t'(tokens);
      endcase
    endfunction

    // Runs up to END or to the instruction at stop_index, whichever comes first
    function void run(logic [InstrW-1:0] program_words[$], ctx_cfg_t cfg, step_t step,
                      int stop_index);
      ext_addr_t base[NumBaseRegs];
      int loop_start[LoopLevels];
      int loop_left[LoopLevels];
      size_t sizes[NumLayerSizes];
      longint window, low, lowest;
      int pc, executed;

      foreach (commands[q]) commands[q].delete();
      layers  = 0;
      base[0] = '0;
      base[1] = cfg.kv_base;
      for (int n = 2; n < 8; n++) base[n] = cfg.base[n-2];
      for (int n = 8; n < NumBaseRegs; n++) base[n] = '0;
      for (int i = 0; i < NumLayerSizes; i++) sizes[i] = cfg.layer_size[i];
      lowest = lowest_position(step);
      low = lowest - ((longint'(1) << cfg.kv_cap_log2) - 16) + 1;
      if (longint'(step.floor) > low) low = longint'(step.floor);
      window = longint'(step.position) + longint'(step.tokens) - low;
      if (window < 0) window = 0;

      pc = 0;
      executed = 0;
      while (pc < program_words.size() && pc != stop_index && executed < 100000) begin
        instr_t instr;
        instr = program_words[pc];
        executed++;
        case (instr.opcode)
          OpEnd: break;
          OpLoop: begin
            loop_ops_t l;
            l = instr.operands;
            loop_start[l.level] = pc + 1;
            loop_left[l.level] = l.count;
            pc++;
          end
          OpEndLoop: begin
            loop_ops_t l;
            l = instr.operands;
            if (loop_left[l.level] > 1) begin
              loop_left[l.level]--;
              pc = loop_start[l.level];
            end else begin
              pc++;
            end
          end
          OpBaseSet: begin
            base_set_ops_t b;
            b = instr.operands;
            if (b.dest != 0) base[b.dest] = b.value;
            pc++;
          end
          OpBaseAdd: begin
            base_add_ops_t b;
            b = instr.operands;
            if (b.dest != 0) base[b.dest] = base[b.source] + b.increment;
            pc++;
          end
          OpLayer: begin
            layers++;
            for (int i = 0; i < NumLayerSizes; i++) begin
              sizes[i] = layer_size_after(cfg.layer_size[i], layers);
            end
            pc++;
          end
          OpNop: pc++;
          default: begin
            expect_t e;
            e.opcode = instr.opcode;
            e.operands = instr.operands;
            e.wait_mask = instr.wait_mask;
            e.signal_mask = instr.signal_mask;
            e.index = pc;
            e.ext_addr = '0;
            e.size_a = '0;
            e.size_b = '0;
            case (instr.opcode)
              OpLoad2d, OpStore2d: begin
                move_ops_t m;
                m = instr.operands;
                e.ext_addr = base[m.base] + ExtAddrW'(m.offset);
              end
              OpGather: begin
                gather_ops_t g;
                g = instr.operands;
                e.ext_addr = base[g.base] + ExtAddrW'(g.offset);
                e.size_a = size_t'(step.tokens);
              end
              OpWeightLoad: begin
                weight_load_ops_t w;
                w = instr.operands;
                e.ext_addr = base[w.base] + ExtAddrW'(w.offset);
              end
              OpKvLoad: begin
                kv_load_ops_t k;
                k = instr.operands;
                e.ext_addr = base[k.base] + ExtAddrW'(k.offset);
                e.size_a = size_t'(window);
              end
              OpKvAppend: begin
                kv_append_ops_t k;
                k = instr.operands;
                e.ext_addr = base[k.base] + ExtAddrW'(k.offset);
                e.size_a = size_t'(step.tokens);
              end
              OpDraftLoad: begin
                draft_load_ops_t d;
                d = instr.operands;
                e.ext_addr = base[d.base] + ExtAddrW'(d.index_offset);
                e.size_a = resolve(d.k, sizes, window, step.tokens);
                e.size_b = resolve(d.n, sizes, window, step.tokens);
              end
              OpNmsCopy: begin
                nms_copy_ops_t n;
                n = instr.operands;
                e.ext_addr = base[n.base] + ExtAddrW'(n.offset);
              end
              OpMatmul: begin
                matmul_ops_t m;
                m = instr.operands;
                e.size_a = resolve(m.k, sizes, window, step.tokens);
                e.size_b = resolve(m.n, sizes, window, step.tokens);
              end
              OpVector: begin
                vector_ops_t v;
                v = instr.operands;
                e.size_a = resolve(v.length, sizes, window, step.tokens);
              end
              OpRotate: begin
                rotate_ops_t r;
                r = instr.operands;
                e.size_a = resolve(r.length, sizes, window, step.tokens);
              end
              default: ;
            endcase
            commands[opcode_queue(instr.opcode)].push_back(e);
            pc++;
          end
        endcase
      end
    endfunction
  endclass

endpackage
