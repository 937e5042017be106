// Top-level squash, abort, fault and ordering tests of fn_npu, one test per run chosen by +test=NAME
`timescale 1ns / 1ps

module tb_fn_npu_abort;
  import fn_pkg::*;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  // Memory map. Each context and generation of base registers has its own source, store and
  // second-store area, so a write of one generation is told apart from the next by its address.
  localparam addr_t HistBase = 40'h00_0020_0000;
  localparam int unsigned HistSizeLog2 = 10;
  localparam addr_t ProgArea = 40'h00_0010_0000;
  localparam addr_t DataBase = 40'h00_0100_0000;
  localparam addr_t CtxStride = 40'h00_0040_0000;
  localparam addr_t GenStride = 40'h00_0001_0000;
  localparam int unsigned Generations = 32;
  localparam addr_t DstOffset = 40'h8000;
  localparam addr_t SecondOffset = 40'h4000;
  localparam addr_t SecondLoad = 40'h1000;
  localparam addr_t NewDstOffset = 40'h0030_8000;
  localparam int unsigned SourceWords = 64;

  // TB words of each context
  localparam int unsigned TbArea = 'h1000;
  localparam int unsigned TbCtxStride = 'h800;

  localparam longint unsigned DefaultWatchdog = 600_000;

  localparam string TbName = "tb_fn_npu_abort";

  string test_name = "";

  function automatic string run_label();
    return {" in test ", test_name};
  endfunction

  `include "npu_tb_harness.svh"

  // Addresses and data

  function automatic addr_t src_addr(int c, int g);
    return DataBase + c * CtxStride + g * GenStride;
  endfunction

  function automatic addr_t dst_addr(int c, int g);
    return src_addr(c, g) + DstOffset;
  endfunction

  function automatic addr_t second_addr(int c, int g);
    return dst_addr(c, g) + SecondOffset;
  endfunction

  function automatic addr_t new_dst_addr(int c);
    return DataBase + c * CtxStride + NewDstOffset;
  endfunction

  function automatic addr_t prog_addr(int c, int version);
    return ProgArea + c * 'h1_0000 + version * 'h4000;
  endfunction

  function automatic int tb_base(int c);
    return TbArea + c * TbCtxStride;
  endfunction

  // Normal FP32 values, so a copy moves them unchanged whatever the flush rules
  function automatic word_t source_word(addr_t addr);
    word_t word;
    for (int lane = 0; lane < 8; lane++) begin
      word[lane*32+:32] = 32'h3F00_0000 | ((addr[31:5] * 8 + lane) & 32'h007F_FFFF);
    end
    return word;
  endfunction

  function automatic word_t stale_word(addr_t addr);
    word_t word;
    for (int lane = 0; lane < 8; lane++) begin
      word[lane*32+:32] = 32'h4100_0000 | ((addr[31:5] * 8 + lane) & 32'h007F_FFFF);
    end
    return word;
  endfunction

  task automatic fill_memory();
    for (int c = 0; c < 2; c++) begin
      for (int g = 0; g < Generations; g++) begin
        for (int w = 0; w < SourceWords; w++) begin
          u_lpddr.write_word(src_addr(c, g) + w * 32, source_word(src_addr(c, g) + w * 32));
          u_lpddr.write_word(src_addr(c, g) + SecondLoad + w * 32, source_word(
                             src_addr(c, g) + SecondLoad + w * 32));
          u_lpddr.write_word(dst_addr(c, g) + w * 32, stale_word(dst_addr(c, g) + w * 32));
          u_lpddr.write_word(second_addr(c, g) + w * 32, stale_word(second_addr(c, g) + w * 32));
        end
      end
      for (int w = 0; w < SourceWords; w++) begin
        u_lpddr.write_word(new_dst_addr(c) + w * 32, stale_word(new_dst_addr(c) + w * 32));
      end
    end
  endtask

  // Where a data address belongs: context, generation (-1 outside the generation areas) and the
  // source word that a store to it must carry
  function automatic bit classify(addr_t addr, output int c, output int g, output bit is_store,
                                  output addr_t source);
    addr_t offset;
    addr_t in_gen;
    g = -1;
    c = -1;
    is_store = 1'b0;
    source = '0;
    if (addr < DataBase || addr >= DataBase + 2 * CtxStride) return 1'b0;
    c = int'((addr - DataBase) / CtxStride);
    offset = addr - DataBase - c * CtxStride;
    if (offset >= NewDstOffset && offset < NewDstOffset + SourceWords * 32) begin
      is_store = 1'b1;
      source   = src_addr(c, 0) + (offset - NewDstOffset);
      return 1'b1;
    end
    if (offset >= Generations * GenStride) return 1'b0;
    g = int'(offset / GenStride);
    in_gen = offset % GenStride;
    if (in_gen >= DstOffset + SecondOffset) begin
      is_store = 1'b1;
      source   = src_addr(c, g) + (in_gen - DstOffset - SecondOffset);
    end else if (in_gen >= DstOffset) begin
      is_store = 1'b1;
      source   = src_addr(c, g) + (in_gen - DstOffset);
    end
    return 1'b1;
  endfunction

  // Instruction encoding as the interface specification lays it out

  `include "npu_tb_program.svh"

  function automatic instr_t move(opcode_e op, int base, logic [31:0] offset, int tb, int words,
                                  logic [3:0] wait_mask, logic [3:0] signal_mask);
    move_ops_t ops;
    ops.base = 4'(base);
    ops.offset = offset;
    ops.tb_addr = tb_addr_t'(tb);
    ops.row_words = 12'(words);
    ops.rows = 12'd1;
    ops.ext_stride = '0;
    ops.tb_stride = '0;
    return instr(op, wait_mask, signal_mask, ops);
  endfunction

  function automatic instr_t copy(int from, int to, int words, logic [3:0] wait_mask,
                                  logic [3:0] signal_mask);
    vector_ops_t ops;
    ops = '0;
    ops.func = VecCopy;
    ops.src_a = tb_addr_t'(from);
    ops.src_b = '0;
    ops.dest = tb_addr_t'(to);
    ops.length.indirect = 1'b0;
    ops.length.value = size_t'(words);
    ops.imm = '0;
    ops.elem = ElemFp32;
    return instr(OpVector, wait_mask, signal_mask, ops);
  endfunction

  function automatic instr_t handoff();
    return instr(OpHandoff, 4'h0, 4'h0, '0);
  endfunction

  function automatic instr_t simple(opcode_e op);
    return instr(op, 4'h0, 4'h0, '0);
  endfunction

  // LD, COPY, HANDOFF, ST to br[store_base], END, padded with NOPs ahead of END
  function automatic void program_copy(int c, int words, int store_base, int length,
                                       ref instr_t prog[$]);
    int x = tb_base(c);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, x, words, MaskNone, MaskCmp));
    prog.push_back(copy(x, x + 'h100, words, MaskLd, MaskSt));
    prog.push_back(handoff());
    prog.push_back(move(OpStore2d, store_base, 0, x + 'h100, words, MaskCmp, MaskNone));
    while (prog.size() < length - 1) prog.push_back(simple(OpNop));
    prog.push_back(simple(OpEnd));
  endfunction

  // Store, then a load of the same words that waits on the store, then a second store
  function automatic void program_order(int c, int words, ref instr_t prog[$]);
    int x = tb_base(c);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, x, words, MaskNone, MaskCmp));
    prog.push_back(copy(x, x + 'h100, words, MaskLd, MaskSt));
    prog.push_back(move(OpStore2d, 3, 0, x + 'h100, words, MaskCmp, MaskLd));
    prog.push_back(move(OpLoad2d, 3, 0, x + 'h200, words, MaskSt, MaskCmp));
    prog.push_back(copy(x + 'h200, x + 'h300, words, MaskLd, MaskSt));
    prog.push_back(handoff());
    prog.push_back(move(OpStore2d, 3, 32'(SecondOffset), x + 'h300, words, MaskCmp, MaskNone));
    prog.push_back(simple(OpEnd));
  endfunction

  // Two loads in flight at once, each feeding its own copy and store
  function automatic void program_two_loads(int c, int words, ref instr_t prog[$]);
    int x = tb_base(c);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, x, words, MaskNone, MaskCmp));
    prog.push_back(move(OpLoad2d, 2, 32'(SecondLoad), x + 'h400, words, MaskNone, MaskCmp));
    prog.push_back(copy(x, x + 'h100, words, MaskLd, MaskSt));
    prog.push_back(copy(x + 'h400, x + 'h500, words, MaskLd, MaskSt));
    prog.push_back(handoff());
    prog.push_back(move(OpStore2d, 3, 0, x + 'h100, words, MaskCmp, MaskNone));
    prog.push_back(move(OpStore2d, 3, 32'(SecondLoad), x + 'h500, words, MaskCmp, MaskNone));
    prog.push_back(simple(OpEnd));
  endfunction

  // A copy that signals both the store and a second load, which waits in the LD queue behind a
  // load of the stored words. With the store's response held, that load waits on cnt[ST][LD]
  // and the copy's signal stays in cnt[CMP][LD].
  function automatic void program_waiting_signal(int c, int words, ref instr_t prog[$]);
    int x = tb_base(c);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, x, words, MaskNone, MaskCmp));
    prog.push_back(copy(x, x + 'h100, words, MaskLd, MaskSt | MaskLd));
    prog.push_back(move(OpStore2d, 3, 0, x + 'h100, words, MaskCmp, MaskLd));
    prog.push_back(move(OpLoad2d, 3, 0, x + 'h200, words, MaskSt, MaskNone));
    prog.push_back(move(OpLoad2d, 2, 32'(SecondLoad), x + 'h400, words, MaskCmp, MaskNone));
    prog.push_back(handoff());
    prog.push_back(simple(OpEnd));
  endfunction

  // A load that waits on a store that never signals
  function automatic void program_stuck(int c, ref instr_t prog[$]);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, tb_base(c), 16, MaskSt, MaskNone));
    prog.push_back(simple(OpEnd));
  endfunction

  // Port monitors

  typedef struct {
    longint unsigned cycle;
    int port;
    lp_id_t id;
    addr_t addr;
    int beats;
    longint unsigned done;
    resp_e resp;
  } read_record_t;

  typedef struct {
    longint unsigned cycle;
    lp_id_t id;
    addr_t addr;
    int beats;
    longint unsigned done;
    resp_e resp;
  } write_record_t;

  read_record_t read_log[$];
  write_record_t write_log[$];
  int write_order[$];
  lp_w_t w_waiting[$];
  int w_beat = 0;
  int max_gen[2] = '{-1, -1};
  int hist_writes[int];
  int unsigned prompt_len = 2;
  longint unsigned last_hist_aw = 0;
  longint unsigned first_hist_aw = 0;
  bit restale_second_load = 1'b0;
  bit trace = 1'b0;

  function automatic bit overlaps(addr_t lo_a, int beats_a, addr_t lo_b, int beats_b);
    return lo_a < lo_b + beats_b * 32 && lo_b < lo_a + beats_a * 32;
  endfunction

  function automatic int outstanding_writes(int c);
    int count = 0;
    foreach (write_log[i]) begin
      if (write_log[i].done == 0 && write_log[i].id.client == ClientData && write_log[i].id.ctx == c)
        count++;
    end
    return count;
  endfunction

  function automatic void on_read_issue(int port, lp_ax_t ar);
    read_record_t record;
    int c;
    int g;
    bit is_store;
    addr_t source;
    record.cycle = cycle;
    record.port = port;
    record.id = ar.id;
    record.addr = ar.addr;
    record.beats = int'(ar.len) + 1;
    record.done = 0;
    record.resp = RespOkay;
    read_log.push_back(record);
    if (trace)
      $display("%0d: AR port %0d id %0h addr %010h len %0d", cycle, port, ar.id, ar.addr, ar.len);
    if (ar.id.client != ClientData) return;
    if (!classify(ar.addr, c, g, is_store, source)) begin
      fail($sformatf("data read at 0x%010h outside the test areas", ar.addr));
      return;
    end
    if (c != int'(ar.id.ctx))
      fail($sformatf("context %0d reads 0x%010h of context %0d", ar.id.ctx, ar.addr, c));

    // A load that waits on a store reads only after the store's responses
    foreach (write_log[i]) begin
      if (write_log[i].done == 0 && write_log[i].id.client == ClientData && overlaps(
              write_log[i].addr, write_log[i].beats, ar.addr, record.beats
          )) begin
        fail(
            $sformatf(
            "read of 0x%010h while the write at 0x%010h has no response", ar.addr, write_log[i].addr
            ));
      end
    end

    // A newer generation of base registers starts only after the older one's writes
    if (g < 0) return;
    if (g < max_gen[c]) begin
      fail($sformatf(
           "context %0d reads generation %0d at 0x%010h after generation %0d started",
           c,
           g,
           ar.addr,
           max_gen[c]
           ));
    end else if (g > max_gen[c]) begin
      foreach (write_log[i]) begin
        int write_ctx;
        int write_gen;
        bit write_is_store;
        addr_t write_source;
        if (write_log[i].done == 0 && write_log[i].id.client == ClientData && classify(
                write_log[i].addr, write_ctx, write_gen, write_is_store, write_source
            ) && write_ctx == c && write_gen >= 0 && write_gen < g) begin
          fail($sformatf(
               "context %0d starts generation %0d with the write at 0x%010h unanswered",
               c,
               g,
               write_log[i].addr
               ));
        end
      end
      max_gen[c] = g;
    end
  endfunction

  function automatic void on_read_beat(int port, lp_r_t r);
    foreach (read_log[i]) begin
      if (read_log[i].done == 0 && read_log[i].port == port && read_log[i].id == r.id) begin
        if (r.resp != RespOkay) read_log[i].resp = r.resp;
        if (r.last) read_log[i].done = cycle;
        if (r.last && trace)
          $display(
              "%0d: R last port %0d id %0h addr %010h %s",
              cycle,
              port,
              r.id,
              read_log[i].addr,
              read_log[i].resp.name()
          );
        return;
      end
    end
    fail($sformatf("read beat with ID 0x%0h on port %0d and no burst", r.id, port));
  endfunction

  function automatic void on_write_issue(lp_ax_t aw);
    write_record_t record;
    int c;
    int g;
    bit is_store;
    addr_t source;
    record.cycle = cycle;
    record.id = aw.id;
    record.addr = aw.addr;
    record.beats = int'(aw.len) + 1;
    record.done = 0;
    record.resp = RespOkay;
    write_log.push_back(record);
    write_order.push_back(write_log.size() - 1);
    if (trace) $display("%0d: AW id %0h addr %010h len %0d", cycle, aw.id, aw.addr, aw.len);
    if (aw.id.client == ClientHistory) begin
      if (outstanding_writes(0) != 0) begin
        fail("token-history write while a target store has no response");
      end
      if (first_hist_aw == 0) first_hist_aw = cycle;
      last_hist_aw = cycle;
      if (restale_second_load) begin
        for (int w = 0; w < SourceWords; w++) begin
          u_lpddr.write_word(dst_addr(0, 0) + w * 32, stale_word(dst_addr(0, 0) + w * 32));
        end
      end
      return;
    end
    if (!classify(aw.addr, c, g, is_store, source) || !is_store) begin
      fail($sformatf("data write at 0x%010h outside the store areas", aw.addr));
      return;
    end
    if (c != int'(aw.id.ctx))
      fail($sformatf("context %0d writes 0x%010h of context %0d", aw.id.ctx, aw.addr, c));
    if (g >= 0 && g < max_gen[c]) begin
      fail($sformatf(
           "context %0d writes generation %0d at 0x%010h after generation %0d started",
           c,
           g,
           aw.addr,
           max_gen[c]
           ));
    end
  endfunction

  function automatic void on_write_beat(lp_w_t w);
    write_record_t record;
    addr_t beat_addr;
    int c;
    int g;
    bit is_store;
    addr_t source;
    record = write_log[write_order[0]];
    beat_addr = record.addr + w_beat * 32;
    if (record.id.client == ClientHistory) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (w.strb[lane*4+:4] != 4'h0) begin
          int index = int'((beat_addr + lane * 4 - HistBase) >> 2);
          if (w.strb[lane*4+:4] != 4'hF) fail("partial history entry write");
          if (index < int'(prompt_len)) fail($sformatf("prompt entry %0d overwritten", index));
          if (w.data[lane*32+:32] !== 32'h0) begin
            fail($sformatf(
                 "history entry %0d written as %0d, expected token 0", index, w.data[lane*32+:32]));
          end
          if (hist_writes.exists(index)) hist_writes[index]++;
          else hist_writes[index] = 1;
        end
      end
    end else if (classify(beat_addr, c, g, is_store, source) && is_store) begin
      if (w.strb !== '1) fail($sformatf("store beat at 0x%010h with strobe %h", beat_addr, w.strb));
      if (w.data !== source_word(source)) begin
        fail($sformatf(
             "store beat at 0x%010h carries %h, expected the words of 0x%010h",
             beat_addr,
             w.data,
             source
             ));
      end
    end
    w_beat++;
    if (w_beat == record.beats) begin
      w_beat = 0;
      void'(write_order.pop_front());
    end
  endfunction

  function automatic void on_write_response(lp_b_t b);
    foreach (write_log[i]) begin
      if (write_log[i].done == 0 && write_log[i].id == b.id) begin
        write_log[i].done = cycle;
        write_log[i].resp = b.resp;
        if (trace)
          $display("%0d: B id %0h addr %010h %s", cycle, b.id, write_log[i].addr, b.resp.name());
        return;
      end
    end
    fail($sformatf("write response with ID 0x%0h and no burst", b.id));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (lpr_req[p].ar_valid && lpr_rsp[p].ar_ready) on_read_issue(p, lpr_req[p].ar);
        if (lpr_rsp[p].r_valid && lpr_req[p].r_ready) on_read_beat(p, lpr_rsp[p].r);
      end
      if (lpw_req.aw_valid && lpw_rsp.aw_ready) on_write_issue(lpw_req.aw);
      // Write data may lead its address, so beats wait here for their AW
      if (lpw_req.w_valid && lpw_rsp.w_ready) w_waiting.push_back(lpw_req.w);
      while (write_order.size() != 0 && w_waiting.size() != 0) on_write_beat(w_waiting.pop_front());
      if (lpw_rsp.b_valid && lpw_req.b_ready) on_write_response(lpw_rsp.b);
    end
  end

  // Queries on the logs

  function automatic longint first_read(addr_t lo, addr_t hi, longint unsigned since,
                                        int client = ClientData);
    foreach (read_log[i]) begin
      if (read_log[i].cycle >= since && read_log[i].id.client == client && read_log[i].addr < hi &&
          read_log[i].addr + read_log[i].beats * 32 > lo) begin
        return longint'(i);
      end
    end
    return -1;
  endfunction

  function automatic longint first_write(addr_t lo, addr_t hi, longint unsigned since);
    foreach (write_log[i]) begin
      if (write_log[i].cycle >= since && write_log[i].addr < hi && write_log[i].addr + write_log[i].beats * 32 > lo)
          begin
        return longint'(i);
      end
    end
    return -1;
  endfunction

  function automatic int data_reads_open(int c);
    int count = 0;
    foreach (read_log[i]) begin
      if (read_log[i].done == 0 && read_log[i].id.client == ClientData && read_log[i].id.ctx == c)
        count++;
    end
    return count;
  endfunction

  task automatic wait_read(addr_t lo, addr_t hi, longint unsigned since, int timeout, string what,
                           output longint index, input int client = ClientData);
    longint unsigned start = cycle;
    index = first_read(lo, hi, since, client);
    while (index < 0 && cycle - start < timeout) begin
      @(posedge clk);
      index = first_read(lo, hi, since, client);
    end
    if (index < 0) fail($sformatf("no read of [0x%010h, 0x%010h) for %s", lo, hi, what));
  endtask

  task automatic wait_write(addr_t lo, addr_t hi, longint unsigned since, int timeout, string what,
                            output longint index);
    longint unsigned start = cycle;
    index = first_write(lo, hi, since);
    while (index < 0 && cycle - start < timeout) begin
      @(posedge clk);
      index = first_write(lo, hi, since);
    end
    if (index < 0) fail($sformatf("no write of [0x%010h, 0x%010h) for %s", lo, hi, what));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_cycle(longint unsigned target);
    while (cycle < target) @(posedge clk);
  endtask

  // Register helpers

  int expected_epoch[2] = '{0, 0};

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    host.write_ok(addr, data);
  endtask

  function automatic logic [31:0] lo32(addr_t addr);
    return addr[31:0];
  endfunction

  function automatic logic [31:0] hi32(addr_t addr);
    return {24'h0, addr[39:32]};
  endfunction

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    host.read_value(addr, data);
  endtask

  // Register write with the cycle in which the address and data were taken
  task automatic timed_write(logic [11:0] addr, logic [31:0] data, output longint unsigned taken);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int waited = 0;
    host.lock();
    lite.req.aw.addr  <= addr;
    lite.req.aw.prot  <= '0;
    lite.req.aw_valid <= 1'b1;
    lite.req.w.data   <= data;
    lite.req.w.strb   <= 4'hF;
    lite.req.w_valid  <= 1'b1;
    while (!(aw_done && w_done) && waited < 1000) begin
      @(posedge clk);
      waited++;
      if (lite.req.aw_valid && lite.rsp.aw_ready) begin
        aw_done = 1'b1;
        lite.req.aw_valid <= 1'b0;
      end
      if (lite.req.w_valid && lite.rsp.w_ready) begin
        w_done = 1'b1;
        lite.req.w_valid <= 1'b0;
      end
    end
    taken = cycle;

    // B ready goes up only once the write is taken. The host model drops it in the time step
    // this task can start in, and Verilator may keep the first of two nonblocking writes to one
    // bit in one time step.
    lite.req.b_ready <= 1'b1;
    while (!lite.rsp.b_valid && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 1000) fail($sformatf("timed write to 0x%03h not answered", addr));
    else if (lite.rsp.b_resp != RespOkay) fail($sformatf("timed write to 0x%03h refused", addr));
    lite.req.b_ready <= 1'b0;
    @(posedge clk);
    host.unlock();
  endtask

  task automatic abort_ctx(int c, output longint unsigned taken);
    timed_write(RegCtxAbort, 32'h1 << c, taken);
    expected_epoch[c] = (expected_epoch[c] + 1) % 256;
  endtask

  task automatic ctx_status(int c, output int state, output int epoch, output logic [31:0] raw);
    reg_read(CtxBank[c] + CtxStatus, raw);
    state = int'(raw[2:0]);
    epoch = int'(raw[15:8]);
  endtask

  // Waits until the context has its expected epoch and has left the abort
  task automatic wait_abort_done(int c, int timeout, string what);
    int state;
    int epoch;
    logic [31:0] raw;
    longint unsigned start = cycle;
    do begin
      ctx_status(c, state, epoch, raw);
      if (epoch == expected_epoch[c] && state != StateSquashing && state != StateFaulted) return;
    end while (cycle - start < timeout);
    fail($sformatf(
         "%s: context %0d at state %0d epoch %0d, expected epoch %0d out of the abort",
         what,
         c,
         state,
         epoch,
         expected_epoch[c]
         ));
  endtask

  task automatic check_fault_info(int c, int cause, int epoch, string what);
    host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h8000_0000 | (epoch << 8) | cause, 32'h8000_FF0F,
                     RespOkay, $sformatf("%s: FAULT_INFO %0d", what, c));
  endtask

  task automatic check_no_fault(int c, string what);
    host.read_expect(CtxBank[c] + CtxFaultInfo, 32'h0, 32'h8000_0000, RespOkay, $sformatf(
                     "%s: FAULT_INFO %0d valid", what, c));
  endtask

  task automatic wait_fault(int c, int timeout, string what, output logic [31:0] info);
    longint unsigned start = cycle;
    do begin
      reg_read(CtxBank[c] + CtxFaultInfo, info);
      if (info[31]) return;
      wait_cycles(8);
    end while (cycle - start < timeout);
    fail($sformatf("%s: no fault recorded for context %0d", what, c));
  endtask

  task automatic check_last_restart(string what);
    logic [31:0] value;
    reg_read(RegLastRestart, value);
    $display("%s: LAST_RESTART %0d cycles", what, value);
    if (value == 0 || value > RestartBudget) begin
      fail($sformatf("%s: LAST_RESTART %0d, expected 1 to %0d", what, value, RestartBudget));
    end
  endtask

  task automatic clear_irq();
    reg_write(RegIrqStatus, 32'hFF);
  endtask

  task automatic set_bases(int c, int g, bit arm);
    reg_write(CtxBank[c] + CtxBase2Lo, lo32(src_addr(c, g)));
    reg_write(CtxBank[c] + CtxBase2Lo + 4, hi32(src_addr(c, g)));
    reg_write(CtxBank[c] + CtxBase2Lo + 8, lo32(dst_addr(c, g)));
    reg_write(CtxBank[c] + CtxBase2Lo + 12, hi32(dst_addr(c, g)));
    if (arm) reg_write(CtxBank[c] + CtxArm, 32'h1);
  endtask

  task automatic load_program(int c, int version, instr_t prog[$], int budget);
    bit met;
    logic [31:0] arm;
    write_program(prog_addr(c, version), prog);
    reg_write(CtxBank[c] + CtxProgBaseLo, lo32(prog_addr(c, version)));
    reg_write(CtxBank[c] + CtxProgBaseHi, hi32(prog_addr(c, version)));
    reg_write(CtxBank[c] + CtxProgLen, prog.size());
    set_bases(c, 0, 1'b0);
    reg_write(CtxBank[c] + CtxBase2Lo + 16, lo32(new_dst_addr(c)));
    reg_write(CtxBank[c] + CtxBase2Lo + 20, hi32(new_dst_addr(c)));
    reg_write(CtxBank[c] + CtxRetryBudget, budget);
    reg_write(CtxBank[c] + CtxArm, 32'h1);
    host.poll(CtxBank[c] + CtxArm, 32'h1, 32'h0, 20000, met);
    if (!met) fail($sformatf("program load of context %0d still pending", c));
    reg_read(CtxBank[c] + CtxArm, arm);
    if (!arm[2]) fail($sformatf("context %0d active bank not valid after its load", c));
  endtask

  task automatic configure(int mode, int depth, int prompt, int max_tokens,
                           int unsigned size_log2 = HistSizeLog2);
    prompt_len = prompt;
    u_monitor.set_history(HistBase, size_log2, prompt);
    u_monitor.new_run();
    for (int i = 0; i < prompt; i++) u_lpddr.write_byte(HistBase + i * 4, 8'(100 + i));
    reg_write(RegHistBaseLo, lo32(HistBase));
    reg_write(RegHistBaseHi, hi32(HistBase));
    reg_write(RegHistSizeLog2, size_log2);
    reg_write(RegPromptLen, prompt);
    reg_write(RegMaxTokens, max_tokens);
    reg_write(RegRunCfg, mode | (depth << 4));
    reg_write(RegIrqEnable, 32'hFF);
  endtask

  task automatic start_run();
    hist_writes.delete();
    reg_write(RegRunCtrl, 32'h1);
  endtask

  task automatic wait_generated(int count, int timeout, string what);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      reg_read(RegGenerated, value);
      if (value >= count) return;
      wait_cycles(32);
    end while (cycle - start < timeout);
    fail($sformatf("%s: GENERATED %0d, waited for %0d", what, value, count));
  endtask

  // Waits for the run to end and checks the committed token stream
  task automatic finish_run(int expected_generated, int timeout, string what);
    logic [31:0] status;
    logic [31:0] generated;
    longint unsigned start = cycle;
    do begin
      reg_read(RegStatus, status);
      if (status[1] && !status[0]) break;
      wait_cycles(32);
    end while (cycle - start < timeout);
    if (!(status[1] && !status[0])) begin
      fail($sformatf("%s: run not done, STATUS 0x%08h", what, status));
      return;
    end
    reg_read(RegGenerated, generated);
    if (expected_generated >= 0 && generated != expected_generated) begin
      fail($sformatf("%s: GENERATED %0d, expected %0d", what, generated, expected_generated));
    end
    if (generated == 0) fail($sformatf("%s: no token generated", what));
    host.read_expect(RegCommitted, prompt_len + generated - 1, '1, RespOkay, {what, ": COMMITTED"});
    for (int i = int'(prompt_len); i < int'(prompt_len + generated); i++) begin
      if (!hist_writes.exists(i)) fail($sformatf("%s: history entry %0d never written", what, i));
      else if (hist_writes[i] != 1) begin
        fail($sformatf("%s: history entry %0d written %0d times", what, i, hist_writes[i]));
      end
    end
    foreach (hist_writes[i]) begin
      if (i >= int'(prompt_len + generated)) begin
        fail($sformatf("%s: history entry %0d written past the %0d tokens", what, i, generated));
      end
      if (u_lpddr.read_word(HistBase + i * 4) [(i%8)*32+:32] !== 32'h0) begin
        fail($sformatf("%s: history entry %0d does not hold token 0", what, i));
      end
    end
  endtask

  task automatic stop_and_finish(int timeout, string what);
    reg_write(RegRunCtrl, 32'h2);
    finish_run(-1, timeout, what);
  endtask

  task automatic check_copy(addr_t dst, addr_t src, int words, string what);
    int differ = 0;
    for (int w = 0; w < words; w++) begin
      if (u_lpddr.read_word(dst + w * 32) !== source_word(src + w * 32)) differ++;
    end
    if (differ != 0) begin
      fail($sformatf(
           "%s: %0d words at 0x%010h differ from the source at 0x%010h", what, differ, dst, src));
    end
  endtask

  task automatic check_irq_bits(logic [31:0] expected, logic [31:0] mask, string what);
    host.read_expect(RegIrqStatus, expected, mask, RespOkay, {what, ": IRQ_STATUS"});
  endtask

  task automatic wait_both_busy(int timeout, string what);
    longint unsigned start = cycle;
    while (!(data_reads_open(
        0
    ) != 0 && data_reads_open(
        1
    ) != 0) && cycle - start < timeout) begin
      @(posedge clk);
    end
    if (cycle - start >= timeout)
      fail($sformatf("%s: the contexts never had reads open together", what));
  endtask

  // Restart delay seen at the ports: from the later of the abort and the last response of an
  // older write of the context to the context's first read from the restarted generation
  task automatic port_restart(int c, int g, longint unsigned abort_at, string what);
    longint index;
    longint unsigned from = abort_at;
    wait_read(src_addr(c, g), src_addr(c, g) + GenStride, abort_at, 5000, what, index);
    if (index < 0) return;
    foreach (write_log[i]) begin
      if (write_log[i].id.client == ClientData && write_log[i].id.ctx == c && write_log[i].cycle < read_log[index].cycle &&
          write_log[i].done > from && write_log[i].done < read_log[index].cycle) begin
        from = write_log[i].done;
      end
    end
    $display(
        "%s: first read of the restarted step %0d cycles after the abort or its last write response",
        what, read_log[index].cycle - from);
  endtask

  // Tests

  // Host abort of one context while both move data
  task automatic test_abort_host(int victim);
    instr_t prog[$];
    longint unsigned taken;
    longint index;
    int other = 1 - victim;
    string what = $sformatf("abort_host_%s", victim == 0 ? "target" : "draft");
    configure(ModeSeq, 2, 20, 7);
    for (int c = 0; c < 2; c++) begin
      program_copy(c, SourceWords, 3, 5, prog);
      load_program(c, 0, prog, 4);
    end
    start_run();
    wait_both_busy(20000, what);
    set_bases(victim, 1, 1'b1);
    abort_ctx(victim, taken);
    wait_abort_done(victim, 5000, what);
    check_fault_info(victim, CauseHostAbort, 0, what);
    host.read_expect(CtxBank[victim] + CtxStatus, expected_epoch[victim] << 8, 32'h0000_FF00,
                     RespOkay, {what, ": CTX_STATUS epoch"});
    check_irq_bits(32'h1 << (IrqFault0 + victim), 32'h1E, what);
    port_restart(victim, 1, taken, what);
    check_last_restart(what);
    clear_irq();
    finish_run(7, 200000, what);
    check_no_fault(other, what);
    host.read_expect(CtxBank[other] + CtxStatus, 32'h0, 32'h0000_FF00, RespOkay, {
                     what, ": other context's epoch"});
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(other, 0), src_addr(other, 0), SourceWords, {what, ": other context"});
    check_copy(dst_addr(victim, 1), src_addr(victim, 1), SourceWords, {what, ": restarted context"
               });
  endtask

  // Read error on one context while the other runs
  task automatic test_axi_error(int victim, resp_e resp, int budget);
    instr_t prog[$];
    logic [31:0] info;
    longint index;
    int other = 1 - victim;
    int cause = (resp == RespSlverr) ? CauseSlverr : CauseDecerr;
    string what = $sformatf(
        "axi_%s_%s_budget%0d",
        resp == RespSlverr ? "slverr" : "decerr",
        victim == 0 ? "target" : "draft",
        budget
    );
    bit moving;
    longint unsigned error_at;
    configure(ModeSeq, 2, 20, 7);
    for (int c = 0; c < 2; c++) begin
      program_copy(c, SourceWords, 3, 5, prog);
      load_program(c, 0, prog, c == victim ? budget : 4);
    end
    start_run();
    wait_both_busy(20000, what);
    u_lpddr.add_error_range(src_addr(victim, 0), src_addr(victim, 0) + SourceWords * 32, resp, 1'b1,
                            1'b0, 1);
    wait_fault(victim, 20000, what, info);
    index = -1;
    foreach (read_log[i]) if (read_log[i].resp == resp && index < 0) index = i;
    if (index < 0) begin
      fail({what, ": no error response seen"});
      return;
    end
    moving   = data_reads_open(other) != 0 || outstanding_writes(other) != 0;
    error_at = read_log[index].cycle;
    expected_epoch[victim]++;
    check_fault_info(victim, cause, 0, what);
    if (index >= 0) begin
      host.read_expect(CtxBank[victim] + CtxFaultAddrLo, lo32(read_log[index].addr), '1, RespOkay, {
                       what, ": FAULT_ADDR_LO"});
      host.read_expect(CtxBank[victim] + CtxFaultAddrHi, hi32(read_log[index].addr), 32'hFF,
                       RespOkay, {what, ": FAULT_ADDR_HI"});
    end
    if (budget == 0) begin
      bit met;
      host.poll(CtxBank[victim] + CtxStatus, 32'h7, StateParked, 5000, met);
      if (!met) fail({what, ": context not parked with a retry budget of 0"});
      check_irq_bits((32'h1 << (IrqFault0 + victim)) | (32'h1 << (IrqParked0 + victim)), 32'h1E,
                     what);
      host.read_expect(RegStatus, StateParked << (4 + 4 * victim), 32'h7 << (4 + 4 * victim),
                       RespOkay, {what, ": STATUS parked"});
      clear_irq();
      index = read_log.size();
      finish_run(7, 200000, what);
      foreach (read_log[i]) begin
        if (i >= index && read_log[i].id.client == ClientData && read_log[i].id.ctx == victim) begin
          fail($sformatf("%s: parked context reads 0x%010h", what, read_log[i].addr));
          break;
        end
      end
    end else begin
      wait_abort_done(victim, 5000, what);
      check_irq_bits(32'h1 << (IrqFault0 + victim), 32'h1E, what);
      wait_read(src_addr(victim, 0), src_addr(victim, 1), read_log[index].done + 1, 20000, {
                what, " relaunch"}, index);
      clear_irq();
      finish_run(7, 200000, what);
      check_irq_bits(32'h0, 32'h1E, {what, " at done"});
      check_copy(dst_addr(victim, 0), src_addr(victim, 0), SourceWords, {what, ": faulted context"
                 });
    end
    check_no_fault(other, what);
    host.read_expect(CtxBank[other] + CtxStatus, 32'h0, 32'h0000_FF00, RespOkay, {
                     what, ": other context's epoch"});
    check_copy(dst_addr(other, 0), src_addr(other, 0), SourceWords, {what, ": other context"});
    index = first_read(src_addr(other, 0), src_addr(other, 1), error_at);
    if (!moving && (index < 0 || read_log[index].cycle > error_at + 1000)) begin
      fail({what, ": the other context was not moving data around the error"});
    end
  endtask

  // S2 and SQ-05: a load that waits on a store reads the stored data, and END waits for the
  // store's write response
  task automatic test_sq05(bit store_error);
    instr_t prog[$];
    logic [31:0] info;
    longint index;
    string what = store_error ? "sq05_store_slverr" : "sq05_store_load";
    u_lpddr.write_at_b = 1'b1;
    u_lpddr.write_latency = 300;
    restale_second_load = 1'b1;
    configure(ModeTarget, 1, 2, 3);
    program_order(0, 16, prog);
    load_program(0, 0, prog, 1);
    if (store_error) begin
      u_lpddr.add_error_range(second_addr(0, 0), second_addr(0, 0) + 16 * 32, RespSlverr, 1'b0,
                              1'b1, 1);
    end
    start_run();
    if (store_error) begin
      longint failed;
      longint retried;
      wait_fault(0, 20000, what, info);
      expected_epoch[0]++;
      check_fault_info(0, CauseSlverr, 0, what);
      failed = -1;
      foreach (write_log[i]) if (write_log[i].resp == RespSlverr && failed < 0) failed = i;
      if (failed < 0) begin
        fail({what, ": no error response seen"});
      end else begin
        host.read_expect(CtxBank[0] + CtxFaultAddrLo, lo32(write_log[failed].addr), '1, RespOkay, {
                         what, ": FAULT_ADDR_LO"});
        wait_abort_done(0, 5000, what);
        wait_write(second_addr(0, 0), second_addr(0, 0) + 16 * 32, write_log[failed].done + 1,
                   20000, {what, " relaunch"}, retried);
        while (retried >= 0 && write_log[retried].done == 0) @(posedge clk);
        if (first_hist_aw != 0 && retried >= 0 && first_hist_aw < write_log[retried].done) begin
          fail($sformatf(
               "%s: history written at %0d before the rerun's store answered at %0d",
               what,
               first_hist_aw,
               write_log[retried].done
               ));
        end
      end
      finish_run(3, 200000, what);
    end else begin
      finish_run(3, 200000, what);
      check_no_fault(0, what);
    end
    check_copy(second_addr(0, 0), src_addr(0, 0), 16, what);
  endtask

  // S5 and SQ-04: a program load into the idle bank across an abort of its context
  task automatic test_sq04(bit load_error);
    instr_t prog[$];
    instr_t next[$];
    longint unsigned taken;
    longint unsigned released;
    longint unsigned switched;
    longint index;
    logic [31:0] value;
    logic [31:0] status_before;
    logic [31:0] info;
    bit met;
    int state;
    int epoch;
    addr_t held_lo = prog_addr(1, 1) + 512;
    addr_t held_hi = prog_addr(1, 1) + 1024;
    string what = load_error ? "sq04_prog_load_error" : "sq04_prog_load";
    configure(ModeSeq, 2, 24, 7);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 4);
    program_copy(1, 16, 3, 5, prog);
    load_program(1, 0, prog, 4);
    program_copy(1, 16, 4, 40, next);
    write_program(prog_addr(1, 1), next);
    if (load_error) u_lpddr.add_error_range(prog_addr(1, 1), held_hi, RespSlverr, 1'b1, 1'b0, 1);
    else u_lpddr.add_hold_range(held_lo, held_hi, 1'b1, 1'b0);
    start_run();
    wait_read(src_addr(1, 0), src_addr(1, 1), 0, 20000, {what, " draft running"}, index);
    clear_irq();
    ctx_status(1, state, epoch, status_before);

    // New program armed while the draft runs
    reg_write(CtxBank[1] + CtxProgBaseLo, lo32(prog_addr(1, 1)));
    reg_write(CtxBank[1] + CtxProgBaseHi, hi32(prog_addr(1, 1)));
    reg_write(CtxBank[1] + CtxProgLen, next.size());
    reg_write(CtxBank[1] + CtxArm, 32'h1);

    // A failed load is recorded against the program base and leaves the running step alone
    if (load_error) begin
      wait_fault(1, 5000, what, info);
      check_fault_info(1, CauseSlverr, 0, what);
      index = -1;
      foreach (read_log[i]) if (read_log[i].resp == RespSlverr) index = i;
      if (index < 0) begin
        fail({what, ": no error response on the program fetch"});
        return;
      end
      released = read_log[index].done;
      host.read_expect(CtxBank[1] + CtxFaultAddrLo, lo32(prog_addr(1, 1)), '1, RespOkay, {
                       what, ": FAULT_ADDR_LO"});
      host.poll(CtxBank[1] + CtxArm, 32'h1, 32'h0, 20000, met);
      if (!met) fail({what, ": arm still pending after the failed load"});
      host.read_expect(CtxBank[1] + CtxStatus, status_before, 32'h0003_0000, RespOkay, {
                       what, ": active bank after the failed load"});
      check_irq_bits(32'h0, 32'h1 << (IrqArmTaken0 + 1), {what, ": arm-taken interrupt"});
      finish_run(7, 300000, what);
      host.read_expect(CtxBank[1] + CtxStatus, status_before, 32'h0003_0000, RespOkay, {
                       what, ": active bank at done"});
      if (first_write(new_dst_addr(1), new_dst_addr(1) + 32 * 16, 0) >= 0) begin
        fail({what, ": the draft ran the program whose load failed"});
      end
      if (first_write(dst_addr(1, 0), dst_addr(1, 1), released) < 0) begin
        fail({what, ": the draft stored nothing after the failed load"});
      end
      return;
    end

    wait_read(held_lo, held_hi, 0, 20000, {what, " held fetch burst"}, index, ClientProgram);
    host.read_expect(CtxBank[1] + CtxArm, 32'h3, 32'h3, RespOkay, {what, ": pending and loading"});
    abort_ctx(1, taken);
    wait_abort_done(1, 5000, what);
    check_fault_info(1, CauseHostAbort, 0, what);

    // The relaunch runs from the old bank while the load is held
    wait_write(dst_addr(1, 0), dst_addr(1, 1), taken, 40000, {what, " relaunch from the old bank"},
               index);
    host.read_expect(CtxBank[1] + CtxArm, 32'h3, 32'h3, RespOkay, {
                     what, ": still pending and loading while held"});
    host.read_expect(CtxBank[1] + CtxStatus, status_before, 32'h0003_0000, RespOkay, {
                     what, ": active bank while held"});
    released = cycle;
    u_lpddr.release_hold_range(held_lo, held_hi);

    host.poll(CtxBank[1] + CtxArm, 32'h1, 32'h0, 40000, met);
    switched = cycle;
    if (!met) fail({what, ": arm never taken after the load completed"});
    reg_read(CtxBank[1] + CtxStatus, value);
    if (!value[17] || value[16] == status_before[16]) begin
      fail($sformatf(
           "%s: CTX_STATUS 0x%08h after the load, before 0x%08h (bank not switched)",
           what,
           value,
           status_before
           ));
    end
    check_irq_bits(32'h1 << (IrqArmTaken0 + 1), 32'h1 << (IrqArmTaken0 + 1), what);
    finish_run(7, 300000, what);
    if (first_write(
            new_dst_addr(1), new_dst_addr(1) + 32 * 16, 0
        ) >= 0 && write_log[first_write(
            new_dst_addr(1), new_dst_addr(1)+32*16, 0
        )].cycle < released) begin
      fail({what, ": new program ran before its load completed"});
    end
    if (first_write(dst_addr(1, 0), dst_addr(1, 1), switched) >= 0) begin
      fail({what, ": old program stored after the bank switch"});
    end
    if (first_write(new_dst_addr(1), new_dst_addr(1) + 32 * 16, released) < 0) begin
      fail({what, ": the new program never ran"});
    end
    check_copy(new_dst_addr(1), src_addr(1, 0), 16, what);
  endtask

  // SQ-01: the epoch wraps back to the value of a read that is still held
  task automatic test_sq01();
    instr_t prog[$];
    longint unsigned taken;
    longint unsigned released;
    longint index;
    logic [31:0] value;
    int state;
    int epoch;
    string what = "sq01_epoch_alias";
    watchdog_limit = 2_000_000;
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    wait_write(dst_addr(0, 0), dst_addr(0, 1), cycle, 20000, what, index);
    taken = cycle;
    u_lpddr.add_hold_range(src_addr(0, 0), src_addr(0, 1), 1'b1, 1'b0);
    wait_read(src_addr(0, 0), src_addr(0, 1), taken, 20000, what, index);
    set_bases(0, 1, 1'b1);
    for (int n = 1; n < 256; n++) begin
      abort_ctx(0, taken);
      wait_abort_done(0, 5000, $sformatf("%s abort %0d", what, n));
      if (n % 3 == 0) wait_cycles($urandom_range(150));
    end
    check_fault_info(0, CauseHostAbort, 254, what);

    // The abort that brings the epoch back to the held read's value. The held data is released
    // while the restarted load is held too, so a store in between can only come from the old data.
    u_lpddr.add_hold_range(src_addr(0, 1), src_addr(0, 2), 1'b1, 1'b0);
    abort_ctx(0, taken);
    wait_cycles(300);
    released = cycle;
    u_lpddr.release_hold_range(src_addr(0, 0), src_addr(0, 1));
    index = -1;
    while (index < 0 && cycle - released < 3000) begin
      wait_cycles(1);
      index = first_read(src_addr(0, 1), src_addr(0, 2), taken);
    end
    wait_cycles(200);
    if (first_write(dst_addr(0, 1), dst_addr(0, 2), released) >= 0) begin
      fail({what, ": a store ran while the restarted load was still held"});
    end
    u_lpddr.release_hold_range(src_addr(0, 1), src_addr(0, 2));
    wait_abort_done(0, 20000, what);
    check_fault_info(0, CauseHostAbort, 255, what);
    ctx_status(0, state, epoch, value);
    // Host aborts use no retry, so the context relaunches after every one of them
    if (state == StateParked) fail({what, ": context parked after 256 host aborts"});
    if (index < 0) fail({what, ": no restarted load after the wrapping abort"});
    wait_write(dst_addr(0, 1), dst_addr(0, 2), released, 20000, {what, " restarted store"}, index);
    stop_and_finish(100000, what);
    check_fault_info(0, CauseHostAbort, 255, what);
    host.read_expect(CtxBank[0] + CtxStatus, 32'h0, 32'h0000_FF00, RespOkay, {
                     what, ": epoch after 256 aborts"});
  endtask

  // SQ-02 and SQ-08: the restart waits for the write response of the aborted step's store
  task automatic test_write_drain(bit order);
    instr_t prog[$];
    longint unsigned taken;
    longint unsigned released;
    longint held;
    longint index;
    int state;
    int epoch;
    logic [31:0] raw;
    string what = order ? "sq08_store_outstanding" : "sq02_write_drain";
    u_lpddr.write_at_b = 1'b1;
    configure(ModeTarget, 1, 2, 4);
    if (order) program_order(0, 16, prog);
    else program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 4);
    start_run();
    wait_generated(1, 20000, what);
    wait_read(src_addr(0, 0), src_addr(0, 1), cycle, 20000, what, index);
    u_lpddr.add_hold_range(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32, 1'b0, 1'b1);
    wait_write(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32, read_log[index].cycle, 20000, what, held);
    wait_cycles(60);
    set_bases(0, 1, 1'b1);
    abort_ctx(0, taken);

    // Held for 200 cycles after the abort
    while (cycle - taken < 200) begin
      ctx_status(0, state, epoch, raw);
      if (state != StateSquashing && state != StateFaulted) begin
        fail($sformatf("%s: context state %0d while its store has no response", what, state));
        break;
      end
      wait_cycles(16);
    end
    if (first_read(src_addr(0, 1), src_addr(0, 2), taken) >= 0) begin
      fail({what, ": restarted step read before the aborted store's response"});
    end
    released = cycle;
    u_lpddr.release_hold_range(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32);
    wait_abort_done(0, 5000, what);
    check_fault_info(0, CauseHostAbort, 0, what);
    wait_read(src_addr(0, 1), src_addr(0, 2), taken, 5000, {what, " restart"}, index);
    if (index >= 0 && held >= 0) begin
      if (write_log[held].done == 0 || read_log[index].cycle <= write_log[held].done) begin
        fail($sformatf(
             "%s: restarted read at %0d, held store answered at %0d",
             what,
             read_log[index].cycle,
             write_log[held].done
             ));
      end else begin
        $display("%s: first read of the restarted step %0d cycles after the held response", what,
                 read_log[index].cycle - write_log[held].done);
      end
    end
    check_last_restart(what);
    clear_irq();
    finish_run(4, 200000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 0), src_addr(0, 0), 16, {what, ": aborted store applied"});
    check_copy(order ? second_addr(0, 1) : dst_addr(0, 1), src_addr(0, 1), 16, what);
  endtask

  // SQ-03: an error of an old epoch arrives after the restart
  task automatic test_sq03_stale();
    instr_t prog[$];
    longint unsigned taken;
    longint index;
    longint failed;
    string what = "sq03_stale_error";
    configure(ModeTarget, 1, 2, 4);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 4);
    u_lpddr.add_error_range(src_addr(0, 0), src_addr(0, 1), RespSlverr, 1'b1, 1'b0, 1);
    u_lpddr.add_hold_range(src_addr(0, 0), src_addr(0, 1), 1'b1, 1'b0);
    start_run();
    wait_read(src_addr(0, 0), src_addr(0, 1), 0, 20000, what, failed);
    set_bases(0, 1, 1'b1);
    abort_ctx(0, taken);
    wait_abort_done(0, 5000, what);
    wait_read(src_addr(0, 1), src_addr(0, 2), taken, 5000, {what, " restart"}, index);
    clear_irq();
    u_lpddr.release_hold_range(src_addr(0, 0), src_addr(0, 1));
    while (failed >= 0 && read_log[failed].done == 0) @(posedge clk);
    if (failed >= 0 && read_log[failed].resp != RespSlverr)
      fail({what, ": held read was not an error"});
    wait_cycles(200);
    check_fault_info(0, CauseHostAbort, 0, what);
    host.read_expect(CtxBank[0] + CtxStatus, 32'h1 << 8, 32'h0000_FF00, RespOkay, {
                     what, ": epoch after the stale error"});
    host.read_expect(CtxBank[0] + CtxSquashFaults, failed >= 0 ? 32'd1 : 32'd0, '1, RespOkay, {
                     what, ": SQUASH_FAULTS of the aborted context"});
    host.read_expect(CtxBank[1] + CtxSquashFaults, 32'd0, '1, RespOkay, {
                     what, ": SQUASH_FAULTS of the other context"});
    check_irq_bits(32'h0, 32'h1E, {what, ": after the stale error"});
    finish_run(4, 200000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 1), src_addr(0, 1), 16, what);
  endtask

  // SQ-03: a read error and a host abort of one context meet
  task automatic test_sq03_merge();
    instr_t prog[$];
    longint unsigned taken;
    longint failed;
    logic [31:0] info;
    string what = "sq03_merge";
    u_lpddr.set_backpressure(0);
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    for (int delay = 0; delay < 8; delay++) begin
      longint unsigned since;
      longint index;

      // Error and hold armed between a store and the next step's load
      wait_write(dst_addr(0, 0), dst_addr(0, 1), cycle, 20000, what, index);
      since = cycle;
      u_lpddr.add_error_range(src_addr(0, 0), src_addr(0, 1), RespSlverr, 1'b1, 1'b0, 1);
      u_lpddr.add_hold_range(src_addr(0, 0), src_addr(0, 1), 1'b1, 1'b0);
      wait_read(src_addr(0, 0), src_addr(0, 1), since, 20000, what, failed);
      if (failed < 0) break;
      wait_cycles(200);
      fork
        timed_write(RegCtxAbort, 32'h1, taken);
        begin
          while (!(lite.req.aw_valid && lite.rsp.aw_ready)) @(posedge clk);
          wait_cycles(delay);
          u_lpddr.release_hold_range(src_addr(0, 0), src_addr(0, 1));
        end
      join
      expected_epoch[0] = (expected_epoch[0] + 1) % 256;
      wait_abort_done(0, 5000, $sformatf("%s delay %0d", what, delay));
      wait_cycles(300);
      reg_read(CtxBank[0] + CtxFaultInfo, info);
      if (!info[31] || !(info[3:0] == CauseSlverr || info[3:0] == CauseHostAbort) ||
          info[15:8] != (expected_epoch[0] + 255) % 256) begin
        fail($sformatf(
             "%s delay %0d: FAULT_INFO 0x%08h, expected cause 10 or 13 of epoch %0d",
             what,
             delay,
             info,
             (expected_epoch[0] + 255) % 256
             ));
      end
      host.read_expect(CtxBank[0] + CtxStatus, expected_epoch[0] << 8, 32'h0000_FF00, RespOkay,
                       $sformatf("%s delay %0d: one epoch step for the merged abort", what, delay));
      u_lpddr.clear_error_ranges();
    end
    clear_irq();
    wait_generated(prompt_len + 16, 100000, what);
    stop_and_finish(100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
  endtask

  // SQ-06: a host abort just after the relaunch of an aborted step
  task automatic test_sq06();
    instr_t prog[$];
    longint unsigned taken;
    longint unsigned seen;
    int state;
    int epoch;
    logic [31:0] raw;
    string what = "sq06_abort_after_launch";
    host.ready_stall_pct = 0;
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    for (int delay = 0; delay < 24; delay++) begin
      abort_ctx(0, taken);
      do begin
        ctx_status(0, state, epoch, raw);
      end while (!(epoch == expected_epoch[0] && state == StateRunning) && cycle - taken < 5000);
      seen = cycle;
      if (cycle - taken >= 5000) fail($sformatf("%s delay %0d: no relaunch", what, delay));
      wait_cycles(delay);
      abort_ctx(0, taken);
      wait_abort_done(0, 5000, $sformatf("%s delay %0d", what, delay));
      check_fault_info(0, CauseHostAbort, (expected_epoch[0] + 255) % 256, what);
      wait_cycles($urandom_range(300));
    end
    clear_irq();
    wait_generated(prompt_len + 24, 100000, what);
    stop_and_finish(100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_fault_info(0, CauseHostAbort, (expected_epoch[0] + 255) % 256, {what, " at done"});
  endtask

  // SQ-07: old read data of both loads of an aborted step arrives after the restart
  task automatic test_sq07();
    instr_t prog[$];
    longint unsigned taken;
    longint unsigned released;
    longint index;
    string what = "sq07_old_completions";
    configure(ModeTarget, 1, 2, 3);
    program_two_loads(0, 16, prog);
    load_program(0, 0, prog, 4);
    u_lpddr.add_hold_range(src_addr(0, 0), src_addr(0, 1), 1'b1, 1'b0);
    start_run();
    wait_read(src_addr(0, 0), src_addr(0, 0) + 16 * 32, 0, 20000, {what, " first load"}, index);
    wait_read(src_addr(0, 0) + SecondLoad, src_addr(0, 0) + SecondLoad + 16 * 32, 0, 20000, {
              what, " second load"}, index);
    set_bases(0, 1, 1'b1);
    u_lpddr.add_hold_range(src_addr(0, 1), src_addr(0, 2), 1'b1, 1'b0);
    abort_ctx(0, taken);
    wait_abort_done(0, 5000, what);
    wait_read(src_addr(0, 1), src_addr(0, 1) + 16 * 32, taken, 5000, {what, " restart"}, index);
    wait_cycles(20);
    released = cycle;
    u_lpddr.release_hold_range(src_addr(0, 0), src_addr(0, 1));
    wait_cycles(300);
    if (first_write(dst_addr(0, 1), dst_addr(0, 2), released) >= 0) begin
      fail({what, ": a store ran on old read data while the restarted loads were held"});
    end
    u_lpddr.release_hold_range(src_addr(0, 1), src_addr(0, 2));
    clear_irq();
    finish_run(3, 200000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 1), src_addr(0, 1), 16, what);
    check_copy(dst_addr(0, 1) + SecondLoad, src_addr(0, 1) + SecondLoad, 16, what);
  endtask

  // SQ-09: host aborts swept over the cycles around the CMP and ST issue of a step
  task automatic test_sq09();
    instr_t prog[$];
    longint unsigned taken;
    longint index;
    string what = "sq09_issue_sweep";
    host.ready_stall_pct = 0;
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    for (int delay = 0; delay < 48; delay++) begin
      longint unsigned since = cycle;
      wait_read(src_addr(0, 0), src_addr(0, 1), since, 20000, what, index);
      while (index >= 0 && read_log[index].done == 0) @(posedge clk);
      wait_until_cycle(read_log[index].done + delay);
      abort_ctx(0, taken);
      wait_abort_done(0, 5000, $sformatf("%s delay %0d", what, delay));
      check_fault_info(0, CauseHostAbort, (expected_epoch[0] + 255) % 256, what);
    end
    clear_irq();
    wait_generated(prompt_len + 48, 200000, what);
    stop_and_finish(100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
  endtask

  // SQ-10: host aborts around END retirement, set by the release of the last write response
  task automatic test_sq10();
    instr_t prog[$];
    longint unsigned taken;
    longint index;
    string what = "sq10_abort_at_end";
    host.ready_stall_pct = 0;
    u_lpddr.set_backpressure(0);
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    for (int delay = -6; delay < 10; delay++) begin
      longint unsigned since = cycle;
      u_lpddr.add_hold_range(dst_addr(0, 0), dst_addr(0, 1), 1'b0, 1'b1);
      wait_write(dst_addr(0, 0), dst_addr(0, 1), since, 20000, what, index);
      wait_cycles(120);
      if (delay < 0) begin
        u_lpddr.release_hold_range(dst_addr(0, 0), dst_addr(0, 1));
        wait_cycles(-delay);
        abort_ctx(0, taken);
      end else begin
        fork
          abort_ctx(0, taken);
          begin
            while (!(lite.req.aw_valid && lite.rsp.aw_ready)) @(posedge clk);
            wait_cycles(delay);
            u_lpddr.release_hold_range(dst_addr(0, 0), dst_addr(0, 1));
          end
        join
      end
      wait_abort_done(0, 5000, $sformatf("%s delay %0d", what, delay));
      check_fault_info(0, CauseHostAbort, (expected_epoch[0] + 255) % 256, what);
    end
    clear_irq();
    wait_generated(prompt_len + 20, 200000, what);
    stop_and_finish(100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    host.read_expect(CtxBank[0] + CtxStatus, expected_epoch[0] << 8, 32'h0000_FF00, RespOkay, {
                     what, ": one epoch step per abort"});
  endtask

  // Watchdog on a load whose counter is never signalled, or whose data never returns
  task automatic test_watchdog(bit hold_data);
    instr_t prog[$];
    longint index;
    longint unsigned anchor;
    longint unsigned fired;
    longint unsigned delay;
    bit met;
    int limit = 400;
    string what = hold_data ? "wdog_no_complete" : "wdog_wait_counter";
    configure(ModeTarget, 1, 2, 2);
    if (hold_data) program_copy(0, 16, 3, 5, prog);
    else program_stuck(0, prog);
    load_program(0, 0, prog, 0);
    reg_write(CtxBank[0] + CtxWdogLimit, limit);
    reg_write(RegIrqEnable, 32'h1 << IrqFault0);
    if (hold_data) u_lpddr.add_hold_range(src_addr(0, 0), src_addr(0, 1), 1'b1, 1'b0);
    start_run();
    while (irq !== 1'b1 && cycle < 100000) @(posedge clk);
    fired = cycle;
    if (irq !== 1'b1) begin
      fail({what, ": no fault interrupt"});
      return;
    end

    // Last event of the context seen at the ports before the stall
    if (hold_data) begin
      index  = first_read(src_addr(0, 0), src_addr(0, 1), 0);
      anchor = (index >= 0) ? read_log[index].cycle : 0;
    end else begin
      anchor = 0;
      foreach (read_log[i]) if (read_log[i].id.client == ClientHistory) anchor = read_log[i].done;
    end
    delay = fired - anchor;
    $display("%s: fault interrupt %0d cycles after the last activity, WDOG_LIMIT %0d", what, delay,
             limit);
    if (anchor == 0) fail({what, ": no activity before the stall"});
    else if (delay + 10 < limit || delay > limit + 40) begin
      fail($sformatf(
           "%s: watchdog fault %0d cycles after the stall began, limit %0d", what, delay, limit));
    end
    check_fault_info(0, CauseWatchdog, 0, what);
    expected_epoch[0]++;
    host.poll(CtxBank[0] + CtxStatus, 32'h7, StateParked, 5000, met);
    if (!met) fail({what, ": context not parked with a retry budget of 0"});
    u_lpddr.release_hold_range(src_addr(0, 0), src_addr(0, 1));
    reg_write(RegRunCtrl, 32'h2);
    host.poll(RegStatus, 32'h3, 32'h2, 20000, met);
    if (!met) fail({what, ": run not done after STOP"});
  endtask

  // Drain status with a counter non-zero: CTX_STATUS shows the store's signal to the waiting
  // load and the queues that hold work, then a host abort must leave every counter zero and
  // every queue empty at squash done, which the host model's drain read checks.
  task automatic test_drain_after_abort();
    instr_t prog[$];
    longint unsigned taken;
    longint held;
    logic [31:0] value;
    string what = "drain_after_abort";
    configure(ModeTarget, 1, 2, 3);
    program_waiting_signal(0, 16, prog);
    load_program(0, 0, prog, 4);
    u_lpddr.add_hold_range(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32, 1'b0, 1'b1);
    start_run();
    wait_write(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32, 0, 20000, what, held);
    wait_cycles(100);

    // cnt[CMP][LD] is 1 and the two loads wait in LD, while DWL, CMP and ST are empty
    reg_read(CtxBank[0] + CtxStatus, value);
    $display("%s: CTX_STATUS 0x%08h with the copy's signal waiting", what, value);
    if (value[2:0] != StateRunning || value[22:18] != 5'b11100) begin
      fail($sformatf(
           "%s: CTX_STATUS 0x%08h, expected running, not drained, only LD holding work", what, value
           ));
    end
    set_bases(0, 1, 1'b1);
    abort_ctx(0, taken);
    wait_cycles(100);
    u_lpddr.release_hold_range(dst_addr(0, 0), dst_addr(0, 0) + 16 * 32);
    wait_abort_done(0, 5000, what);
    check_fault_info(0, CauseHostAbort, 0, what);
    if (drain_judged == 0) fail({what, ": no drain read judged"});
    clear_irq();
    finish_run(3, 200000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 1), src_addr(0, 1), 16, what);
  endtask

  // Register accesses in every cycle around the end of an abort, and launches right after
  task automatic test_abort_reg_access();
    instr_t prog[$];
    longint unsigned taken;
    logic [31:0] value;
    logic [31:0] data;
    resp_e resp;
    int state;
    int epoch;
    int last_epoch;
    bit met;
    bit moved;
    string what = "abort_reg_access";
    host.ready_stall_pct = 0;
    u_lpddr.write_at_b   = 1'b1;
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    start_run();
    wait_generated(1, 20000, what);
    for (int phase = 0; phase < 12; phase++) begin
      longint index;
      wait_write(dst_addr(0, 0), dst_addr(0, 1), cycle, 20000, what, index);
      abort_ctx(0, taken);
      wait_cycles(phase % 4);
      last_epoch = (expected_epoch[0] + 255) % 256;
      moved = 1'b0;
      while (cycle - taken < 400) begin
        case (phase % 3)
          0: begin
            host.read(CtxBank[0] + CtxStatus, value, resp);
            if (resp != RespOkay) fail({what, ": CTX_STATUS read refused"});
            state = int'(value[2:0]);
            epoch = int'(value[15:8]);
            if (state > StateParked) fail($sformatf("%s: CTX_STATUS state %0d", what, state));
            if (epoch != last_epoch && epoch != expected_epoch[0]) begin
              fail($sformatf(
                   "%s: CTX_STATUS epoch %0d, expected %0d or %0d",
                   what,
                   epoch,
                   last_epoch,
                   expected_epoch[0]
                   ));
            end
            if (moved && epoch != expected_epoch[0]) fail({what, ": CTX_STATUS epoch went back"});
            if (epoch == expected_epoch[0]) moved = 1'b1;
          end
          1: begin
            data = $urandom & 32'hFF;
            host.write(RegIrqEnable, data, resp);
            if (resp != RespOkay) fail({what, ": IRQ_ENABLE write refused"});
            host.read(RegIrqEnable, value, resp);
            if (resp != RespOkay || value[7:0] !== data[7:0]) begin
              fail($sformatf(
                   "%s: IRQ_ENABLE read 0x%02h after writing 0x%02h", what, value[7:0], data[7:0]));
            end
          end
          default: begin
            host.read(RegId, value, resp);
            if (resp != RespOkay || value !== IdValue) fail({what, ": ID read wrong"});
            host.read(RegStatus, value, resp);
            if (resp != RespOkay || !value[0]) fail({what, ": run not active during the abort"});
          end
        endcase
      end
      wait_abort_done(0, 5000, $sformatf("%s phase %0d", what, phase));
      if (phase % 3 == 0 && !moved) fail({what, ": new epoch never seen"});
      check_fault_info(0, CauseHostAbort, last_epoch, what);
      wait_read(src_addr(0, 0), src_addr(0, 1), taken, 5000, {what, " relaunch"}, index);
      check_last_restart($sformatf("%s phase %0d", what, phase));
    end

    // A second run started in the cycle after an abort of the idle target ends
    reg_write(RegIrqEnable, 32'hFF);
    stop_and_finish(100000, what);
    reg_write(RegMaxTokens, 2);
    abort_ctx(0, taken);
    do begin
      host.read(CtxBank[0] + CtxStatus, value, resp);
    end while (!(value[15:8] == expected_epoch[0] && value[2:0] != StateSquashing &&
                 value[2:0] != StateFaulted) && cycle - taken < 2000);
    start_run();
    host.poll(RegStatus, 32'h1, 32'h1, 2000, met);
    if (!met && !hist_writes.exists(prompt_len)) fail({what, ": START after the abort not taken"});
    finish_run(2, 100000, {what, " second run"});
  endtask

  // Fault found in the cycle an abort starts. The draft's program decodes an illegal opcode after
  // a run of NOPs, so every draft step faults at the same distance from its launch, and the draft
  // is relaunched after each fault. Every other step gets a host abort timed so that the
  // scheduler starts the abort from a few cycles before to a few cycles after the cycle in which
  // decode finds the fault. The steps in between fault alone and show that the relaunched step
  // decodes as before.
  localparam int unsigned FaultPad = 150;

  // Events at the fault unit's ports of the draft context
  longint unsigned draft_launch = 0;
  longint unsigned sched_fault_at = 0;
  bit sched_fault_current = 1'b0;
  longint unsigned host_abort_at = 0;
  longint unsigned abort_req_at = 0;
  longint unsigned squash_done_at = 0;
  longint unsigned done_after_fault = 0;
  int fault_at_start = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.launch_valid && u_dut.launch_ready && u_dut.launch.ctx == 1'b1)
        draft_launch <= cycle;
      if (u_dut.u_fault.sched_fault_valid_i && u_dut.u_fault.sched_fault_i.ctx == 1'b1) begin
        sched_fault_at <= cycle;
        sched_fault_current <= u_dut.u_fault.sched_fault_i.epoch == u_dut.u_fault.epoch_i[1];
        // Found as the scheduler's abort started: out with the epoch before the bump
        if (u_dut.u_fault.sched_fault_i.epoch != u_dut.u_fault.epoch_i[1])
          fault_at_start <= fault_at_start + 1;
      end
      if (u_dut.u_fault.host_abort_i[1]) host_abort_at <= cycle;
      if (u_dut.u_fault.abort_req_o[1]) abort_req_at <= cycle;
      if (u_dut.u_fault.squash_done_i[1]) begin
        squash_done_at <= cycle;
        if (done_after_fault <= sched_fault_at) done_after_fault <= cycle;
      end
    end
  end

  function automatic void program_bad_opcode(ref instr_t prog[$]);
    instr_t bad = simple(OpNop);
    bad[127:122] = 6'h3F;
    prog.delete();
    repeat (FaultPad) prog.push_back(simple(OpNop));
    prog.push_back(bad);
    prog.push_back(simple(OpEnd));
  endfunction

  task automatic wait_draft_launch(longint unsigned after, string what, output longint unsigned at);
    longint unsigned start = cycle;
    while (draft_launch <= after && cycle - start < 20000) @(posedge clk);
    at = draft_launch;
    if (draft_launch <= after) fail({what, ": the draft was not launched again"});
  endtask

  task automatic wait_draft_idle_epoch(int epoch, string what);
    int state;
    int seen;
    logic [31:0] raw;
    longint unsigned start = cycle;
    do begin
      ctx_status(1, state, seen, raw);
      if (seen == epoch && state != StateSquashing && state != StateFaulted) return;
    end while (cycle - start < 5000);
    fail($sformatf(
         "%s: draft at state %0d epoch %0d, expected epoch %0d out of the abort",
         what,
         state,
         seen,
         epoch
         ));
  endtask

  task automatic check_draft_irq(string what);
    logic [31:0] value;
    reg_read(RegIrqStatus, value);
    if (!value[IrqFault0+1]) fail($sformatf("%s: IRQ_STATUS 0x%02h without fault 1", what, value));
    if (!irq) fail({what, ": irq_o low with the fault enabled"});
    clear_irq();
  endtask

  task automatic test_fault_at_abort();
    instr_t prog[$];
    logic [31:0] raw;
    longint unsigned launch;
    longint unsigned taken;
    longint unsigned written;
    int state;
    int epoch;
    int aborts;
    int fault_delay = -1;
    int write_delay = 4;
    int offsets[] = '{-3, -2, -1, 0, 1, 2, 3};
    int cases[3] = '{0, 0, 0};
    bit fault_first;
    bit met_stop;
    longint aim;
    string what;
    host.ready_stall_pct = 0;
    // The target runs target-only steps while the draft is faulted, so MAX_TOKENS keeps its
    // tokens inside the history ring
    configure(ModeSeq, 1, 2, 900);
    program_copy(0, SourceWords, 3, 5, prog);
    load_program(0, 0, prog, 4);
    program_bad_opcode(prog);
    load_program(1, 0, prog, 255);
    start_run();
    launch = 0;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (offsets[o]) begin
        // The step alone: decode finds the fault and the context is relaunched
        what = $sformatf("fault_at_abort pass %0d offset %0d, fault alone", pass, offsets[o]);
        wait_draft_launch(launch, what, launch);
        ctx_status(1, state, epoch, raw);
        while (sched_fault_at <= launch && cycle - launch < 5000) @(posedge clk);
        if (sched_fault_at <= launch) begin
          fail({what, ": no fault from decode"});
          return;
        end
        fault_delay = int'(sched_fault_at - launch);
        wait_cycles(4);
        check_fault_info(1, CauseIllegalOpcode, epoch, what);
        host.read_expect(CtxBank[1] + CtxFaultAddrLo, FaultPad, '1, RespOkay, {
                         what, ": FAULT_ADDR_LO"});
        check_draft_irq(what);
        wait_draft_idle_epoch((epoch + 1) % 256, what);

        // The next step, with a host abort aimed at the cycle before, of or after the fault
        what = $sformatf("fault_at_abort pass %0d offset %0d, host abort", pass, offsets[o]);
        wait_draft_launch(launch, what, launch);
        ctx_status(1, state, epoch, raw);
        aim = longint'(launch) + longint'(fault_delay - 2 + offsets[o] - write_delay);
        if (longint'(cycle) + 2 > aim) begin
          // Too late for this step after the status read, so the next one is taken
          while (sched_fault_at <= launch && cycle - launch < 5000) @(posedge clk);
          wait_draft_idle_epoch((epoch + 1) % 256, what);
          clear_irq();
          wait_draft_launch(launch, what, launch);
          ctx_status(1, state, epoch, raw);
          aim = longint'(launch) + longint'(fault_delay - 2 + offsets[o] - write_delay);
        end
        wait_until_cycle(longint'(aim));
        written = cycle;
        timed_write(RegCtxAbort, 32'h2, taken);
        if (host_abort_at > written) write_delay = int'(host_abort_at - written);
        wait_cycles(8);
        while (squash_done_at <= host_abort_at && cycle - written < 5000) @(posedge clk);

        // The fault unit records the first of the events of one cycle, scheduler faults first, and
        // merges the events that arrive while its abort runs
        fault_first = sched_fault_at > launch && sched_fault_current &&
            sched_fault_at <= host_abort_at;
        aborts = fault_first && done_after_fault > sched_fault_at &&
            done_after_fault < host_abort_at ? 2 : 1;
        if (aborts == 2) cases[2]++;
        else if (fault_first) cases[0]++;
        else cases[1]++;
        $display(
            "%0d: %s: host abort at launch + %0d, scheduler abort at + %0d, fault from decode %s",
            cycle, what, host_abort_at - launch, abort_req_at - launch,
            sched_fault_at > launch ? $sformatf("at + %0d%s", sched_fault_at - launch,
                                                sched_fault_current ? "" : " with the old epoch")
            : "none");
        wait_draft_idle_epoch((epoch + aborts) % 256, what);
        if (aborts == 2) begin
          check_fault_info(1, CauseHostAbort, (epoch + 1) % 256, what);
        end else if (fault_first) begin
          check_fault_info(1, CauseIllegalOpcode, epoch, what);
          host.read_expect(CtxBank[1] + CtxFaultAddrLo, FaultPad, '1, RespOkay, {
                           what, ": FAULT_ADDR_LO"});
        end else begin
          check_fault_info(1, CauseHostAbort, epoch, what);
        end
        check_draft_irq(what);
      end
    end

    reg_write(RegRunCtrl, 32'h2);
    host.poll(RegStatus, 32'h3, 32'h2, 20000, met_stop);
    if (!met_stop) fail("fault_at_abort: run not done after STOP");
    check_no_fault(0, "fault_at_abort");
    $display(
        "fault_at_abort: fault recorded first %0d, host abort recorded %0d, two aborts %0d; fault sent with the epoch before the abort %0d times",
        cases[0], cases[1], cases[2], fault_at_start);
    if (fault_at_start == 0)
      fail("fault_at_abort: decode never found the fault in the cycle the abort started");
    if (cases[0] == 0 || cases[1] == 0)
      fail("fault_at_abort: the offsets did not reach both sides of the fault");
  endtask

  // Token-history errors and host aborts against the retry budget

  localparam int unsigned HistoryWatchdog = 100;
  localparam int unsigned HistoryErrorsToFault = 3;

  function automatic addr_t history_end();
    return HistBase + (addr_t'(1) << HistSizeLog2) * 4;
  endfunction

  // Token-history reads issued from a cycle on, all of them or only those answered with an error
  function automatic int history_reads(longint unsigned since, bit errors_only);
    int count = 0;
    foreach (read_log[i]) begin
      if (read_log[i].cycle >= since && read_log[i].id.client == ClientHistory &&
          (!errors_only || (read_log[i].done != 0 && read_log[i].resp != RespOkay))) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint last_history_error(longint unsigned since);
    longint index = -1;
    foreach (read_log[i]) begin
      if (read_log[i].cycle >= since && read_log[i].id.client == ClientHistory &&
          read_log[i].done != 0 && read_log[i].resp != RespOkay) begin
        index = i;
      end
    end
    return index;
  endfunction

  function automatic int history_write_bursts(longint unsigned since);
    int count = 0;
    foreach (write_log[i]) begin
      if (write_log[i].cycle >= since && write_log[i].id.client == ClientHistory) count++;
    end
    return count;
  endfunction

  task automatic wait_fault_epoch(int c, int epoch, int timeout, output logic [31:0] info,
                                  output bit met);
    longint unsigned start = cycle;
    met = 1'b0;
    do begin
      reg_read(CtxBank[c] + CtxFaultInfo, info);
      if (info[31] && int'(info[15:8]) == epoch) begin
        met = 1'b1;
        return;
      end
      wait_cycles(4);
    end while (cycle - start < timeout);
  endtask

  task automatic show_run_state(int c, longint unsigned since, string what);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] info;
    logic [31:0] generated;
    reg_read(RegStatus, status);
    reg_read(RegIrqStatus, irq_status);
    reg_read(CtxBank[c] + CtxFaultInfo, info);
    reg_read(RegGenerated, generated);
    $display(
        "%0d: %s: %0d history reads (%0d answered with an error), GENERATED %0d, FAULT_INFO %0d 0x%08h, IRQ_STATUS 0x%02h, STATUS 0x%03h",
        cycle, what, history_reads(since, 1'b0), history_reads(since, 1'b1), generated, c, info,
        irq_status, status);
  endtask

  task automatic stop_run(string what);
    bit met;
    reg_write(RegRunCtrl, 32'h2);
    host.poll(RegStatus, 32'h3, 32'h2, 20000, met);
    if (!met) fail({what, ": run not done after STOP"});
  endtask

  task automatic check_fault_addr(int c, addr_t addr, string what);
    host.read_expect(CtxBank[c] + CtxFaultAddrLo, lo32(addr), '1, RespOkay, {what, ": FAULT_ADDR_LO"
                     });
    host.read_expect(CtxBank[c] + CtxFaultAddrHi, hi32(addr), 32'hFF, RespOkay, {
                     what, ": FAULT_ADDR_HI"});
  endtask

  task automatic check_steps(logic [31:0] start, int count, string what);
    logic [31:0] steps;
    reg_read(RegSteps, steps);
    if (steps - start != count) begin
      fail($sformatf("%s: STEPS went up by %0d, expected %0d", what, steps - start, count));
    end
  endtask

  // Every token-history read answered DECERR. The third error in a row faults the target with
  // cause 11 at the burst's address; each relaunch allowed by the budget reads and faults again
  // in the next epoch, and the last fault parks the target with the run still active.
  task automatic test_history_read_error(int budget);
    instr_t prog[$];
    logic [31:0] info;
    logic [31:0] steps_before;
    longint unsigned since;
    longint index;
    bit met;
    string what = $sformatf("history_read_decerr budget %0d", budget);
    configure(ModeTarget, 1, 2, 3);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, budget);
    reg_write(CtxBank[0] + CtxWdogLimit, HistoryWatchdog);
    reg_read(RegSteps, steps_before);
    u_lpddr.add_error_range(HistBase, history_end(), RespDecerr, 1'b1, 1'b0, 0);
    since = cycle;
    start_run();
    for (int epoch = 0; epoch <= budget; epoch++) begin
      string when = $sformatf("%s, fault %0d", what, epoch + 1);
      wait_fault_epoch(0, epoch, 20000, info, met);
      if (!met) begin
        fail($sformatf("%s: no fault of epoch %0d within 20000 cycles", when, epoch));
        show_run_state(0, since, when);
        stop_run(what);
        return;
      end
      if (history_reads(since, 1'b1) != HistoryErrorsToFault * (epoch + 1)) begin
        fail($sformatf(
             "%s: %0d history reads answered DECERR at the fault, expected %0d",
             when,
             history_reads(
                 since, 1'b1
             ),
             HistoryErrorsToFault * (epoch + 1)
             ));
      end
      check_fault_info(0, CauseDecerr, epoch, when);
      index = last_history_error(since);
      if (index >= 0) check_fault_addr(0, read_log[index].addr, when);
      expected_epoch[0]++;
      if (epoch < budget) begin
        wait_abort_done(0, 5000, when);
        check_irq_bits(32'h1 << IrqFault0, 32'h1E, when);
        clear_irq();
      end
    end

    // Parked, with the run active and no token
    host.poll(CtxBank[0] + CtxStatus, 32'h7, StateParked, 5000, met);
    if (!met) fail({what, ": target not parked after its last allowed fault"});
    check_irq_bits((32'h1 << IrqFault0) | (32'h1 << IrqParked0), 32'h1E, what);
    wait_cycles(1000);
    host.read_expect(RegStatus, 32'h1 | (StateParked << 4), 32'h773, RespOkay, {
                     what, ": STATUS while parked"});
    if (history_reads(since, 1'b0) != HistoryErrorsToFault * (budget + 1)) begin
      fail($sformatf(
           "%s: %0d history reads in all, expected %0d",
           what,
           history_reads(
               since, 1'b0
           ),
           HistoryErrorsToFault * (budget + 1)
           ));
    end
    if (history_write_bursts(since) != 0) fail({what, ": history written without a token"});
    host.read_expect(RegGenerated, 32'h0, '1, RespOkay, {what, ": GENERATED"});
    host.read_expect(RegCommitted, 32'h0, '1, RespOkay, {what, ": COMMITTED"});
    host.read_expect(CtxBank[0] + CtxKvLen, 32'h0, '1, RespOkay, {what, ": KV_LEN"});
    check_steps(steps_before, 0, what);
    check_no_fault(1, what);
    stop_run(what);
    host.read_expect(RegGenerated, 32'h0, '1, RespOkay, {what, ": GENERATED after STOP"});
  endtask

  // Two history errors and then an OKAY fault nothing. In a second run three errors fault the
  // target once, so the OKAY of the first run started the count again, and the relaunch reads
  // the prompt and finishes the run. The watchdog stays off here, because a load waits longer
  // than 100 cycles for its data.
  task automatic test_history_read_recover();
    instr_t prog[$];
    logic [31:0] info;
    logic [31:0] steps_before;
    longint unsigned since;
    longint index;
    bit met;
    string what = "history_read_recover run 1";
    configure(ModeTarget, 1, 2, 3);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 1);
    reg_read(RegSteps, steps_before);
    u_lpddr.add_error_range(HistBase, history_end(), RespDecerr, 1'b1, 1'b0, 2);
    since = cycle;
    start_run();
    finish_run(3, 100000, what);
    check_no_fault(0, what);
    check_irq_bits(32'h0, 32'h1E, what);
    check_steps(steps_before, 3, what);
    host.read_expect(CtxBank[0] + CtxKvLen, 32'd4, '1, RespOkay, {what, ": KV_LEN"});
    if (history_reads(since, 1'b1) != 2 || history_reads(since, 1'b0) != 3) begin
      fail($sformatf(
           "%s: %0d history reads, %0d of them errors, expected 3 and 2",
           what,
           history_reads(
               since, 1'b0
           ),
           history_reads(
               since, 1'b1
           )
           ));
    end

    what = "history_read_recover run 2";
    u_lpddr.clear_error_ranges();
    clear_irq();
    configure(ModeTarget, 1, 2, 3);
    reg_read(RegSteps, steps_before);
    u_lpddr.add_error_range(HistBase, history_end(), RespDecerr, 1'b1, 1'b0, 3);
    since = cycle;
    start_run();
    wait_fault_epoch(0, 0, 20000, info, met);
    if (!met) begin
      fail({what, ": no fault within 20000 cycles of three history errors"});
      show_run_state(0, since, what);
      stop_run(what);
      return;
    end
    if (history_reads(since, 1'b1) != HistoryErrorsToFault) begin
      fail($sformatf(
           "%s: %0d history reads answered DECERR at the fault, expected %0d",
           what,
           history_reads(
               since, 1'b1
           ),
           HistoryErrorsToFault
           ));
    end
    check_fault_info(0, CauseDecerr, 0, what);
    index = last_history_error(since);
    if (index >= 0) check_fault_addr(0, read_log[index].addr, what);
    expected_epoch[0]++;
    wait_abort_done(0, 5000, what);
    check_irq_bits(32'h1 << IrqFault0, 32'h1E, what);
    clear_irq();
    finish_run(3, 100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_steps(steps_before, 3, what);
    if (history_reads(since, 1'b0) != HistoryErrorsToFault + 1) begin
      fail($sformatf(
           "%s: %0d history reads, expected %0d",
           what,
           history_reads(
               since, 1'b0
           ),
           HistoryErrorsToFault + 1
           ));
    end
    check_fault_info(0, CauseDecerr, 0, {what, " at done"});
  endtask

  // A host abort alone uses no retry, so a budget of 0 relaunches the target in mid-step
  task automatic test_abort_budget0_target();
    instr_t prog[$];
    logic [31:0] generated;
    longint unsigned taken;
    longint index;
    int state;
    int epoch;
    logic [31:0] raw;
    string what = "abort_budget0_target";
    configure(ModeTarget, 1, 2, 0);
    program_copy(0, 16, 3, 300, prog);
    load_program(0, 0, prog, 0);
    start_run();
    wait_generated(1, 40000, what);
    wait_read(src_addr(0, 0), src_addr(0, 1), cycle, 20000, what, index);
    if (index < 0) return;
    while (read_log[index].done == 0) @(posedge clk);
    wait_cycles(20);
    set_bases(0, 1, 1'b1);
    abort_ctx(0, taken);
    wait_abort_done(0, 5000, what);
    ctx_status(0, state, epoch, raw);
    if (state == StateParked) fail({what, ": target parked by a host abort with RETRY_BUDGET 0"});
    check_fault_info(0, CauseHostAbort, 0, what);
    check_irq_bits(32'h1 << IrqFault0, 32'h1E, what);
    if (state == StateParked) begin
      stop_run(what);
      return;
    end
    wait_read(src_addr(0, 1), src_addr(0, 2), taken, 20000, {what, " relaunch"}, index);
    clear_irq();
    reg_read(RegGenerated, generated);
    wait_generated(generated + 2, 40000, what);
    stop_and_finish(100000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 1), src_addr(0, 1), 16, what);
  endtask

  // The same for the draft in sequential mode
  task automatic test_abort_budget0_draft();
    instr_t prog[$];
    longint unsigned taken;
    longint index;
    int state;
    int epoch;
    logic [31:0] raw;
    string what = "abort_budget0_draft";
    configure(ModeSeq, 2, 20, 7);
    program_copy(0, SourceWords, 3, 5, prog);
    load_program(0, 0, prog, 4);
    program_copy(1, SourceWords, 3, 300, prog);
    load_program(1, 0, prog, 0);
    start_run();
    wait_read(src_addr(1, 0), src_addr(1, 1), 0, 20000, what, index);
    if (index < 0) return;
    set_bases(1, 1, 1'b1);
    abort_ctx(1, taken);
    wait_abort_done(1, 5000, what);
    ctx_status(1, state, epoch, raw);
    if (state == StateParked) fail({what, ": draft parked by a host abort with RETRY_BUDGET 0"});
    check_fault_info(1, CauseHostAbort, 0, what);
    check_irq_bits(32'h1 << IrqFault1, 32'h1E, what);
    if (state != StateParked) begin
      wait_read(src_addr(1, 1), src_addr(1, 2), taken, 20000, {what, " relaunch"}, index);
    end
    clear_irq();
    finish_run(7, 300000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_no_fault(0, what);
    if (state != StateParked) begin
      check_copy(dst_addr(1, 1), src_addr(1, 1), SourceWords, {what, ": relaunched draft"});
    end
  endtask

  // CTX_ABORT of the idle target leaves it idle, and the next START runs it
  task automatic test_abort_budget0_idle();
    instr_t prog[$];
    longint unsigned taken;
    int state;
    int epoch;
    logic [31:0] raw;
    logic [31:0] status;
    string what = "abort_budget0_idle";
    configure(ModeTarget, 1, 2, 3);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 0);
    abort_ctx(0, taken);
    wait_abort_done(0, 5000, what);
    ctx_status(0, state, epoch, raw);
    if (state != StateIdle) begin
      fail($sformatf("%s: target at state %0d after an abort while idle, expected idle", what, state
           ));
    end
    check_fault_info(0, CauseHostAbort, 0, what);
    check_irq_bits(32'h1 << IrqFault0, 32'h1E, what);
    host.read_expect(RegStatus, 32'h0, 32'h773, RespOkay, {what, ": STATUS before START"});
    clear_irq();
    start_run();
    finish_run(3, 40000, what);
    reg_read(RegStatus, status);
    if (status[0]) stop_run(what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_copy(dst_addr(0, 0), src_addr(0, 0), 16, what);
  endtask

  // CTX_ABORT taken a few cycles after START, while the first launch of the target waits, with
  // memory answering in one cycle. The sweep of offsets covers 11 cycles.
  task automatic test_abort_first_launch();
    instr_t prog[$];
    logic [31:0] steps_before;
    longint unsigned called;
    longint unsigned started;
    longint unsigned taken;
    int lag;
    bit hit = 1'b0;
    string what;
    host.ready_stall_pct = 0;
    u_lpddr.set_latency(1, 0);
    u_lpddr.write_latency = 1;
    u_lpddr.set_backpressure(0);
    configure(ModeTarget, 1, 1, 3);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 255);
    for (int offset = 6; offset <= 16; offset++) begin
      what = $sformatf("abort_first_launch offset %0d", offset);
      configure(ModeTarget, 1, 1, 3);
      reg_read(RegSteps, steps_before);
      hist_writes.delete();
      called = cycle;
      timed_write(RegRunCtrl, 32'h1, started);
      lag = int'(started - called);
      wait_until_cycle(started + offset - lag);
      abort_ctx(0, taken);
      $display("%0d: %s: CTX_ABORT taken %0d cycles after START", cycle, what, taken - started);
      if (taken - started == 11) hit = 1'b1;
      wait_abort_done(0, 5000, what);
      check_fault_info(0, CauseHostAbort, (expected_epoch[0] + 255) % 256, what);
      finish_run(3, 40000, what);
      check_steps(steps_before, 3, what);
      clear_irq();
    end
    if (!hit) fail("abort_first_launch: no abort taken 11 cycles after START");
  endtask

  // The second history write answered SLVERR: cause 12 at its address, and the step runs again
  task automatic test_history_write_error();
    instr_t prog[$];
    logic [31:0] info;
    logic [31:0] steps_before;
    longint first;
    longint failed;
    string what = "history_write_slverr";
    configure(ModeTarget, 1, 2, 4);
    program_copy(0, 16, 3, 5, prog);
    load_program(0, 0, prog, 4);
    reg_read(RegSteps, steps_before);
    start_run();
    while (first_hist_aw == 0 && cycle < 100000) @(posedge clk);
    first = -1;
    foreach (write_log[i]) if (write_log[i].id.client == ClientHistory && first < 0) first = i;
    if (first < 0) begin
      fail({what, ": no history write"});
      stop_run(what);
      return;
    end
    while (write_log[first].done == 0) @(posedge clk);
    u_lpddr.add_error_range(HistBase, history_end(), RespSlverr, 1'b0, 1'b1, 1);
    wait_fault(0, 20000, what, info);
    failed = -1;
    foreach (write_log[i]) begin
      if (write_log[i].id.client == ClientHistory && write_log[i].resp == RespSlverr && failed < 0)
        failed = i;
    end
    if (failed < 0) begin
      fail({what, ": no history write answered SLVERR"});
      stop_run(what);
      return;
    end
    check_fault_info(0, CauseHistoryWrite, 0, what);
    check_fault_addr(0, write_log[failed].addr, what);
    check_irq_bits(32'h1 << IrqFault0, 32'h1E, what);
    expected_epoch[0]++;
    wait_abort_done(0, 5000, what);

    // The rerun writes the failed entry again
    if (!hist_writes.exists(prompt_len + 1) || hist_writes[prompt_len+1] != 1) begin
      fail($sformatf(
           "%s: history entry %0d not written once by the failed write", what, prompt_len + 1));
    end else begin
      hist_writes[prompt_len+1] = 0;
    end
    clear_irq();
    finish_run(4, 200000, what);
    check_irq_bits(32'h0, 32'h1E, {what, " at done"});
    check_steps(steps_before, 5, what);
  endtask

  // Parked draft and its token-history window

  localparam int unsigned WindowSizeLog2 = 8;
  localparam int unsigned WindowArmAt = 60;
  localparam int unsigned ParkedCycles = 3000;
  localparam int unsigned WindowCommits = 24;
  localparam int unsigned MaxNops = 20;

  function automatic void program_handoff(int nops, ref instr_t prog[$]);
    prog.delete();
    prog.push_back(handoff());
    repeat (nops) prog.push_back(simple(OpNop));
    prog.push_back(simple(OpEnd));
  endfunction

  // One word loaded ahead of the HANDOFF, so that every step of the context reads data
  function automatic void program_load_handoff(int c, int nops, ref instr_t prog[$]);
    prog.delete();
    prog.push_back(move(OpLoad2d, 2, 0, tb_base(c), 1, MaskNone, MaskCmp));
    prog.push_back(instr(OpHandoff, MaskLd, MaskNone, '0));
    repeat (nops) prog.push_back(simple(OpNop));
    prog.push_back(simple(OpEnd));
  endfunction

  function automatic longint first_history_read(longint unsigned since);
    foreach (read_log[i]) begin
      if (read_log[i].cycle >= since && read_log[i].id.client == ClientHistory) return longint'(i);
    end
    return -1;
  endfunction

  task automatic arm_draft_program(int version, instr_t prog[$]);
    write_program(prog_addr(1, version), prog);
    reg_write(CtxBank[1] + CtxProgBaseLo, lo32(prog_addr(1, version)));
    reg_write(CtxBank[1] + CtxProgBaseHi, hi32(prog_addr(1, version)));
    reg_write(CtxBank[1] + CtxProgLen, prog.size());
    reg_write(CtxBank[1] + CtxArm, 32'h1);
  endtask

  // Polls until the draft reads parked; parked_at is the cycle after the read that saw it
  task automatic wait_draft_parked(int timeout, string what, output longint unsigned parked_at,
                                   output bit met);
    int state;
    int epoch;
    logic [31:0] raw;
    longint unsigned start = cycle;
    met = 1'b0;
    do begin
      ctx_status(1, state, epoch, raw);
      if (state == StateParked) begin
        met = 1'b1;
        parked_at = cycle;
        return;
      end
      wait_cycles(4);
    end while (cycle - start < timeout);
    parked_at = cycle;
    fail($sformatf("%s: draft not parked within %0d cycles, state %0d", what, timeout, state));
  endtask

  // The parked draft as it was at the park: state 4, the same epoch, FAULT_INFO and FAULT_ADDR,
  // and no token-history read since. Every history read carries context 0 at the port, and after
  // its prompt the target reads the history only for a relaunch, so while the target runs
  // without a fault every history read after the park is the draft's.
  task automatic check_still_parked(int epoch, logic [31:0] info, addr_t addr,
                                    longint unsigned parked_at, string what);
    int state;
    int seen;
    logic [31:0] raw;
    longint first;
    ctx_status(1, state, seen, raw);
    if (state != StateParked || seen != epoch) begin
      fail($sformatf(
           "%s: draft at state %0d epoch %0d, expected parked (4) at epoch %0d",
           what,
           state,
           seen,
           epoch
           ));
    end
    host.read_expect(CtxBank[1] + CtxFaultInfo, info, '1, RespOkay, {what, ": FAULT_INFO 1"});
    check_fault_addr(1, addr, what);
    first = first_history_read(parked_at);
    if (first >= 0) begin
      fail($sformatf(
           "%s: %0d token-history reads after the park (%0d answered with an error), the first at 0x%010h in cycle %0d, %0d cycles after the park was seen",
           what,
           history_reads(
               parked_at, 1'b0
           ),
           history_reads(
               parked_at, 1'b1
           ),
           read_log[first].addr,
           read_log[first].cycle,
           read_log[first].cycle - parked_at
           ));
    end
  endtask

  // The draft's fault at its park: a valid cause 10, and the epoch one past the fault's
  task automatic check_park_fault(logic [31:0] info, int epoch, string what);
    if (!info[31] || info[3:0] != CauseSlverr) begin
      fail($sformatf("%s: FAULT_INFO 1 0x%08h, expected a valid cause 10", what, info));
    end
    if (epoch != (int'(info[15:8]) + 1) % 256) begin
      fail($sformatf(
           "%s: parked draft at epoch %0d, expected one past the fault's epoch %0d",
           what,
           epoch,
           info[15:8]
           ));
    end
  endtask

  // Release of a park by the next START, from a stopped run
  task automatic check_park_released(string what);
    int state;
    int epoch;
    logic [31:0] raw;
    longint unsigned start;
    u_lpddr.clear_error_ranges();
    configure(ModeParallel, 1, prompt_len, 0, WindowSizeLog2);
    clear_irq();
    start_run();
    start = cycle;
    do begin
      ctx_status(1, state, epoch, raw);
      if (state != StateParked) break;
      wait_cycles(4);
    end while (cycle - start < 2000);
    if (state == StateParked) fail({what, ": draft still parked 2000 cycles after START"});
    else $display("%0d: %s: draft at state %0d after START", cycle, what, state);
    wait_generated(4, 40000, {what, " after START"});
    stop_and_finish(100000, {what, " after START"});
  endtask

  // Adaptive parallel decoding with every token-history read of entry 8 on (HIST_BASE + 32 up)
  // answered SLVERR, RETRY_BUDGET 0 in both contexts and the draft's KV_CAP_LOG2 at reset (W =
  // 48). In this mode the draft reads no committed entry, so nothing fails until a new draft
  // program armed at GENERATED 60 starts the history window at F = Lt - 48. The third failed
  // window read faults the draft with cause 10, which parks it. With IRQ_STATUS bit 2 cleared
  // and enabled alone, the draft must then read no history and fault no more for 3,000 cycles,
  // irq_o must stay low and the target must go on committing. STOP and the next START release
  // the park.
  task automatic test_history_window_slverr_park();
    instr_t prog[$];
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    addr_t fault_addr;
    logic [31:0] generated;
    logic [31:0] later;
    longint unsigned armed_at;
    longint unsigned parked_at;
    int depth = $urandom_range(3, 1);
    int prompt = $urandom_range(5, 1);
    int state;
    int epoch;
    int failed;
    int irq_high = 0;
    longint unsigned irq_first = 0;
    logic [31:0] raw;
    bit met;
    bit matched;
    string what = "history_window_slverr_park";
    configure(ModeParallel, depth, prompt, 0, WindowSizeLog2);
    reg_write(RegIrqEnable, 32'h1 << IrqFault1);
    program_handoff($urandom_range(MaxNops), prog);
    load_program(0, 0, prog, 0);
    program_handoff($urandom_range(MaxNops), prog);
    load_program(1, 0, prog, 0);
    u_lpddr.add_error_range(HistBase + 32, HistBase + (addr_t'(1) << WindowSizeLog2) * 4,
                            RespSlverr, 1'b1, 1'b0, 0);
    $display("%s: k %0d, PROMPT_LEN %0d", what, depth, prompt);
    start_run();
    wait_generated(WindowArmAt, 200000, what);
    check_no_fault(1, {what, " before the arm"});
    program_handoff($urandom_range(MaxNops), prog);
    armed_at = cycle;
    arm_draft_program(1, prog);

    // Fault of the window and park
    wait_draft_parked(20000, what, parked_at, met);
    if (!met) begin
      show_run_state(1, armed_at, what);
      stop_run(what);
      return;
    end
    reg_read(RegGenerated, generated);
    reg_read(CtxBank[1] + CtxFaultInfo, info);
    reg_read(CtxBank[1] + CtxFaultAddrLo, addr_lo);
    reg_read(CtxBank[1] + CtxFaultAddrHi, addr_hi);
    fault_addr = {addr_hi[7:0], addr_lo};
    ctx_status(1, state, epoch, raw);
    $display(
        "%0d: %s: parked %0d cycles after the arm at GENERATED %0d, FAULT_INFO 0x%08h, FAULT_ADDR 0x%010h, %0d failed history reads since the arm",
        cycle, what, parked_at - armed_at, generated, info, fault_addr, history_reads(
        armed_at, 1'b1));
    check_park_fault(info, epoch, what);
    failed  = 0;
    matched = 1'b0;
    foreach (read_log[i]) begin
      if (read_log[i].cycle >= armed_at && read_log[i].cycle < parked_at &&
          read_log[i].id.client == ClientHistory && read_log[i].done != 0 &&
          read_log[i].resp == RespSlverr) begin
        failed++;
        if (read_log[i].addr == fault_addr) matched = 1'b1;
      end
    end
    if (failed < int'(HistoryErrorsToFault)) begin
      fail($sformatf(
           "%s: %0d failed history reads between the arm and the park, expected %0d or more",
           what,
           failed,
           HistoryErrorsToFault
           ));
    end
    if (!matched) begin
      fail($sformatf("%s: FAULT_ADDR 0x%010h is no failed history read", what, fault_addr));
    end
    check_irq_bits((32'h1 << IrqFault1) | (32'h1 << IrqParked1), 32'h1E, what);
    host.read_expect(RegStatus, 32'h1 | (StateParked << 8), 32'h701, RespOkay, {
                     what, ": STATUS parked"});

    // IRQ_STATUS bit 2 cleared, then 3,000 cycles
    reg_write(RegIrqStatus, 32'h1 << IrqFault1);
    check_irq_bits(32'h1 << IrqParked1, 32'h1E, {what, " after the clear"});
    repeat (ParkedCycles) begin
      @(posedge clk);
      if (irq) begin
        if (irq_high == 0) irq_first = cycle;
        irq_high++;
      end
    end
    if (irq_high != 0) begin
      fail($sformatf(
           "%s: irq_o high in %0d of %0d cycles after IRQ_STATUS bit 2 was cleared, first in cycle %0d",
           what,
           irq_high,
           ParkedCycles,
           irq_first
           ));
    end
    check_irq_bits(32'h1 << IrqParked1, 32'h1E, {what, " after 3000 cycles"});
    check_still_parked(epoch, info, fault_addr, parked_at, {what, " after 3000 cycles"});
    if (irq) fail({what, ": irq_o high after 3000 cycles"});
    reg_read(RegGenerated, later);
    $display("%0d: %s: GENERATED %0d at the park and %0d after 3000 cycles", cycle, what,
             generated, later);
    if (later <= generated)
      fail($sformatf("%s: GENERATED stayed at %0d while parked", what, later));
    check_no_fault(0, what);
    show_run_state(1, parked_at, what);

    // STOP, then START releases the park
    stop_and_finish(100000, what);
    check_still_parked(epoch, info, fault_addr, parked_at, {what, " after STOP"});
    check_park_released(what);
  endtask

  // Adaptive parallel decoding with every token-history read answered OKAY and RETRY_BUDGET 0 in
  // both contexts. Each draft step loads one data word. At GENERATED 60 a new draft program is
  // armed and its load is held in memory, so the history window reads from F = Lt - 48 while the
  // load waits. An SLVERR on the draft's data word then faults and parks the draft. Once the load
  // is released the switch stays pending, and while 24 more tokens move F on, the parked draft
  // must make no token-history read.
  task automatic test_history_window_park_other();
    instr_t prog[$];
    instr_t next[$];
    logic [31:0] info;
    logic [31:0] generated;
    logic [31:0] released;
    longint unsigned armed_at;
    longint unsigned parked_at;
    longint index;
    int depth = $urandom_range(3, 1);
    int prompt = $urandom_range(5, 1);
    int state;
    int epoch;
    logic [31:0] raw;
    bit met;
    addr_t held_lo;
    addr_t held_hi;
    string what = "history_window_park_other";
    configure(ModeParallel, depth, prompt, 0, WindowSizeLog2);
    reg_write(RegIrqEnable, 32'h1 << IrqFault1);
    program_handoff($urandom_range(MaxNops), prog);
    load_program(0, 0, prog, 0);
    program_load_handoff(1, $urandom_range(MaxNops), prog);
    load_program(1, 0, prog, 0);
    $display("%s: k %0d, PROMPT_LEN %0d", what, depth, prompt);
    start_run();
    wait_generated(WindowArmAt, 400000, what);
    check_no_fault(1, {what, " before the arm"});

    // New program held in memory, then the draft's data word fails
    program_handoff($urandom_range(MaxNops), next);
    held_lo = prog_addr(1, 1);
    held_hi = held_lo + ((next.size() + 1) / 2) * 32;
    u_lpddr.add_hold_range(held_lo, held_hi, 1'b1, 1'b0);
    armed_at = cycle;
    arm_draft_program(1, next);
    wait_read(held_lo, held_hi, armed_at, 5000, {what, " program load"}, index, ClientProgram);
    if (index < 0) begin
      u_lpddr.release_hold_range(held_lo, held_hi);
      stop_run(what);
      return;
    end
    u_lpddr.add_error_range(src_addr(1, 0), src_addr(1, 0) + 32, RespSlverr, 1'b1, 1'b0, 0);
    wait_draft_parked(40000, what, parked_at, met);
    if (!met) begin
      u_lpddr.release_hold_range(held_lo, held_hi);
      show_run_state(1, armed_at, what);
      stop_run(what);
      return;
    end
    reg_read(CtxBank[1] + CtxFaultInfo, info);
    ctx_status(1, state, epoch, raw);
    reg_read(RegGenerated, generated);
    $display(
        "%0d: %s: parked %0d cycles after the arm at GENERATED %0d, FAULT_INFO 0x%08h, %0d history reads since the arm",
        cycle, what, parked_at - armed_at, generated, info, history_reads(armed_at, 1'b0));
    check_park_fault(info, epoch, what);
    check_fault_addr(1, src_addr(1, 0), what);
    check_irq_bits((32'h1 << IrqFault1) | (32'h1 << IrqParked1), 32'h1E, what);

    // Load released: its set becomes active while the draft is parked and the switch waits
    u_lpddr.release_hold_range(held_lo, held_hi);
    host.poll(CtxBank[1] + CtxArm, 32'h7, 32'h4, 5000, met);
    if (!met) fail({what, ": new draft program not loaded while parked"});
    reg_read(RegGenerated, released);
    wait_generated(released + WindowCommits, 40000, {what, " while parked"});
    reg_read(RegGenerated, generated);
    $display("%0d: %s: GENERATED %0d at the load and %0d at the end", cycle, what, released,
             generated);
    check_still_parked(epoch, info, src_addr(1, 0), parked_at, {what, " while parked"});
    check_no_fault(0, what);
    show_run_state(1, parked_at, what);
    stop_and_finish(100000, what);
    check_still_parked(epoch, info, src_addr(1, 0), parked_at, {what, " after STOP"});
  endtask

  // Main

  initial begin
    longint unsigned start;
    void'($value$plusargs("test=%s", test_name));
    trace = $test$plusargs("trace");
    fill_memory();
    start_host();
    start = cycle;
    case (test_name)
      "abort_host_draft": test_abort_host(1);
      "abort_host_target": test_abort_host(0);
      "axi_slverr_draft": test_axi_error(1, RespSlverr, 1);
      "axi_decerr_target": test_axi_error(0, RespDecerr, 1);
      "retry_park": test_axi_error(1, RespSlverr, 0);
      "sq01_epoch_alias": test_sq01();
      "sq02_write_drain": test_write_drain(1'b0);
      "sq03_stale_error": test_sq03_stale();
      "sq03_merge": test_sq03_merge();
      "sq04_prog_load": test_sq04(1'b0);
      "sq04_prog_load_error": test_sq04(1'b1);
      "sq05_store_load": test_sq05(1'b0);
      "sq05_store_slverr": test_sq05(1'b1);
      "sq06_abort_after_launch": test_sq06();
      "sq07_old_completions": test_sq07();
      "sq08_store_outstanding": test_write_drain(1'b1);
      "sq09_issue_sweep": test_sq09();
      "sq10_abort_at_end": test_sq10();
      "wdog_wait_counter": test_watchdog(1'b0);
      "wdog_no_complete": test_watchdog(1'b1);
      "abort_reg_access": test_abort_reg_access();
      "drain_after_abort": test_drain_after_abort();
      "fault_at_abort": test_fault_at_abort();
      "history_read_decerr_park": test_history_read_error(0);
      "history_read_decerr_retry": test_history_read_error(2);
      "history_read_recover": test_history_read_recover();
      "abort_budget0_target": test_abort_budget0_target();
      "abort_budget0_draft": test_abort_budget0_draft();
      "abort_budget0_idle": test_abort_budget0_idle();
      "abort_first_launch": test_abort_first_launch();
      "history_write_slverr": test_history_write_error();
      "history_window_slverr_park": test_history_window_slverr_park();
      "history_window_park_other": test_history_window_park_other();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (20) @(posedge clk);
    if (w_waiting.size() != 0) fail($sformatf("%0d W beats without an AW", w_waiting.size()));
    $display("%s: %0d cycles", test_name, cycle - start);
    end_test();
  end

endmodule
