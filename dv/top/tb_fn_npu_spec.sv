// Top-level speculative decoding runs of fn_npu, one scenario per run chosen by +scenario=NAME
`timescale 1ns / 1ps

module tb_fn_npu_spec;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  localparam int unsigned RetryBudget = 255;

  localparam longint unsigned DefaultWatchdog = 8_000_000;
  localparam string TbName = "tb_fn_npu_spec";

  string scenario = "none";

  function automatic string run_label();
    return {" in scenario ", scenario};
  endfunction

  `include "npu_tb_harness.svh"
  `include "npu_tb_case.svh"

  // Case

  int unsigned expected_committed;
  int unsigned expected_generated;
  int expected_run_counts[4];
  int unsigned prompt_len;
  addr_t target_streams_lo;
  addr_t target_streams_hi;
  addr_t kv_lo[4];
  addr_t kv_hi[4];
  addr_t nms_lo[4];
  addr_t nms_hi[4];
  addr_t nms_wo_lo[4][4];
  addr_t nms_wo_hi[4][4];
  int unsigned models = 0;
  int unsigned layers = 4;
  int unsigned heads = 8;
  addr_t lm_lo;
  addr_t lm_hi;

  // A later run of the same simulation may keep the memory that the runs before it left
  task automatic load_case(bit images = 1'b1);
    int fd;
    string key;
    bit ok;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    if (images) load_images();
    read_expected_counts(expected_committed, expected_generated, expected_run_counts, ok);
    if (!ok) return;
    prompt_len = expected_committed + 1 - expected_generated;
    fd = $fopen({case_dir, "/regions.txt"}, "r");
    if (fd == 0) begin
      fail("no regions.txt");
      return;
    end
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "streams": void'($fscanf(fd, "%h %h", target_streams_lo, target_streams_hi));
        "lm": void'($fscanf(fd, "%h %h", lm_lo, lm_hi));
        "shape": void'($fscanf(fd, "%d %d", layers, heads));
        "kv": begin
          void'($fscanf(fd, "%d %h %h", a, b, c));
          kv_lo[a] = b;
          kv_hi[a] = c;
          if (a + 1 > models) models = a + 1;
        end
        "nms": begin
          void'($fscanf(fd, "%d %h %h", a, b, c));
          nms_lo[a] = b;
          nms_hi[a] = c;
        end
        "nms_wo": begin
          longint unsigned layer;
          void'($fscanf(fd, "%d %d %h %h", a, layer, b, c));
          nms_wo_lo[a][layer] = b;
          nms_wo_hi[a][layer] = c;
        end
        default: fail({"unknown key in regions.txt: ", key});
      endcase
    end
    $fclose(fd);
    u_monitor.load_case(case_dir);
    load_draft_expect();
    load_settings();
    load_coupling();
  endtask

  // Arms the registers of a draft model written by the case generator (draft1.txt, draft2.txt)
  task automatic arm_draft(int number, output bit armed);
    logic [31:0] arm;
    bit ok;
    armed = 1'b0;
    host.read_value(CtxBank[1] + CtxArm, arm);
    if (arm[0]) return;
    write_draft_registers(number, ok);
    if (!ok) return;
    host.write_ok(CtxBank[1] + CtxArm, 32'h1);
    armed = 1'b1;
  endtask

  // Port activity that the scenarios wait for

  // The target's last append of a step (value ring of the last head in the last layer) has had
  // its response, so from here on the target writes nothing until its history write
  longint unsigned target_tail_at = 0;
  int target_tail_step = 0;
  int target_tail_id = -1;

  always @(posedge clk) begin
    if (rst_n && u_monitor.n_models != 0) begin
      addr_t last_ring;
      last_ring = u_monitor.m_kv_hi[0] - u_monitor.m_ring_bytes[0];
      if (lpw_req.aw_valid && lpw_rsp.aw_ready && lpw_req.aw.id.ctx == 1'b0 &&
          lpw_req.aw.id.client == ClientData && lpw_req.aw.addr >= last_ring &&
          lpw_req.aw.addr < u_monitor.m_kv_hi[0]) begin
        target_tail_id = int'(lpw_req.aw.id);
      end
      if (lpw_rsp.b_valid && lpw_req.b_ready && int'(lpw_rsp.b.id) == target_tail_id) begin
        target_tail_id   = -1;
        target_tail_step = u_monitor.step_of(0);
        target_tail_at   = cycle;
      end
    end
  end

  function automatic bit target_verifying();
    int id = u_monitor.step_of(0);
    return id != 0 && u_monitor.step_position(
        id
    ) >= int'(prompt_len) && u_monitor.step_tokens(
        id
    ) >= 2;
  endfunction

  function automatic bit draft_running();
    return u_monitor.step_of(1) != 0 && u_monitor.step_position(u_monitor.step_of(1)) >= 0;
  endfunction

  function automatic int draft_model();
    int id = u_monitor.step_of(1);
    return id == 0 ? 1 : u_monitor.st_model[id];
  endfunction

  // Run state and results

  bit done = 1'b0;
  bit abandoned = 1'b0;
  int unsigned faults[2] = '{0, 0};
  bit fault_expected[2] = '{1'b0, 1'b0};
  logic [31:0] fault_info[2];
  logic [31:0] squashes_seen = '0;
  bit restart_pending = 1'b0;
  int restart_step = 0;
  longint unsigned restart_seen_at = 0;
  int unsigned restarts_read = 0;
  int unsigned restart_worst = 0;
  int unsigned port_restarts = 0;
  longint port_restart_worst = -1;
  int unsigned hold_attempts = 0;
  int unsigned injected[2] = '{0, 0};
  int unsigned config_changes = 0;
  int unsigned switch_arms = 0;

  task automatic service_irq();
    logic [31:0] seen;
    logic [31:0] fault_addr;
    host.read_value(RegIrqStatus, seen);
    seen &= 32'h1F;
    if (seen == 0) return;
    host.write_ok(RegIrqStatus, seen);
    for (int c = 0; c < 2; c++) begin
      if (seen[IrqFault0+c]) begin
        faults[c]++;
        host.read_value(CtxBank[c] + CtxFaultInfo, fault_info[c]);
        host.read_value(CtxBank[c] + CtxFaultAddrLo, fault_addr);
        $display("%0d: fault of context %0d, FAULT_INFO 0x%08h, FAULT_ADDR_LO 0x%08h", cycle, c,
                 fault_info[c], fault_addr);
        if (!fault_expected[c])
          fail($sformatf("fault of context %0d, FAULT_INFO 0x%08h", c, fault_info[c]));
        else if (fault_info[c][3:0] != CauseSlverr) begin
          fail($sformatf("context %0d fault cause %0d, injected SLVERR", c, fault_info[c][3:0]));
        end
      end
      // A park ends the test here, as the run would go on without what it tests
      if (seen[IrqParked0+c]) begin
        fail($sformatf("context %0d parked", c));
        done = 1'b1;
        abandoned = 1'b1;
      end
    end
    if (seen[IrqDone]) done = 1'b1;
  endtask

  // Expected LAST_RESTART of the draft: from its abort, or from the last data write response of
  // the draft at the port before squash done, to the first issue of the restarted step
  longint unsigned edges = 0;
  longint unsigned origin_edge = 0;
  bit draft_draining = 1'b0;
  bit draft_restarting = 1'b0;
  int expected_restart = -1;
  longint unsigned abort_edge = 0;
  longint unsigned squash_done_edge = 0;
  bit origin_response = 1'b0;
  int restart_drain = -1;
  int restart_issue = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      draft_draining   = 1'b0;
      draft_restarting = 1'b0;
    end else begin
      if (draft_draining && lpw_rsp.b_valid && lpw_req.b_ready && lpw_rsp.b.id.ctx == 1'b1 &&
          lpw_rsp.b.id.client == ClientData) begin
        origin_edge = edges;
        origin_response = 1'b1;
      end
      if (u_dut.squash_done[1]) begin
        draft_draining   = 1'b0;
        squash_done_edge = edges;
      end
      if (u_dut.abort[1]) begin
        origin_edge = edges;
        abort_edge = edges;
        origin_response = 1'b0;
        draft_draining = 1'b1;
        draft_restarting = 1'b1;
      end
      if (draft_restarting && u_dut.first_issue[1]) begin
        expected_restart = int'(edges - origin_edge);
        draft_restarting = 1'b0;
        restart_drain = int'(squash_done_edge - abort_edge);
        restart_issue = int'(edges - abort_edge);
      end
    end
    edges++;
  end

  // LAST_RESTART of every squash, read once the restarted draft step has begun
  longint unsigned next_restart_check = 0;

  task automatic follow_restarts();
    logic [31:0] value;
    if (cycle < next_restart_check) return;
    next_restart_check = cycle + 256;
    if (restart_pending && u_monitor.step_of(
            1
        ) != restart_step && cycle > restart_seen_at + 200) begin
      host.read_value(RegLastRestart, value);
      restart_pending = 1'b0;
      restarts_read++;
      if (value > restart_worst) restart_worst = value;
      if (int'(value) != expected_restart) begin
        fail($sformatf(
             "LAST_RESTART %0d after squash %0d, expected %0d from the abort or last write response",
             value,
             squashes_seen,
             expected_restart
             ));
      end
      if (value > RestartBudget) begin
        fail($sformatf(
             "LAST_RESTART %0d cycles after squash %0d, over %0d (counted from the %s, squash done %0d and first issue %0d cycles after the abort)",
             value,
             squashes_seen,
             RestartBudget,
             origin_response ? "last write response" : "abort",
             restart_drain,
             restart_issue
             ));
      end
    end
    host.read_value(RegSquashes, value);
    if (value != squashes_seen) begin
      squashes_seen   = value;
      restart_pending = 1'b1;
      restart_step    = u_monitor.step_of(1);
      restart_seen_at = cycle;
    end
  endtask

  // Scenarios

  // Holds the write responses of the draft's value appends of head 0 from the target's last
  // append of a verify until the draft is seen squashing, then measures the restart at the
  // ports. Only one ring per layer is held, because held bursts take write IDs that the target
  // needs too.
  localparam int unsigned HoldLimit = 400_000;

  function automatic addr_t held_ring(int model, int layer);
    return u_monitor.m_kv_lo[model] + (layer * heads * 2 + 1) * u_monitor.m_ring_bytes[model];
  endfunction

  task automatic hold_appends(int model, bit hold);
    for (int l = 0; l < int'(layers); l++) begin
      addr_t lo = held_ring(model, l);
      addr_t hi = lo + u_monitor.m_ring_bytes[model];
      if (hold) u_lpddr.add_hold_range(lo, hi, 1'b0, 1'b1);
      else u_lpddr.release_hold_range(lo, hi);
    end
  endtask

  // The layer whose appends the draft has made is past its prefetch, so it is left alone
  task automatic hold_prefetch(int model, int skip, bit hold);
    for (int l = 0; l < int'(layers); l++) begin
      if (l == skip) continue;
      if (hold) u_nms.add_hold_range(nms_wo_lo[model][l], nms_wo_hi[model][l]);
      else u_nms.release_hold_range(nms_wo_lo[model][l], nms_wo_hi[model][l]);
    end
  endtask

  int draft_append_layer = -1;
  int draft_append_step = 0;

  always @(posedge clk) begin
    if (rst_n && lpw_req.aw_valid && lpw_rsp.aw_ready && lpw_req.aw.id.ctx == 1'b1 &&
        lpw_req.aw.id.client == ClientData) begin
      int model;
      model = draft_model();
      if (lpw_req.aw.addr >= u_monitor.m_kv_lo[model] &&
          lpw_req.aw.addr < u_monitor.m_kv_hi[model]) begin
        draft_append_layer = int'((lpw_req.aw.addr - u_monitor.m_kv_lo[model]) /
                                  u_monitor.m_ring_bytes[model] / (heads * 2));
        draft_append_step = u_monitor.step_of(1);
      end
    end
  end

  int hold_step = 0;

  task automatic hold_scenario();
    int model;
    int skip;
    longint unsigned nms_before;
    int step;
    int state;
    bit squashed;
    logic [31:0] status;
    logic [31:0] now;
    logic [31:0] generated;
    logic [31:0] generated_now;
    longint unsigned committed_at;
    longint unsigned start;
    longint unsigned released;
    longint last_response;
    if (target_tail_step == hold_step || !target_verifying() || !draft_running()) return;
    if (cycle > target_tail_at + 2000) return;
    hold_step = target_tail_step;
    model = draft_model();
    hold_attempts++;
    skip = draft_append_step == u_monitor.step_of(1) ? draft_append_layer : -1;
    hold_appends(model, 1'b1);
    nms_before = u_monitor.nms_bursts;
    host.read_value(CtxBank[1] + CtxStatus, status);
    host.read_value(RegGenerated, generated);
    start = cycle;
    committed_at = 0;
    squashed = 1'b0;
    while (!squashed && cycle - start < HoldLimit) begin
      host.read_value(CtxBank[1] + CtxStatus, now);
      state = int'(now[2:0]);
      if (now[15:8] != status[15:8] || state == StateSquashing) begin
        squashed = 1'b1;
        step = u_monitor.step_of(1);
      end else if (committed_at == 0) begin
        host.read_value(RegGenerated, generated_now);
        if (generated_now != generated) committed_at = cycle;
      end else if (cycle - committed_at > 5000) begin
        // The verify kept the draft, which now waits on its held writes
        break;
      end
    end
    $display(
        "%0d: hold %0d from %0d (draft step at %0d, layer %0d appended): %s, %0d KV writes and %0d of %0d NMS reads open",
        cycle, hold_attempts, start, u_monitor.step_position(step), skip,
        squashed ? "squash seen" : "no squash", u_monitor.outstanding_kv_writes(1),
        u_nms.outstanding(), u_monitor.nms_bursts - nms_before);
    repeat ($urandom_range(40)) @(posedge clk);
    released = cycle;
    hold_appends(model, 1'b0);
    if (!squashed) return;

    // First request of the restarted step against the last write response of the squashed one
    while (u_monitor.step_of(1) == step && cycle - released < 20_000) @(posedge clk);
    if (u_monitor.step_of(1) == step) return;
    last_response = u_monitor.step_previous_response(u_monitor.step_of(1));
    if (last_response >= longint'(released)) begin
      longint gap = u_monitor.step_start(u_monitor.step_of(1)) - last_response;
      port_restarts++;
      if (gap > port_restart_worst) port_restart_worst = gap;
      $display(
          "%0d: restarted draft step asks for its first data %0d cycles after the last write response",
          cycle, gap);
    end
  endtask

  // One SLVERR on a draft read or KV write while the target verifies, or on a target read while
  // the draft runs a step
  bit error_armed = 1'b0;

  task automatic error_scenario(string which);
    int model;
    if (error_armed) return;
    case (which)
      "draft_read": begin
        if (!target_verifying() || !draft_running()) return;
        model = draft_model();
        u_nms.add_error_range(nms_lo[model], nms_hi[model], RespSlverr, 1);
        fault_expected[1] = 1'b1;
      end
      "draft_write": begin
        if (!target_verifying() || !draft_running()) return;
        model = draft_model();
        u_lpddr.add_error_range(kv_lo[model], kv_hi[model], RespSlverr, 1'b0, 1'b1, 1);
        fault_expected[1] = 1'b1;
      end
      "target_read": begin
        if (!target_verifying() || !draft_running()) return;
        u_lpddr.add_error_range(target_streams_lo, target_streams_hi, RespSlverr, 1'b1, 1'b0, 1);
        fault_expected[0] = 1'b1;
      end
      default: fail({"unknown error scenario ", which});
    endcase
    error_armed = 1'b1;
    $display("%0d: SLVERR armed on the %s, target step at %0d, draft step at %0d", cycle, which,
             u_monitor.step_position(u_monitor.step_of(0)), u_monitor.step_position(
             u_monitor.step_of(1)));
  endtask

  // Random mode, depth and draft model between steps, and SLVERR on either context
  localparam int unsigned ErrorsPerContext = 2;
  // Cycles between changes, set smaller for cases of small models
  int unsigned change_min = 40_000;
  int unsigned change_max = 150_000;
  longint unsigned next_change = 0;
  int armed_draft = 1;
  int unsigned switches_at_arm = 0;

  function automatic bit switch_waiting();
    return switch_arms != 0 && u_monitor.switches == switches_at_arm;
  endfunction

  // With +tree, tree mode joins the random modes and every fourth configuration change writes a
  // random legal TREE_SHAPE instead. +tree_weighted also picks tree mode in half of the RUN_CFG
  // writes and gives each of them a new shape, so that the run sees trees of many shapes.
  bit tree_changes = 1'b0;
  bit tree_weighted = 1'b0;
  int unsigned shape_changes = 0;
  int unsigned tree_mode_writes = 0;

  function automatic logic [31:0] random_shape();
    logic [31:0] shape;
    int children[8];
    int n = $urandom_range(7, 1);
    shape = 32'(n);
    foreach (children[i]) children[i] = 0;
    children[0] = 1;
    for (int i = 2; i <= n; i++) begin
      int parent;
      do parent = $urandom_range(i - 1); while (children[parent] >= 4);
      children[parent]++;
      shape[4*i+:3] = 3'(parent);
    end
    return shape;
  endfunction

  // Launch regions for the monitor, which judges the reads of tree steps by them
  always @(posedge clk) begin
    if (rst_n && u_dut.launch_valid && u_dut.launch_ready)
      u_monitor.note_launch(int'(u_dut.launch.ctx), u_dut.launch.step);
  end

  task automatic random_scenario();
    int pick;
    bit armed;
    int model;
    if (cycle < next_change) return;
    next_change = cycle + $urandom_range(change_max, change_min);
    pick = $urandom_range(9);

    // Every fault reruns a step, so each context gets a few errors and then configuration changes
    if (pick >= 6 && injected[pick>=8?0 : 1] >= ErrorsPerContext) pick = 0;

    // The first change arms the other draft model, so that a switch reaches the ports early. A
    // weighted tree run enters tree mode at the second change.
    if (switch_arms == 0) pick = 4;
    else if (tree_weighted && tree_mode_writes == 0) pick = 0;
    else if (tree_weighted && u_monitor.switches == 0 && switch_arms < 4) begin
      // An arm taken at the draft's first launch shows no switch, so the weighted run arms again
      // until one is seen
      logic [31:0] arm;
      host.read_value(CtxBank[1] + CtxArm, arm);
      if (!arm[0]) pick = 4;
    end
    if (tree_changes && pick == 3) begin
      logic [31:0] shape = random_shape();
      host.write_ok(RegTreeShape, shape);
      host.read_expect(RegTreeShape, shape, '1, RespOkay, "TREE_SHAPE read back during the run");
      shape_changes++;
      $display("%0d: TREE_SHAPE 0x%08h", cycle, shape);
    end else if (pick < 4) begin
      // While an armed draft model has not reached the ports, only the modes that run the draft,
      // so that the switch is taken before the run ends
      int last = tree_changes ? 3 : 2;
      int mode = switch_waiting() ? $urandom_range(last, 1) : $urandom_range(last);
      int depth = $urandom_range(7, 1);
      if (tree_weighted && ($urandom_range(1) == 1 || tree_mode_writes == 0)) mode = 3;
      host.write_ok(RegRunCfg, mode | depth << 4);
      config_changes++;
      $display("%0d: RUN_CFG mode %0d depth %0d", cycle, mode, depth);

      if (mode == 3) tree_mode_writes++;
      if (mode == 3 && tree_weighted) begin
        logic [31:0] shape = random_shape();
        host.write_ok(RegTreeShape, shape);
        shape_changes++;
        $display("%0d: TREE_SHAPE 0x%08h", cycle, shape);
      end
    end else if (pick < 6) begin
      arm_draft(3 - armed_draft, armed);
      if (armed) begin
        armed_draft = 3 - armed_draft;
        switch_arms++;
        switches_at_arm = u_monitor.switches;
        $display("%0d: draft model %0d armed", cycle, armed_draft);
      end
    end else begin
      case (pick)
        6: begin
          model = draft_model();
          u_nms.add_error_range(nms_lo[model], nms_hi[model], RespSlverr, 1);
          injected[1]++;
        end
        7: begin
          model = draft_model();
          u_lpddr.add_error_range(kv_lo[model], kv_hi[model], RespSlverr, 1'b0, 1'b1, 1);
          injected[1]++;
        end
        8: begin
          u_lpddr.add_error_range(target_streams_lo, target_streams_hi, RespSlverr, 1'b1, 1'b0, 1);
          injected[0]++;
        end
        default: begin
          u_lpddr.add_error_range(kv_lo[0], kv_hi[0], RespSlverr, 1'b0, 1'b1, 1);
          injected[0]++;
        end
      endcase
      $display("%0d: SLVERR armed, choice %0d", cycle, pick);
    end
  endtask

  // Draft model expectations of draft.txt (gen_case.py --draft-expect): each draft model's next
  // token after every position, and the bytes its rings hold, when it runs over the target-only
  // stream from position 0. A draft step whose positions all hold committed or prompt tokens at
  // its start reads nothing else, so its appends must be these bytes.
  typedef struct {
    fn_pkg::word_t data;
    logic [31:0]   mask;
  } kv_word_t;
  bit draft_expect = 1'b0;
  int draft_next[int][int];
  kv_word_t draft_kv[addr_t];
  int expected_stream[$];
  int unsigned kv_bytes_checked[int];
  int unsigned kv_mismatches = 0;

  task automatic load_draft_expect();
    int fd;
    string key;
    string line;
    int model;
    int position;
    int token;
    addr_t addr;
    kv_word_t word;
    fd = $fopen({case_dir, "/draft.txt"}, "r");
    if (fd == 0) return;
    draft_expect = 1'b1;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "next") begin
        void'($fscanf(fd, "%d %d %d", model, position, token));
        draft_next[model][position] = token;
      end else if (key == "kv") begin
        void'($fscanf(fd, "%d %h %h %h", model, addr, word.data, word.mask));
        draft_kv[addr] = word;
      end else begin
        void'($fgets(line, fd));
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    while (fd != 0 && $fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "token") begin
        void'($fscanf(fd, "%d", token));
        expected_stream.push_back(token);
      end else begin
        void'($fgets(line, fd));
      end
    end
    if (fd != 0) $fclose(fd);
    $display("draft.txt: next tokens of %0d models, %0d KV words", draft_next.num(),
             draft_kv.num());
  endtask

  // A draft step whose positions hold prompt or committed tokens when it starts, with floor 0.
  // A commit's history write has its response before the commit, so the history written by the
  // step's start is committed.
  function automatic bit history_fed(int id);
    int known;
    if (!u_monitor.st_final.exists(id) || !u_monitor.st_final[id]) return 1'b0;
    if (u_monitor.st_ctx[id] != 1 || u_monitor.st_floor[id] != 0) return 1'b0;
    known = u_monitor.st_hist[id] > int'(prompt_len) - 1 ? u_monitor.st_hist[id] :
        int'(prompt_len) - 1;
    return u_monitor.st_p[id] + u_monitor.st_n[id] - 1 <= known;
  endfunction

  typedef struct {
    int ctx;
    int step;
    addr_t addr;
    int beats;
  } kv_aw_t;
  kv_aw_t kv_aw_new[$];
  kv_aw_t kv_aw_q[$];
  lp_w_t kv_w_q[$];
  int kv_beat = 0;

  function automatic void check_kv_beat(kv_aw_t aw, addr_t addr, lp_w_t beat);
    if (aw.ctx != 1 || aw.step == 0 || u_monitor.model_of_address(addr) < 0) return;
    if (!history_fed(aw.step)) return;
    for (int b = 0; b < 32; b++) begin
      if (!beat.strb[b]) continue;
      if (!draft_kv.exists(addr) || !draft_kv[addr].mask[b]) begin
        kv_mismatches++;
        if (kv_mismatches <= 5) begin
          fail($sformatf(
               "draft step %0d at %0d appends byte 0x%010h, which the model holds no entry for",
               aw.step,
               u_monitor.st_p[aw.step],
               addr + b
               ));
        end
      end else if (beat.data[b*8+:8] !== draft_kv[addr].data[b*8+:8]) begin
        kv_mismatches++;
        if (kv_mismatches <= 5) begin
          fail($sformatf(
               "draft step %0d at %0d (positions fed from the history) appends 0x%02h at 0x%010h, the model 0x%02h",
               aw.step,
               u_monitor.st_p[aw.step],
               beat.data[b*8+:8],
               addr + b,
               draft_kv[addr].data[b*8+:8]
               ));
        end
      end else begin
        if (!kv_bytes_checked.exists(aw.step)) kv_bytes_checked[aw.step] = 0;
        kv_bytes_checked[aw.step]++;
      end
    end
  endfunction

  // Handshakes are taken at the edge and judged at the falling edge, once the monitor has
  // given the write its step
  always @(posedge clk) begin
    if (!rst_n) begin
      kv_aw_new.delete();
      kv_aw_q.delete();
      kv_w_q.delete();
      kv_beat = 0;
    end else if (draft_expect) begin
      if (lpw_req.aw_valid && lpw_rsp.aw_ready) begin
        kv_aw_t aw;
        aw.ctx   = int'(lpw_req.aw.id.ctx);
        aw.step  = 0;
        aw.addr  = lpw_req.aw.id.client == ClientData ? lpw_req.aw.addr : '0;
        aw.beats = int'(lpw_req.aw.len) + 1;
        kv_aw_new.push_back(aw);
      end
      if (lpw_req.w_valid && lpw_rsp.w_ready) kv_w_q.push_back(lpw_req.w);
    end
  end

  always @(negedge clk) begin
    if (rst_n && draft_expect) begin
      while (kv_aw_new.size() != 0) begin
        kv_aw_t aw;
        aw = kv_aw_new.pop_front();
        aw.step = u_monitor.step_of(aw.ctx);
        kv_aw_q.push_back(aw);
      end
      while (kv_aw_q.size() != 0 && kv_w_q.size() != 0) begin
        lp_w_t beat;
        beat = kv_w_q.pop_front();
        if (kv_aw_q[0].addr != '0) check_kv_beat(kv_aw_q[0], kv_aw_q[0].addr + kv_beat * 32, beat);
        kv_beat++;
        if (kv_beat == kv_aw_q[0].beats) begin
          kv_beat = 0;
          void'(kv_aw_q.pop_front());
        end
      end
    end
  end

  // Rejection at position 0 while the draft has codebook reads and KV writes in flight. When a
  // verify starts, the write responses of the draft's value append of its last head are held in
  // every layer, and the NMS data of the attention output matrices of the layers whose appends
  // the draft's step has not made. The attention of the last head waits for its append, and
  // the queues then hold few enough instructions that decode reaches the DLOAD of the output
  // matrix, whose reads stay open. Its MATMUL waits behind the attention in the CMP queue, so
  // the tensor engine stays free for the verify. The squash request of the rejection is checked
  // for open draft reads and writes at its cycle. The append is let go a few cycles later, and
  // the held NMS data of the squashed step returns while the restarted step loads its own
  // codebooks.
  localparam int unsigned Reject0NmsLimit = 350_000;
  localparam int unsigned Reject0NmsReturn = 2000;

  typedef struct {
    longint unsigned squash_at;
    int nms_open;
    int writes_open;
    int target_step;
    int position;
    int verify_tokens;
    int squashed;
    int restarted;
    longint restart_issue;
    int model;
    bit run_ended;
  } reject0_t;
  reject0_t reject0_seen[$];
  int unsigned reject0_attempts = 0;
  int unsigned reject0_hits = 0;

  // With +squash_fault, the draft's held NMS bursts that have not started answer SLVERR from the
  // cycle of each squash request, so their errors arrive with the squashed epoch
  bit squash_fault = 1'b0;
  int unsigned squash_faults_caused = 0;
  int unsigned squash_fault_squashes = 0;
  int reject0_verify = 0;
  bit reject0_watch = 1'b0;
  bit reject0_squash = 1'b0;
  reject0_t reject0_now;
  bit reject0_hit_pulse = 1'b0;

  function automatic addr_t last_head_ring(int model, int layer);
    return u_monitor.m_kv_lo[model] +
        ((layer * heads + heads - 1) * 2 + 1) * u_monitor.m_ring_bytes[model];
  endfunction

  task automatic hold_last_appends(int model, bit hold);
    for (int l = 0; l < int'(layers); l++) begin
      addr_t lo = last_head_ring(model, l);
      addr_t hi = lo + u_monitor.m_ring_bytes[model];
      if (hold) u_lpddr.add_hold_range(lo, hi, 1'b0, 1'b1);
      else u_lpddr.release_hold_range(lo, hi);
    end
  endtask

  // NMS bursts of the draft models open at the ports
  function automatic int draft_nms_open();
    int count = 0;
    for (int m = 1; m < int'(models); m++)
    count += u_monitor.nms_outstanding_in(nms_lo[m], nms_hi[m]);
    return count;
  endfunction

  // Sampled in the middle of the cycle of the squash request, after the edge's handshakes
  always @(negedge clk) begin
    reject0_hit_pulse = 1'b0;
    if (rst_n && reject0_watch && !reject0_squash && u_dut.squash_req[1]) begin
      int t;
      reject0_squash = 1'b1;
      t = u_monitor.step_of(0);
      reject0_now.squash_at = cycle;
      reject0_now.nms_open = draft_nms_open();
      reject0_now.writes_open = u_monitor.outstanding_writes(1);
      reject0_now.target_step = t;
      reject0_now.position = u_monitor.step_position(t);
      reject0_now.verify_tokens = u_monitor.step_tokens(t);
      reject0_now.squashed = u_monitor.step_of(1);
      reject0_now.restarted = 0;
      reject0_now.restart_issue = -1;
      reject0_now.model = draft_model();
      reject0_now.run_ended = 1'b0;
      reject0_hit_pulse = reject0_now.nms_open != 0 && reject0_now.writes_open != 0;
      if (squash_fault) begin
        int unsigned failed;
        failed = 0;
        for (int m = 1; m < int'(models); m++)
        failed += u_nms.fail_held(nms_lo[m], nms_hi[m], RespSlverr);
        squash_faults_caused += failed;
        if (failed != 0) squash_fault_squashes++;
      end
    end
  end

  cp_reject_pos0_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) reject0_hit_pulse);

  // First issue of the draft after the squash, one cycle before its pulse
  longint draft_first_issue_at = -1;
  always @(posedge clk) begin
    if (rst_n && u_dut.first_issue[1]) draft_first_issue_at = longint'(cycle) - 1;
  end

  task automatic reject0_scenario();
    int model;
    int skip;
    int t;
    longint unsigned start;
    longint unsigned released;
    longint issue_before;
    longint last_response;
    bit nms_held;
    if (!target_verifying() || !draft_running()) return;
    t = u_monitor.step_of(0);
    if (t == reject0_verify) return;
    reject0_verify = t;
    model = draft_model();
    skip = draft_append_step == u_monitor.step_of(1) ? draft_append_layer : -1;
    reject0_attempts++;
    hold_last_appends(model, 1'b1);
    hold_prefetch(model, skip, 1'b1);
    nms_held = 1'b1;
    reject0_squash = 1'b0;
    reject0_watch = 1'b1;
    start = cycle;

    // The squash of the verify's commit, or the next target step without one
    while (!reject0_squash && !done && u_monitor.step_of(
        0
    ) == t && cycle - start < HoldLimit) begin
      if (irq === 1'b1) service_irq();
      if (nms_held && cycle - start > Reject0NmsLimit) begin
        hold_prefetch(model, skip, 1'b0);
        nms_held = 1'b0;
      end
      repeat (4) @(posedge clk);
    end
    reject0_watch = 1'b0;
    $display(
        "%0d: reject0 hold %0d from %0d (draft step %0d at %0d, layer %0d appended): %s, %0d KV writes and %0d NMS reads of the draft open",
        cycle, reject0_attempts, start, u_monitor.step_of(1), u_monitor.step_position(
        u_monitor.step_of(1)), skip, reject0_squash ? "squash request" : "no squash",
        reject0_now.writes_open, reject0_now.nms_open);
    if (!reject0_squash) begin
      if (nms_held) hold_prefetch(model, skip, 1'b0);
      hold_last_appends(model, 1'b0);
      return;
    end

    // The held append drains the squashed step
    repeat ($urandom_range(40)) @(posedge clk);
    released = cycle;
    hold_last_appends(model, 1'b0);
    issue_before = draft_first_issue_at;
    while (u_monitor.step_of(
        1
    ) == reject0_now.squashed && !done && cycle - released < 20_000) begin
      if (irq === 1'b1) service_irq();
      @(posedge clk);
    end
    reject0_now.run_ended = done;
    if (u_monitor.step_of(1) != reject0_now.squashed) begin
      reject0_now.restarted = u_monitor.step_of(1);
      if (draft_first_issue_at != issue_before) reject0_now.restart_issue = draft_first_issue_at;
    end

    // The squashed step's codebook reads return while the restarted step reads its own
    repeat ($urandom_range(Reject0NmsReturn)) @(posedge clk);
    if (nms_held) hold_prefetch(model, skip, 1'b0);

    if (reject0_now.restarted != 0) begin
      last_response = u_monitor.step_previous_response(reject0_now.restarted);
      if (last_response >= longint'(released)) begin
        longint gap = u_monitor.step_start(reject0_now.restarted) - last_response;
        port_restarts++;
        if (gap > port_restart_worst) port_restart_worst = gap;
        $display(
            "%0d: restarted draft step %0d asks for its first data %0d cycles after the last write response",
            cycle, reject0_now.restarted, gap);
      end
    end
    if (reject0_now.nms_open != 0 && reject0_now.writes_open != 0) reject0_hits++;
    reject0_seen.push_back(reject0_now);
  endtask

  // After the run: each squash with reads and writes open was a rejection at position 0 of a
  // parallel verify, and its restarted step is checked against the model
  task automatic reject0_results();
    int checked = 0;
    int tokens_checked_here = 0;
    foreach (reject0_seen[i]) begin
      reject0_t r = reject0_seen[i];
      int next_step;
      int p;
      longint last_write;
      if (r.nms_open == 0 || r.writes_open == 0) continue;
      if (r.verify_tokens < 2) begin
        fail($sformatf(
             "squash at %0d: target step %0d is no verify (%0d tokens)",
             r.squash_at,
             r.target_step,
             r.verify_tokens
             ));
        continue;
      end
      if (r.restarted == 0) begin
        // The commit of the last token ends the run, which restarts nothing
        if (r.run_ended) begin
          $display(
              "reject0: squash at %0d with %0d NMS reads and %0d writes of the draft open, verify at %0d, the run's last commit",
              r.squash_at, r.nms_open, r.writes_open, r.position);
        end else begin
          fail($sformatf("squash at %0d: no restarted draft step", r.squash_at));
        end
        continue;
      end
      p = u_monitor.step_position(r.restarted);
      // The verify at P kept no draft token, so Lt is P + 1 and the draft restarts there
      if (p != r.position + 1) begin
        fail($sformatf(
             "squash at %0d: verify at %0d, restarted draft step at %0d, not %0d (rejection at position 0)",
             r.squash_at,
             r.position,
             p,
             r.position + 1
             ));
        continue;
      end

      // No write of the squashed step on the port once the restarted step has issued
      last_write = u_monitor.step_last_write(r.squashed);
      if (r.restart_issue < 0) begin
        fail($sformatf("squash at %0d: first issue of the restarted step not seen", r.squash_at));
      end else if (last_write >= r.restart_issue) begin
        fail($sformatf(
             "squash at %0d: write of squashed step %0d taken at %0d, restarted step issued at %0d",
             r.squash_at,
             r.squashed,
             last_write,
             r.restart_issue
             ));
      end

      // The restarted step drafts from the committed token and uses only its own codebooks: its
      // appends are the model's and the next draft step takes the model's draft token
      if (!draft_expect) begin
        fail("no draft.txt, so the restarted step is not checked against the model");
        continue;
      end
      if (p >= expected_stream.size() || u_monitor.step_token(
              r.restarted
          ) != expected_stream[p]) begin
        fail($sformatf(
             "restarted draft step %0d at %0d takes token %0d, the committed token is %0d",
             r.restarted,
             p,
             u_monitor.step_token(
                 r.restarted
             ),
             p < expected_stream.size() ? expected_stream[p] : -1
             ));
      end
      if (!kv_bytes_checked.exists(r.restarted) || kv_bytes_checked[r.restarted] == 0) begin
        fail($sformatf(
             "restarted draft step %0d at %0d has no appends checked against the model",
             r.restarted,
             p
             ));
      end
      next_step = 0;
      for (int id = r.restarted + 1; id < u_monitor.next_step; id++) begin
        if (u_monitor.st_ctx[id] == 1) begin
          next_step = id;
          break;
        end
      end
      if (next_step != 0 && u_monitor.step_position(
              next_step
          ) == p + 1 && u_monitor.step_tokens(
              next_step
          ) == 1) begin
        int want = draft_next[r.model].exists(p) ? draft_next[r.model][p] : -1;
        tokens_checked_here++;
        if (u_monitor.step_token(next_step) != want) begin
          fail($sformatf(
               "restarted draft step %0d at %0d drafts token %0d (seen in step %0d), the model %0d",
               r.restarted,
               p,
               u_monitor.step_token(
                   next_step
               ),
               next_step,
               want
               ));
        end
      end
      checked++;
      $display(
          "reject0: squash at %0d with %0d NMS reads and %0d writes of the draft open, verify at %0d, restarted step %0d at %0d issued at %0d, %0d bytes appended as the model",
          r.squash_at, r.nms_open, r.writes_open, r.position, r.restarted, p, r.restart_issue,
          kv_bytes_checked.exists(r.restarted) ? kv_bytes_checked[r.restarted] : 0);
    end
    $display(
        "MEASURE reject0 %0d holds, %0d squashes seen, %0d with reads and writes open, %0d checked, %0d draft tokens of restarted steps checked",
        reject0_attempts, reject0_seen.size(), reject0_hits, checked, tokens_checked_here);
    if (reject0_hits == 0) begin
      fail($sformatf(
           "no squash request found NMS reads and KV writes of the draft open in %0d holds",
           reject0_attempts
           ));
    end else if (checked == 0) begin
      fail("no squash with reads and writes open was checked");
    end
    if (tokens_checked_here == 0)
      fail("no draft token of a restarted step checked against the model");
  endtask

  // A draft program switch armed after START, at a set distance from the draft's first launch:
  // the ARM write takes effect that many cycles after the launch (negative before it). Each
  // distance of +offsets is a run from reset whose first launch runs the run's own program while
  // the new one loads, and whose next draft step runs the new program. The last distance's run
  // goes on to the end and is checked as every run. The launch is found from the cycle of START
  // with the memory model's random latencies, backpressure and refresh off until it, and the
  // distance is corrected over a few tries.
  localparam int unsigned SwitchTries = 8;
  localparam int unsigned SwitchStepLimit = 400_000;

  longint switch_start_aw = -1;
  longint switch_arm_aw = -1;
  longint switch_launch = -1;
  longint switch_load_done = -1;
  int unsigned switch_runs = 0;
  int switch_first_id = 0;
  int unsigned switch_base_switches = 0;

  // Events of tb_fn_npu_load_restart's placements
  longint load_start_at = -1;
  longint load_done_at = -1;
  longint load_hist_aw_at = -1;
  longint load_squash_at = -1;
  bit load_squash_pending = 1'b0;
  longint load_commit_at = -1;

  // Register port, launch and load events in one block, so their cycles compare exactly. A block
  // of its own would move the random seeds of every process declared after it.
  always @(posedge clk) begin
    if (rst_n && scenario == "load_restart") begin
      if (u_dut.prog_load_valid[1] && u_dut.prog_load_ready[1]) load_start_at = longint'(cycle);
      if (u_dut.prog_load_done[1]) load_done_at = longint'(cycle);
      if (lpw_req.aw_valid && lpw_rsp.aw_ready && lpw_req.aw.id.client == ClientHistory) begin
        load_hist_aw_at = longint'(cycle);
      end
      if (u_dut.squash_req[1]) begin
        load_squash_at = longint'(cycle);
        load_squash_pending = u_dut.u_spec.draft_state.switch_pending;
      end
      if (u_dut.token_commit) load_commit_at = longint'(cycle);
    end
    if (rst_n) begin
      if (lite.req.aw_valid && lite.rsp.aw_ready) begin
        if (lite.req.aw.addr == RegRunCtrl && lite.req.w.data[0]) switch_start_aw = longint'(cycle);
        if (lite.req.aw.addr == CtxBank[1] + CtxArm) switch_arm_aw = longint'(cycle);
      end
      if (u_dut.launch_valid && u_dut.launch_ready && u_dut.launch.ctx == 1'b1 &&
          switch_launch < 0 && switch_start_aw >= 0) begin
        switch_launch = longint'(cycle);
      end
      if (u_dut.prog_load_done[1]) switch_load_done = longint'(cycle);
    end
  end

  task automatic reset_dut();
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    u_monitor.forget_steps();
    u_monitor.new_run();
    u_monitor.tokens_checked = 0;
    done = 1'b0;
  endtask

  task automatic steady_timing(bit steady);
    host.ready_stall_pct = steady ? 0 : 30;
    u_lpddr.set_latency(u_lpddr.MeanLatency, steady ? 0 : u_lpddr.LatencySpread);
    u_lpddr.set_backpressure(steady ? 0 : u_lpddr.BackpressurePct);
    if (steady) u_lpddr.set_refresh(0, 0);
    else u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    u_lpddr.reorder = !steady;
    u_lpddr.interleave = !steady;
  endtask

  // One run up to the draft's first launch with the ARM d cycles after the START write
  task automatic switch_try(int d, bit first, output longint distance);
    longint unsigned wait_start;
    bit written;
    if (!first) begin
      reset_dut();
      apply_host_writes("host.txt");
      for (int c = 0; c < 2; c++) host.write_ok(CtxBank[c] + CtxRetryBudget, RetryBudget);
    end
    // Shadow registers of draft model 2, written without ARM
    write_draft_registers(2, written);
    host.write_ok(RegIrqEnable, 32'h1F);
    steady_timing(1'b1);
    switch_start_aw = -1;
    switch_arm_aw = -1;
    switch_launch = -1;
    switch_load_done = -1;
    switch_first_id = u_monitor.next_step;
    @(posedge clk);
    host.write_ok(RegRunCtrl, 32'h1);
    while (longint'(cycle) < switch_start_aw + d) @(posedge clk);
    host.write_ok(CtxBank[1] + CtxArm, 32'h1);
    wait_start = cycle;
    while (switch_launch < 0 && cycle - wait_start < 20_000) @(posedge clk);
    steady_timing(1'b0);
    // The ARM write takes effect in the cycle after its handshake
    distance = switch_arm_aw + 1 - switch_launch;
    $display(
        "%0d: switch try: ARM %0d cycles after START, takes effect %0d cycles %s the draft's first launch",
        cycle, d, distance < 0 ? -distance : distance, distance < 0 ? "before" : "after");
    if (switch_launch < 0) fail("the draft never launched");
  endtask

  function automatic int draft_steps_since(int first);
    int count = 0;
    for (int id = first; id < u_monitor.next_step; id++) if (u_monitor.st_ctx[id] == 1) count++;
    return count;
  endfunction

  task automatic switch_scenario();
    int offsets[$];
    string text;
    int d = 200;
    if ($value$plusargs("offsets=%s", text)) begin
      int value = 0;
      int sign = 1;
      bit any = 1'b0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          if (any) offsets.push_back(sign * value);
          value = 0;
          sign  = 1;
          any   = 1'b0;
        end else if (text[i] == "-") sign = -1;
        else begin
          value = value * 10 + (text[i] - "0");
          any   = 1'b1;
        end
      end
    end
    if (offsets.size() == 0) offsets.push_back(0);
    foreach (offsets[o]) begin
      longint distance = 0;
      bit hit = 1'b0;
      for (int t = 0; t < int'(SwitchTries) && !hit; t++) begin
        switch_try(d, o == 0 && t == 0, distance);
        if (errors != 0) return;
        hit = distance == offsets[o];
        if (!hit) d += offsets[o] - int'(distance);
        if (d < 0) d = 0;
      end
      if (!hit) begin
        fail($sformatf("ARM never took effect %0d cycles from the draft's first launch", offsets[o]
             ));
        return;
      end
      switch_runs++;
      if (offsets[o] < 0 && switch_load_done >= 0 && switch_load_done <= switch_launch) begin
        fail($sformatf(
             "the new program loaded at %0d, before the launch at %0d",
             switch_load_done,
             switch_launch
             ));
      end

      // The first draft step runs the run's own model. In the last run the next draft step runs
      // the new model; in the others the armed set is seen waiting for that launch once the new
      // program has loaded, and the run ends there.
      switch_base_switches = u_monitor.switches;
      while (!done && draft_steps_since(
          switch_first_id
      ) < (o == offsets.size() - 1 ? 2 : 1) && cycle - switch_launch < SwitchStepLimit) begin
        if (irq === 1'b1) service_irq();
        repeat (8) @(posedge clk);
      end
      while (switch_load_done < 0 && cycle - switch_launch < SwitchStepLimit) @(posedge clk);
      repeat (200) @(posedge clk);
      begin
        int ids[$];
        logic [31:0] value;
        for (int id = switch_first_id; id < u_monitor.next_step; id++) begin
          if (u_monitor.st_ctx[id] == 1) ids.push_back(id);
        end
        if (ids.size() == 0 || u_monitor.st_model[ids[0]] != 1) begin
          fail($sformatf(
               "ARM %0d cycles from the first launch: the first draft step runs model %0d, expected 1",
               offsets[o],
               ids.size() == 0 ? -1 : u_monitor.st_model[ids[0]]
               ));
        end
        host.read_value(CtxBank[1] + CtxFaultInfo, value);
        if (value[31])
          fail($sformatf(
               "ARM %0d cycles from the first launch: FAULT_INFO of the draft 0x%08h",
               offsets[o],
               value
               ));
        if (o != offsets.size() - 1) begin
          if (switch_load_done < 0) fail("the new draft program never loaded");
          host.read_value(CtxBank[1] + CtxArm, value);
          if (ids.size() == 1 && value[1:0] != 2'b01) begin
            fail($sformatf(
                 "ARM %0d cycles from the first launch: ARM reads 0x%0h after the load, expected the set pending for the next launch",
                 offsets[o],
                 value
                 ));
          end
          $display(
              "%0d: ARM %0d cycles from the draft's first launch: model 1 in step %0d, new program loaded at %0d and pending",
              cycle, offsets[o], ids.size() == 0 ? 0 : ids[0], switch_load_done);
        end else if (ids.size() < 2 || u_monitor.st_model[ids[1]] != 2) begin
          fail($sformatf(
               "ARM %0d cycles from the first launch: the second draft step runs model %0d, expected 2",
               offsets[o],
               ids.size() < 2 ? -1 : u_monitor.st_model[ids[1]]
               ));
        end else begin
          $display(
              "%0d: ARM %0d cycles from the draft's first launch: model 1 in step %0d, then model 2 in step %0d",
              cycle, offsets[o], ids[0], ids[1]);
        end
      end
      if (faults[0] + faults[1] != 0) return;
    end
  endtask

  // Register writes during a layer: small step programs of LAYER, two loads, two copies and a
  // store per layer, whose stored words show the layer size and KV base each layer used

  localparam addr_t ProgBase = 40'h00_0010_0000;
  localparam addr_t HistBase = 40'h00_0020_0000;
  localparam addr_t SourceBase = 40'h00_0100_0000;
  localparam addr_t SourceCtxStride = 40'h00_0080_0000;
  localparam addr_t AreaBase = 40'h00_0200_0000;
  localparam addr_t AreaCtxStride = 40'h00_0100_0000;
  localparam addr_t AreaStride = 40'h00_0001_0000;
  localparam addr_t LayerBytes = 40'h800;
  localparam addr_t BackgroundOffset = 40'h8000;
  localparam addr_t NewProgramOffset = 40'h8000;
  localparam int unsigned LayerWords = 64;
  localparam int unsigned TargetLayers = 12;
  localparam int unsigned OldDraftLayers = 4;
  localparam int unsigned NewDraftLayers = 3;
  localparam int unsigned TbCtx[2] = '{'h1000, 'h3000};

  function automatic addr_t source_base(int c);
    return SourceBase + c * SourceCtxStride;
  endfunction

  function automatic addr_t area(int c, int g);
    return AreaBase + c * AreaCtxStride + g * AreaStride;
  endfunction

  // Normal FP32 values, so a copy moves them unchanged whatever the flush rules
  function automatic fn_pkg::word_t pattern(addr_t addr);
    fn_pkg::word_t word;
    for (int lane = 0; lane < 8; lane++) begin
      word[lane*32+:32] = 32'h3F00_0000 | ((addr[31:5] * 8 + lane) & 32'h007F_FFFF);
    end
    return word;
  endfunction

  `include "npu_tb_program.svh"

  function automatic fn_pkg::instr_t move(fn_pkg::opcode_e op, int base, logic [31:0] offset,
                                          int tb, logic [3:0] wait_mask, logic [3:0] signal_mask);
    fn_pkg::move_ops_t ops;
    ops = '0;
    ops.base = 4'(base);
    ops.offset = offset;
    ops.tb_addr = fn_pkg::tb_addr_t'(tb);
    ops.row_words = 12'(LayerWords);
    ops.rows = 12'd1;
    return instr(op, wait_mask, signal_mask, ops);
  endfunction

  // A copy of FP32 rows whose length is an immediate or a layer size register
  function automatic fn_pkg::instr_t copy(int from, int to, bit indirect, int length,
                                          logic [3:0] wait_mask, logic [3:0] signal_mask);
    fn_pkg::vector_ops_t ops;
    ops = '0;
    ops.func = fn_pkg::VecCopy;
    ops.src_a = fn_pkg::tb_addr_t'(from);
    // Unused by COPY, and kept inside the window so the program does not lean on that
    ops.src_b = fn_pkg::tb_addr_t'(from);
    ops.dest = fn_pkg::tb_addr_t'(to);
    ops.length.indirect = indirect;
    ops.length.value = fn_pkg::size_t'(length);
    ops.elem = fn_pkg::ElemFp32;
    return instr(fn_pkg::OpVector, wait_mask, signal_mask, ops);
  endfunction

  // Per layer: background and source loads, the background copied whole, then the source over
  // it for LSIZE0 rows, and the result stored at br1 + store_offset + layer x 2 KB. Each store
  // lets the next layer load, so no counter runs past two.
  function automatic void layer_program(int c, int layers, logic [31:0] store_offset,
                                        ref fn_pkg::instr_t prog[$]);
    prog.delete();
    for (int l = 0; l < layers; l++) begin
      int tb = TbCtx[c] + l * 'h100;
      prog.push_back(instr(fn_pkg::OpLayer, 4'h0, 4'h0, '0));
      prog.push_back(move(
                     fn_pkg::OpLoad2d,
                     2,
                     32'(BackgroundOffset + l * LayerBytes),
                     tb,
                     l == 0 ? 4'h0 : MaskSt,
                     MaskCmp
                     ));
      prog.push_back(move(fn_pkg::OpLoad2d, 2, 32'(l * LayerBytes), tb + 'h40, 4'h0, MaskCmp));
      prog.push_back(copy(tb, tb + 'h80, 1'b0, LayerWords, MaskLd, 4'h0));
      prog.push_back(copy(tb + 'h40, tb + 'h80, 1'b1, 0, MaskLd, MaskSt));
      prog.push_back(move(
                     fn_pkg::OpStore2d,
                     1,
                     store_offset + 32'(l * LayerBytes),
                     tb + 'h80,
                     MaskCmp,
                     l == layers - 1 ? 4'h0 : MaskLd
                     ));
    end
    prog.push_back(instr(fn_pkg::OpHandoff, 4'h0, 4'h0, '0));
    prog.push_back(instr(fn_pkg::OpEnd, 4'h0, 4'h0, '0));
  endfunction

  // Stored words at the ports: which step, area, program and size each layer used
  typedef struct {
    int ctx;
    int area;
    bit new_program;
    int layers;
    longint unsigned first_aw;
    longint unsigned last_aw;
    logic [LayerWords-1:0] copied[16];
    bit seen[16];
  } store_step_t;
  store_step_t store_steps[$];
  int open_step[2] = '{-1, -1};
  typedef struct {
    int ctx;
    addr_t addr;
    int beats;
  } store_aw_t;
  store_aw_t store_aws[$];
  lp_w_t store_w[$];
  int store_beat = 0;
  bit watch_stores = 1'b0;
  int taken_area = 0;

  function automatic void store_word(int c, addr_t addr, fn_pkg::word_t data);
    addr_t offset = addr - area(c, 0);
    int g = int'(offset / AreaStride);
    addr_t in_area = offset % AreaStride;
    bit new_program = in_area >= NewProgramOffset;
    int l = int'((in_area % NewProgramOffset) / LayerBytes);
    int w = int'((in_area % LayerBytes) / 32);
    int s;
    if (addr < area(c, 0) || g > 255 || l >= 16) begin
      fail($sformatf("context %0d stores 0x%010h outside its areas", c, addr));
      return;
    end
    if (l == 0 && w == 0 || open_step[c] < 0) begin
      store_step_t step;
      step.ctx = c;
      step.area = g;
      step.new_program = new_program;
      step.layers = 0;
      step.first_aw = cycle;
      foreach (step.seen[i]) begin
        step.seen[i]   = 1'b0;
        step.copied[i] = '0;
      end
      store_steps.push_back(step);
      open_step[c] = store_steps.size() - 1;
    end
    s = open_step[c];
    if (c == 0 && g < taken_area) begin
      fail($sformatf("target stores to area %0d after the arm of area %0d was taken", g, taken_area
           ));
    end
    if (store_steps[s].area != g || store_steps[s].new_program != new_program) begin
      fail($sformatf(
           "context %0d step %0d stores to area %0d%s after area %0d%s",
           c,
           s,
           g,
           new_program ? " (new program)" : "",
           store_steps[s].area,
           store_steps[s].new_program ? " (new program)" : ""
           ));
    end
    store_steps[s].last_aw = cycle;
    if (!store_steps[s].seen[l]) store_steps[s].layers++;
    store_steps[s].seen[l] = 1'b1;
    if (data === pattern(source_base(c) + l * LayerBytes + w * 32)) begin
      store_steps[s].copied[l][w] = 1'b1;
    end else if (data !== pattern(
            source_base(c) + BackgroundOffset + l * LayerBytes + w * 32
        )) begin
      fail($sformatf(
           "context %0d stores %h at 0x%010h, neither source nor background", c, data, addr));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && watch_stores) begin
      if (lpw_req.aw_valid && lpw_rsp.aw_ready) begin
        store_aw_t aw;
        aw.ctx   = int'(lpw_req.aw.id.ctx);
        aw.addr  = lpw_req.aw.id.client == ClientData ? lpw_req.aw.addr : '0;
        aw.beats = int'(lpw_req.aw.len) + 1;
        store_aws.push_back(aw);
      end
      if (lpw_req.w_valid && lpw_rsp.w_ready) store_w.push_back(lpw_req.w);
      while (store_aws.size() != 0 && store_w.size() != 0) begin
        lp_w_t beat;
        beat = store_w.pop_front();
        if (store_aws[0].addr != '0) begin
          store_word(store_aws[0].ctx, store_aws[0].addr + store_beat * 32, beat.data);
        end
        store_beat++;
        if (store_beat == store_aws[0].beats) begin
          store_beat = 0;
          void'(store_aws.pop_front());
        end
      end
    end
  end

  function automatic int layer_size(int s, int l);
    logic [LayerWords-1:0] bits = store_steps[s].copied[l];
    int size = $countones(bits);
    if (bits != (({LayerWords{1'b1}} << size) ^ {LayerWords{1'b1}})) begin
      fail($sformatf(
           "context %0d step %0d layer %0d copied words %h, not a prefix",
           store_steps[s].ctx,
           s,
           l,
           bits
           ));
    end
    return size;
  endfunction

  task automatic arm_target(int size, int g, int rot_n);
    host.write_ok(CtxBank[0] + CtxLsize0, size);
    host.write_ok(CtxBank[0] + CtxKvBaseLo, area(0, g) & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[0] + CtxKvBaseHi, area(0, g) >> 32);
    host.write_ok(CtxBank[0] + CtxRotN, rot_n);
    host.write_ok(CtxBank[0] + CtxArm, 32'h1);
  endtask

  task automatic setup_context(int c, addr_t prog, int length, int size, int g);
    bit met;
    host.write_ok(CtxBank[c] + CtxProgBaseLo, prog & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[c] + CtxProgBaseHi, prog >> 32);
    host.write_ok(CtxBank[c] + CtxProgLen, length);
    host.write_ok(CtxBank[c] + CtxLsize0, size);
    host.write_ok(CtxBank[c] + CtxKvBaseLo, area(c, g) & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[c] + CtxKvBaseHi, area(c, g) >> 32);
    host.write_ok(CtxBank[c] + CtxTbWinBase, TbCtx[c]);
    host.write_ok(CtxBank[c] + CtxTbWinLimit, TbCtx[c] + 'h1000);
    host.write_ok(CtxBank[c] + CtxBase2Lo, source_base(c) & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[c] + CtxBase2Lo + 4, source_base(c) >> 32);
    host.write_ok(CtxBank[c] + CtxRetryBudget, 0);
    host.write_ok(CtxBank[c] + CtxArm, 32'h1);
    host.poll(CtxBank[c] + CtxArm, 32'h1, 32'h0, 20000, met);
    if (!met) fail($sformatf("first arm of context %0d still pending", c));
  endtask

  task automatic start_run(int mode, int depth, int max_tokens);
    host.write_ok(RegHistBaseLo, HistBase & 32'hFFFF_FFFF);
    host.write_ok(RegHistBaseHi, HistBase >> 32);
    host.write_ok(RegHistSizeLog2, 10);
    host.write_ok(RegPromptLen, 1);
    host.write_ok(RegMaxTokens, max_tokens);
    host.write_ok(RegRunCfg, mode | depth << 4);
    host.write_ok(RegIrqStatus, 32'hFF);
    host.write_ok(RegIrqEnable, 32'h1F);
    u_monitor.set_history(HistBase, 10, 1);
    u_monitor.new_run();
    done = 1'b0;
    host.write_ok(RegRunCtrl, 32'h1);
  endtask

  task automatic wait_done(int timeout, string what);
    longint unsigned start = cycle;
    while (!done && cycle - start < timeout) begin
      if (irq === 1'b1) service_irq();
      repeat (8) @(posedge clk);
    end
    if (!done) fail({what, ": run did not finish"});
  endtask

  // Layer and step registers of the target armed in the middle of its steps
  task automatic registers_target();
    fn_pkg::instr_t prog[$];
    int sizes[$];
    int arm_step[$];
    int arm_layers[$];
    int size = 16;
    int g = 0;
    logic [31:0] arm;
    logic [31:0] value;
    resp_e resp;
    layer_program(0, TargetLayers, 32'h0, prog);
    write_program(ProgBase, prog);
    sizes.push_back(size);
    setup_context(0, ProgBase, prog.size(), size, 0);
    start_run(ModeTarget, 1, 7);
    while (!done && g < 5) begin
      int s;
      int new_size;
      bit pending_seen;
      longint unsigned start;

      // In the middle of a step, once its third layer has been stored
      while (!done && !(open_step[0] >= 0 && store_steps[open_step[0]].layers >= 3 &&
                        store_steps[open_step[0]].layers < TargetLayers)) begin
        if (irq === 1'b1) service_irq();
        @(posedge clk);
      end
      if (done) break;
      s = open_step[0];
      new_size = $urandom_range(LayerWords, 1);
      g++;
      arm_target(new_size, g, 64 * $urandom_range(32, 1));
      sizes.push_back(new_size);
      arm_step.push_back(s);
      arm_layers.push_back(store_steps[s].layers);

      // Pending holds until the next step start, and a shadow write meanwhile is refused
      host.read_value(CtxBank[0] + CtxArm, arm);
      pending_seen = arm[0];
      host.write(CtxBank[0] + CtxLsize1, 32'h5, resp);
      if (arm[0] && resp != RespSlverr) fail("LSIZE1 written while the arm was pending");
      start = cycle;
      do begin
        host.read_value(CtxBank[0] + CtxArm, arm);
        if (arm[0]) pending_seen = 1'b1;
        if (irq === 1'b1) service_irq();
      end while (arm[0] && cycle - start < 200_000);
      if (arm[0]) fail("arm of the target never taken");
      if (!pending_seen) fail("arm of the target never read as pending");
      // Pending clears at the step start that takes the new base, so old stores are over
      taken_area = g;
      host.read_expect(CtxBank[0] + CtxLsize1, 32'h0, 32'h3_FFFF, RespOkay,
                       "LSIZE1 after refused write");
      host.read_expect(CtxBank[0] + CtxLsize0, new_size, 32'h3_FFFF, RespOkay, "LSIZE0 read back");
      host.read_value(RegIrqStatus, value);
      if (!value[IrqArmTaken0]) fail("arm-taken interrupt of the target not set");
      host.write_ok(RegIrqStatus, 32'h1 << IrqArmTaken0);
    end
    wait_done(400_000, "registers, target");

    // A step keeps the base it started with. A size armed during a step changes at one layer
    // marker of that step, after the layers already stored, or else at the next step start.
    begin
      int armed = 0;
      int target_steps = 0;
      foreach (store_steps[s]) begin
        int want = sizes[armed];
        int switched_at = -1;
        if (store_steps[s].ctx != 0) continue;
        target_steps++;
        if (store_steps[s].layers != TargetLayers) begin
          fail($sformatf("target step %0d stored %0d layers", s, store_steps[s].layers));
        end
        if (store_steps[s].area != armed) begin
          fail($sformatf(
               "target step %0d stored to area %0d, its KV base is area %0d",
               s,
               store_steps[s].area,
               armed
               ));
        end
        for (int l = 0; l < int'(TargetLayers); l++) begin
          int used = layer_size(s, l);
          if (used != want && armed < arm_step.size() && arm_step[armed] == s &&
              switched_at < 0 && used == sizes[armed+1] && l >= arm_layers[armed]) begin
            switched_at = l;
            want = used;
          end
          if (used != want) begin
            fail($sformatf(
                 "target step %0d layer %0d copied %0d rows, expected %0d", s, l, used, want));
          end
        end
        $display("target step %0d: area %0d, size %0d%s", s, store_steps[s].area, want,
                 switched_at < 0 ? "" : $sformatf(", armed size from layer %0d", switched_at));
        if (armed < arm_step.size() && arm_step[armed] == s) armed++;
      end
      if (armed != g) fail($sformatf("%0d arms, %0d reached the stores", g, armed));
      if (target_steps < g + 1) fail($sformatf("%0d target steps for %0d arms", target_steps, g));
    end
  endtask

  // A draft model switch (program, layer size and KV base armed together) while the target runs
  task automatic registers_draft();
    fn_pkg::instr_t prog[$];
    int first;
    int old_steps = 0;
    int new_steps = 0;
    bit met;
    logic [31:0] arm;
    longint unsigned armed_at;
    longint unsigned taken_at = 0;
    first = store_steps.size();
    for (int c = 0; c < 2; c++) open_step[c] = -1;
    layer_program(1, OldDraftLayers, 32'h0, prog);
    write_program(ProgBase + 'h1_0000, prog);
    setup_context(1, ProgBase + 'h1_0000, prog.size(), 8, 0);
    layer_program(1, NewDraftLayers, 32'(NewProgramOffset), prog);
    write_program(ProgBase + 'h2_0000, prog);
    start_run(ModeParallel, 2, 10);

    // Armed once the draft has run a step and while the target stores
    while (!done && !(old_steps_seen() >= 1 && open_step[0] >= 0 &&
                      store_steps[open_step[0]].layers >= 2 &&
                      store_steps[open_step[0]].layers < TargetLayers)) begin
      if (irq === 1'b1) service_irq();
      @(posedge clk);
    end
    armed_at = cycle;
    host.write_ok(CtxBank[1] + CtxProgBaseLo, (ProgBase + 'h2_0000) & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[1] + CtxProgBaseHi, (ProgBase + 'h2_0000) >> 32);
    host.write_ok(CtxBank[1] + CtxProgLen, prog.size());
    host.write_ok(CtxBank[1] + CtxLsize0, 40);
    host.write_ok(CtxBank[1] + CtxKvBaseLo, area(1, 1) & 32'hFFFF_FFFF);
    host.write_ok(CtxBank[1] + CtxKvBaseHi, area(1, 1) >> 32);
    host.write_ok(CtxBank[1] + CtxArm, 32'h1);
    host.read_value(CtxBank[1] + CtxArm, arm);
    if (!arm[0]) fail("draft switch not pending right after its arm");
    do begin
      host.read_value(CtxBank[1] + CtxArm, arm);
      if (irq === 1'b1) service_irq();
    end while (arm[0] && !done && cycle - armed_at < 400_000);
    if (arm[0]) fail("draft switch never taken");
    taken_at = cycle;
    wait_done(600_000, "registers, draft");

    // Every draft step is wholly the old model or wholly the new one, old ones first
    for (int s = first; s < store_steps.size(); s++) begin
      int want_size;
      int want_layers;
      if (store_steps[s].ctx != 1) continue;
      want_size   = store_steps[s].new_program ? 40 : 8;
      want_layers = store_steps[s].new_program ? NewDraftLayers : OldDraftLayers;
      if (store_steps[s].new_program) new_steps++;
      else begin
        old_steps++;
        if (new_steps != 0) fail($sformatf("draft step %0d runs the old program after the new", s));
      end
      if (store_steps[s].area != (store_steps[s].new_program ? 1 : 0)) begin
        fail($sformatf(
             "draft step %0d of the %s program stores to area %0d",
             s,
             store_steps[s].new_program ? "new" : "old",
             store_steps[s].area
             ));
      end
      if (store_steps[s].layers != want_layers) begin
        fail($sformatf(
             "draft step %0d stored %0d layers, its program has %0d",
             s,
             store_steps[s].layers,
             want_layers
             ));
      end
      for (int l = 0; l < want_layers; l++) begin
        int used = layer_size(s, l);
        if (used != want_size) begin
          fail($sformatf(
               "draft step %0d (%s program) layer %0d copied %0d rows, expected %0d",
               s,
               store_steps[s].new_program ? "new" : "old",
               l,
               used,
               want_size
               ));
        end
      end
      if (store_steps[s].new_program && store_steps[s].first_aw < armed_at) begin
        fail($sformatf("draft step %0d of the new program stored before the arm", s));
      end
    end
    $display(
        "registers, draft: %0d old-program and %0d new-program steps, switch taken %0d cycles after its arm",
        old_steps, new_steps, taken_at - armed_at);
    if (old_steps == 0 || new_steps == 0) fail("the draft did not run both programs");
  endtask

  function automatic int old_steps_seen();
    int count = 0;
    foreach (store_steps[s])
    if (store_steps[s].ctx == 1 && store_steps[s].layers == OldDraftLayers) count++;
    return count;
  endfunction

  task automatic test_registers();
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < 16; l++) begin
        for (int w = 0; w < int'(LayerWords); w++) begin
          addr_t a = source_base(c) + l * LayerBytes + w * 32;
          u_lpddr.write_word(a, pattern(a));
          a = source_base(c) + BackgroundOffset + l * LayerBytes + w * 32;
          u_lpddr.write_word(a, pattern(a));
        end
      end
    end
    u_lpddr.write_word(HistBase, '0);
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    watch_stores = 1'b1;
    registers_target();
    registers_draft();
  endtask

  // Stochastic mode

  // Run settings of the case (settings.txt): offset, value written before START, field bits and
  // another legal value
  string setting_name[$];
  logic [11:0] setting_addr[$];
  logic [31:0] setting_value[$];
  logic [31:0] setting_mask[$];
  logic [31:0] setting_other[$];
  real coupling_mean = -1.0;
  int unsigned coupling_positions = 0;

  task automatic load_settings();
    int fd;
    string name;
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
    logic [31:0] other;
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s %h %h %h %h", name, addr, value, mask, other
    ) == 5) begin
      setting_name.push_back(name);
      setting_addr.push_back(addr);
      setting_value.push_back(value);
      setting_mask.push_back(mask);
      setting_other.push_back(other);
    end
    $fclose(fd);
  endtask

  task automatic load_coupling();
    int fd;
    string key;
    string line;
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    while (fd != 0 && $fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "coupling") void'($fscanf(fd, "%f %d", coupling_mean, coupling_positions));
      else void'($fgets(line, fd));
    end
    if (fd != 0) $fclose(fd);
  endtask

  // Writes of the run settings while the run is active, every other one during a verify: each
  // must get SLVERR and leave the register as it was. A write is made only while at least two
  // tokens are still to come, so the run cannot end under it.
  localparam int unsigned SettingPeriod = 6_000;
  longint unsigned next_setting_write = 0;
  int unsigned setting_writes = 0;
  int unsigned setting_writes_in_verify = 0;
  int unsigned setting_turn = 0;

  task automatic settings_scenario();
    logic [31:0] value;
    logic [31:0] generated;
    int t;
    int i;
    bit verifying;
    string what;
    if (setting_name.size() == 0) begin
      fail("no run settings in the case");
      done = 1'b1;
      abandoned = 1'b1;
      return;
    end
    if (cycle < next_setting_write) return;
    verifying = target_verifying();
    if (setting_turn % 2 == 1 && !verifying && cycle < next_setting_write + 100_000) return;
    host.read_value(RegGenerated, generated);
    if (generated + 2 > expected_generated) return;
    t = u_monitor.step_of(0);
    i = int'(setting_turn % setting_name.size());
    what = {setting_name[i], " while the run is active"};
    host.write_expect(setting_addr[i], setting_other[i], RespSlverr, 4'hF, what);
    what = {setting_name[i], " after a refused write"};
    host.read_expect(setting_addr[i], setting_value[i], setting_mask[i], RespOkay, what);
    setting_writes++;
    if (verifying && u_monitor.step_of(0) == t) setting_writes_in_verify++;
    setting_turn++;
    next_setting_write = cycle + SettingPeriod;
  endtask

  // Once the run has stopped every setting takes a write, and then its own value again
  task automatic settings_when_stopped();
    foreach (setting_name[i]) begin
      string what = {setting_name[i], " while stopped"};
      host.write_expect(setting_addr[i], setting_other[i], RespOkay, 4'hF, what);
      host.read_expect(setting_addr[i], setting_other[i], setting_mask[i], RespOkay, what);
      what = {setting_name[i], " restored while stopped"};
      host.write_expect(setting_addr[i], setting_value[i], RespOkay, 4'hF, what);
      host.read_expect(setting_addr[i], setting_value[i], setting_mask[i], RespOkay, what);
    end
  endtask

  // Draft model switches during verifies
  // The other draft model is armed while the target verifies, once in each of the first few
  // verifies, and in every later verify until a squash has met the pending switch. The restart
  // of such a squash is the switch's catch-up from the window floor, and it must still issue
  // within the budget (follow_restarts). From each arm the write responses of the running draft
  // model's first value ring are held until the squash, or until a while after the verify's
  // commit, so that a draft step of that model waits for its append and is still running when
  // the commit lands, whatever the memory timing. The restart is then measured from the released
  // response.
  localparam int unsigned VerifySwitches = 3;
  localparam int unsigned SwitchHoldAfterCommit = 5_000;
  int switch_verify_step = 0;
  int unsigned arms_in_verify = 0;
  int unsigned switches_in_verify = 0;
  int unsigned switches_before = 0;
  int unsigned switch_squashes = 0;
  int unsigned squash_events = 0;
  int switch_hold_model = -1;
  int unsigned switch_hold_squashes = 0;
  longint unsigned switch_hold_start = 0;
  longint unsigned switch_hold_commit = 0;
  logic [31:0] switch_hold_generated = '0;

  function automatic addr_t first_value_ring(int model);
    for (int r = 0; r < int'(u_monitor.m_rings[model]); r++) begin
      if (u_monitor.m_ring_kind[model][r]) begin
        return u_monitor.m_kv_lo[model] + r * u_monitor.m_ring_bytes[model];
      end
    end
    return u_monitor.m_kv_lo[model];
  endfunction

  task automatic hold_value_ring(int model, bit hold);
    addr_t lo = first_value_ring(model);
    addr_t hi = lo + u_monitor.m_ring_bytes[model];
    if (hold) u_lpddr.add_hold_range(lo, hi, 1'b0, 1'b1);
    else u_lpddr.release_hold_range(lo, hi);
  endtask

  always @(posedge clk) begin
    if (rst_n && scenario == "switch_verify" && u_monitor.switches != switches_before) begin
      switches_before = u_monitor.switches;
      if (target_verifying()) switches_in_verify++;
    end
    if (rst_n && scenario == "switch_verify" && u_dut.squash_event) squash_events++;
    if (rst_n && scenario == "switch_verify" && u_dut.squash_event &&
        u_dut.u_spec.draft_state.switch_pending) begin
      switch_squashes++;
      $display("%0d: squash with a draft model switch pending", cycle);
    end
  end

  task automatic switch_verify_scenario();
    int t;
    int model;
    bit armed;
    logic [31:0] generated;

    // Hold of the running model's appends
    if (switch_hold_model >= 0) begin
      if (switch_hold_commit == 0) begin
        host.read_value(RegGenerated, generated);
        if (generated != switch_hold_generated) switch_hold_commit = cycle;
      end
      if (squash_events == switch_hold_squashes && cycle - switch_hold_start < HoldLimit &&
          (switch_hold_commit == 0 || cycle - switch_hold_commit < SwitchHoldAfterCommit)) begin
        return;
      end
      hold_value_ring(switch_hold_model, 1'b0);
      $display("%0d: appends of draft model %0d released, %s", cycle, switch_hold_model,
               squash_events != switch_hold_squashes ? "squash seen" : "no squash");
      switch_hold_model = -1;
    end

    if (!target_verifying()) return;
    if (arms_in_verify >= VerifySwitches && switch_squashes != 0) return;
    t = u_monitor.step_of(0);
    if (t == switch_verify_step) return;
    switch_verify_step = t;
    model = draft_model();
    host.read_value(RegGenerated, switch_hold_generated);
    hold_value_ring(model, 1'b1);
    arm_draft(3 - armed_draft, armed);
    if (!armed) begin
      hold_value_ring(model, 1'b0);
      return;
    end
    switch_hold_model = model;
    switch_hold_squashes = squash_events;
    switch_hold_start = cycle;
    switch_hold_commit = 0;
    armed_draft = 3 - armed_draft;
    if (u_monitor.step_of(0) == t) arms_in_verify++;
    $display(
        "%0d: draft model %0d armed during the verify at %0d (%0d tokens), appends of model %0d held",
        cycle, armed_draft, u_monitor.step_position(t), u_monitor.step_tokens(t), model);
  endtask

  // A draft program load that completes just before a rejection squash. While the random draft
  // runs a step of a verify, the VQ copy is armed with the reads of its program held, the
  // draft's first value ring held so that its step is still running at the commit, and the
  // write response of the commit's history write held. Once that write is out, the program is
  // let go, and the history write follows so that the squash request comes the set distance
  // after the load's completion. The restart is then the switch's catch-up, measured like every
  // other restart. The random draft is armed again before the next placement. The memory latency
  // is fixed during a placement, so the distance is met to a few cycles.
  localparam int unsigned LoadPlacements = 3;
  localparam int unsigned LoadPlaceSlack = 8;
  localparam int unsigned LoadWaitLimit = 20_000;
  localparam int LoadWriteDue = 200;
  localparam int RandomDraft = 1;
  localparam int VqDraft = 2;

  typedef struct {
    int distance;
    longint load_done;
    longint squash;
    bit pending;
    longint last_response;
    int restarted;
    int model;
    int position;
    longint first_request;
    int register_count;
    int testbench_count;
  } load_place_t;

  load_place_t load_placed[$];
  int unsigned load_attempts = 0;
  int unsigned load_misses = 0;
  int load_verify = 0;
  int load_release_lead = 5;
  addr_t load_prog_lo = '0;
  addr_t load_prog_hi = '0;
  addr_t load_hist_lo = '0;
  addr_t load_hist_hi = '0;

  // Program range of a draft model and the token history, from the case and the registers
  task automatic load_ranges();
    int fd;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] base_lo;
    logic [31:0] base_hi;
    logic [31:0] length;
    logic [31:0] value;
    fd = $fopen({case_dir, $sformatf("/draft%0d.txt", VqDraft)}, "r");
    if (fd == 0) begin
      fail($sformatf("no draft%0d.txt", VqDraft));
      return;
    end
    base_lo = '0;
    base_hi = '0;
    length  = '0;
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      if (addr == CtxBank[1] + CtxProgBaseLo) base_lo = data;
      if (addr == CtxBank[1] + CtxProgBaseHi) base_hi = data;
      if (addr == CtxBank[1] + CtxProgLen) length = data;
    end
    $fclose(fd);
    if (length == 0) fail("the VQ draft has no program length");
    load_prog_lo = addr_t'({base_hi, base_lo});
    load_prog_hi = load_prog_lo + addr_t'(length) * 16;
    host.read_value(RegHistBaseLo, base_lo);
    host.read_value(RegHistBaseHi, base_hi);
    host.read_value(RegHistSizeLog2, value);
    load_hist_lo = addr_t'({base_hi, base_lo});
    load_hist_hi = load_hist_lo + (addr_t'(4) << value[4:0]);
  endtask

  task automatic load_hold(int model, bit hold);
    hold_value_ring(model, hold);
    if (hold) begin
      u_lpddr.add_hold_range(load_prog_lo, load_prog_hi, 1'b1, 1'b0);
      u_lpddr.add_hold_range(load_hist_lo, load_hist_hi, 1'b0, 1'b1);
    end else begin
      u_lpddr.release_hold_range(load_prog_lo, load_prog_hi);
      u_lpddr.release_hold_range(load_hist_lo, load_hist_hi);
    end
  endtask

  // Fixed latency without back-pressure or refresh. Data and responses stay out of order, so
  // the held bursts block nothing else.
  task automatic load_timing(bit fixed);
    u_lpddr.set_latency(u_lpddr.MeanLatency, fixed ? 0 : u_lpddr.LatencySpread);
    u_lpddr.set_backpressure(fixed ? 0 : u_lpddr.BackpressurePct);
    if (fixed) u_lpddr.set_refresh(0, 0);
    else u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
  endtask

  task automatic load_wait(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (irq === 1'b1 && i % 16 == 0) service_irq();
      @(posedge clk);
    end
  endtask

  task automatic load_restart_scenario();
    int t;
    int distance;
    bit armed;
    longint unsigned start;
    longint unsigned released;
    longint commits_before;
    load_place_t place;
    logic [31:0] value;
    if (load_placed.size() >= LoadPlacements) return;
    if (!target_verifying() || !draft_running()) return;
    t = u_monitor.step_of(0);
    if (t == load_verify) return;
    load_verify = t;
    if (load_prog_hi == '0) load_ranges();

    // The VQ copy accepts every draft, so the random draft is armed again first
    if (draft_model() != RandomDraft) begin
      arm_draft(RandomDraft, armed);
      if (armed) begin
        $display("%0d: random draft armed again during the verify at %0d", cycle,
                 u_monitor.step_position(t));
      end
      return;
    end

    // Holds, then the arm that starts the load
    distance = int'(load_placed.size()) * int'(u_lpddr.latency_mean) / 2;
    load_timing(1'b1);
    load_hold(RandomDraft, 1'b1);
    load_start_at = -1;
    load_done_at = -1;
    load_hist_aw_at = -1;
    load_squash_at = -1;
    arm_draft(VqDraft, armed);
    if (!armed) begin
      load_hold(RandomDraft, 1'b0);
      load_timing(1'b0);
      return;
    end
    load_attempts++;
    start = cycle;

    // The verify's history write is out and held, with the load still waiting for its program
    while ((load_hist_aw_at < longint'(start) || load_start_at < 0) && !done &&
           cycle - start < HoldLimit) begin
      load_wait(4);
    end
    if (load_hist_aw_at < longint'(start) || load_start_at < 0 || load_done_at >= 0) begin
      $display("%0d: load placement %0d: no history write of the verify under the hold", cycle,
               load_attempts);
      load_hold(RandomDraft, 1'b0);
      load_timing(1'b0);
      load_misses++;
      return;
    end

    // The load completes, and the commit lands so that the squash request follows the distance
    // later. The write's response is first given time to be due, so only the hold delays it.
    load_wait(LoadWriteDue);
    u_lpddr.release_hold_range(load_prog_lo, load_prog_hi);
    released = cycle;
    while (load_done_at < 0 && cycle - released < LoadWaitLimit) load_wait(1);
    if (load_done_at < 0) begin
      fail("the held draft program never loaded");
      load_hold(RandomDraft, 1'b0);
      load_timing(1'b0);
      return;
    end
    while (longint'(cycle) < load_done_at + distance - load_release_lead) load_wait(1);
    commits_before = load_commit_at;
    u_lpddr.release_hold_range(load_hist_lo, load_hist_hi);
    released = cycle;
    while (load_squash_at < longint'(released) && !(load_commit_at != commits_before &&
                                                     cycle > load_commit_at + 4) &&
           cycle - released < LoadWaitLimit) begin
      load_wait(1);
    end
    if (load_squash_at >= longint'(released)) begin
      load_release_lead = int'(load_squash_at - longint'(released));
    end

    // The squashed step's appends drain it a few cycles later
    repeat ($urandom_range(40)) @(posedge clk);
    hold_value_ring(RandomDraft, 1'b0);
    if (load_squash_at < longint'(released)) begin
      $display("%0d: load placement %0d: the commit squashed nothing", cycle, load_attempts);
      load_timing(1'b0);
      load_misses++;
      return;
    end
    place.distance = distance;
    place.load_done = load_done_at;
    place.squash = load_squash_at;
    place.pending = load_squash_pending;
    if (place.squash <= place.load_done ||
        place.squash - place.load_done < longint'(distance) - longint'(LoadPlaceSlack) ||
        place.squash - place.load_done > longint'(distance + LoadPlaceSlack)) begin
      $display("%0d: load placement %0d: load done %0d cycles before the squash, aimed at %0d",
               cycle, load_attempts, place.squash - place.load_done, distance);
      load_timing(1'b0);
      load_misses++;
      return;
    end

    // Restarted step, at the ports and by LAST_RESTART
    place.restarted = 0;
    start = cycle;
    while (place.restarted == 0 && !done && cycle - start < LoadWaitLimit) begin
      int id = u_monitor.step_of(1);
      if (id != 0 && u_monitor.step_start(id) >= place.squash) place.restarted = id;
      else load_wait(1);
    end
    load_wait(200);
    load_timing(1'b0);
    if (place.restarted == 0) begin
      fail($sformatf("load placement at %0d cycles: no restarted draft step", distance));
      return;
    end
    place.model = u_monitor.st_model[place.restarted];
    place.position = u_monitor.step_position(place.restarted);
    place.last_response = u_monitor.step_previous_response(place.restarted);
    place.first_request = u_monitor.step_start(place.restarted);
    host.read_value(RegLastRestart, value);
    place.register_count  = int'(value);
    place.testbench_count = expected_restart;
    load_placed.push_back(place);
    $display(
        "%0d: load done %0d cycles before the squash request (switch %s), restarted step %0d runs model %0d at %0d, LAST_RESTART %0d, testbench %0d, first data request %0d cycles after the last write response",
        cycle, place.squash - place.load_done, place.pending ? "pending" : "not pending",
        place.restarted, place.model, place.position, place.register_count, place.testbench_count,
        place.first_request - place.last_response);
  endtask

  task automatic load_restart_results();
    foreach (load_placed[i]) begin
      load_place_t r = load_placed[i];
      $display(
          "MEASURE load_restart distance %0d: load done %0d cycles before the squash request and %0d before the last write response, LAST_RESTART %0d, testbench %0d, first data request %0d",
          r.distance, r.squash - r.load_done, r.last_response - r.load_done, r.register_count,
          r.testbench_count, r.first_request - r.last_response);
      if (!r.pending) begin
        fail($sformatf(
             "load %0d cycles before the squash: no switch pending at the squash",
             r.squash - r.load_done
             ));
      end
      if (r.model != VqDraft) begin
        fail($sformatf(
             "restart after the load: step %0d runs model %0d, expected the new %0d",
             r.restarted,
             r.model,
             VqDraft
             ));
      end
      if (r.register_count != r.testbench_count) begin
        fail($sformatf(
             "LAST_RESTART %0d after the load, the testbench counts %0d",
             r.register_count,
             r.testbench_count
             ));
      end
      if (r.register_count > int'(RestartBudget) || r.testbench_count > int'(RestartBudget)) begin
        fail($sformatf(
             "restart %0d cycles after the last write response with the load done %0d cycles before the squash, over %0d",
             r.testbench_count,
             r.squash - r.load_done,
             RestartBudget
             ));
      end
    end
    $display("MEASURE load_restart %0d of %0d placements in %0d attempts, %0d missed",
             load_placed.size(), LoadPlacements, load_attempts, load_misses);
    if (load_placed.size() < LoadPlacements) begin
      fail($sformatf("%0d of %0d load placements made", load_placed.size(), LoadPlacements));
    end
  endtask

  // LM head of the target at the ports: from the first request of its weight stream in a step
  // to that step's token-history write. The same case runs greedy and then stochastic from
  // reset, target-only and with fixed memory timing, so the runs differ only in the race.
  localparam real LmHeadBudget = 1.01;
  bit lm_watch = 1'b0;
  longint lm_first = -1;
  longint unsigned lm_windows[$];

  function automatic bit lm_request(lp_rd_req_t req, lp_rd_rsp_t rsp);
    return req.ar_valid && rsp.ar_ready && req.ar.id.ctx == 1'b0 &&
        req.ar.id.client == ClientData && req.ar.addr >= lm_lo && req.ar.addr < lm_hi;
  endfunction

  always @(posedge clk) begin
    if (rst_n && lm_watch) begin
      bit request;
      request = lm_request(lpr_req[0], lpr_rsp[0]) || lm_request(lpr_req[1], lpr_rsp[1]);
      if (lm_first < 0 && request) lm_first = longint'(cycle);
      if (lm_first >= 0 && lpw_req.aw_valid && lpw_rsp.aw_ready &&
          lpw_req.aw.id.client == ClientHistory) begin
        lm_windows.push_back(cycle - longint'(lm_first));
        lm_first = -1;
      end
    end
  end

  // One run of the case in case_dir from its host writes to done, checked as every run
  task automatic lm_head_run(string label, output longint unsigned total, output int steps);
    load_case();
    if (errors != 0) return;
    apply_host_writes("host.txt");
    host.write_ok(RegIrqEnable, 32'h1F);
    steady_timing(1'b1);
    lm_windows.delete();
    lm_first = -1;
    lm_watch = 1'b1;
    host.write_ok(RegRunCtrl, 32'h1);
    wait_done(int'(watchdog_limit), label);
    lm_watch = 1'b0;
    check_stream(label);
    total = 0;
    foreach (lm_windows[i]) total += lm_windows[i];
    steps = lm_windows.size();
    $display("MEASURE lm_head_%s %0d cycles over %0d target steps", label, total, steps);
    foreach (lm_windows[i]) $display("lm_head %s step %0d: %0d cycles", label, i, lm_windows[i]);
  endtask

  task automatic lm_head_scenario();
    string base = case_dir;
    string case_args = "";
    longint unsigned total[2];
    int steps[2];
    real ratio;
    void'($value$plusargs("case_args=%s", case_args));
    for (int run = 0; run < 2; run++) begin
      case_dir = {base, run == 0 ? "/greedy" : "/stochastic"};
      make_case(run == 0 ? case_args : {case_args, ",--stochastic"});
      if (errors != 0) return;
      if (run != 0) begin
        reset_dut();
        u_monitor.forget_case();
      end
      lm_head_run(run == 0 ? "greedy" : "stochastic", total[run], steps[run]);
      if (errors != 0) return;
    end
    if (steps[0] < 2 || steps[0] != steps[1]) begin
      fail($sformatf("LM head measured in %0d greedy and %0d stochastic steps", steps[0], steps[1]
           ));
      return;
    end
    ratio = real'(total[1]) / real'(total[0]);
    $display("MEASURE lm_head_ratio %0.4f (stochastic %0d, greedy %0d cycles, at most %0.2f)",
             ratio, total[1], total[0], LmHeadBudget);
    if (ratio > LmHeadBudget) begin
      fail($sformatf("LM head takes %0.4f times its greedy cycles in stochastic mode", ratio));
    end
  endtask

  // Token stream and counts at done against the case
  task automatic check_stream(string what);
    host.read_expect(RegCommitted, expected_committed, '1, RespOkay, {"COMMITTED at done, ", what});
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, {"GENERATED at done, ", what});
    host.read_expect(RegStatus, 32'h2, 32'h3, RespOkay, {"STATUS at done, ", what});
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail({"token history differs from target-only decoding, ", what});
    end
    if (u_monitor.tokens_checked != expected_generated) begin
      fail($sformatf(
           "monitor checked %0d tokens of %0d, %s",
           u_monitor.tokens_checked,
           expected_generated,
           what
           ));
    end
  endtask

  // Run settings across runs and resets

  localparam logic [11:0] SettingRegs[4] = '{
      RegSampleCtrl,
      RegSampleSeedLo,
      RegSampleSeedHi,
      RegSampleInvTemp
  };
  localparam logic [31:0] SettingResets[4] = '{32'h0, 32'h0, 32'h0, InvTempReset};
  localparam logic [11:0] CounterRegs[4] = '{RegAccepted, RegRejected, RegSquashes, RegSteps};
  localparam int unsigned ResetAfterTokens = 3;
  localparam int unsigned ResetCycles = 6;

  function automatic string setting_label(int i);
    case (i)
      0: return "SAMPLE_CTRL";
      1: return "SAMPLE_SEED_LO";
      2: return "SAMPLE_SEED_HI";
      default: return "SAMPLE_INV_TEMP";
    endcase
  endfunction

  function automatic string counter_label(int i);
    case (i)
      0: return "ACCEPTED";
      1: return "REJECTED";
      2: return "SQUASHES";
      default: return "STEPS";
    endcase
  endfunction

  task automatic check_settings(logic [31:0] expected[4], string when);
    foreach (SettingRegs[i]) begin
      host.read_expect(SettingRegs[i], expected[i], '1, RespOkay, {setting_label(i), " ", when});
    end
  endtask

  // The values of the case's settings.txt, over what the registers held before
  task automatic case_settings(inout logic [31:0] values[4]);
    foreach (setting_addr[s]) begin
      foreach (SettingRegs[i]) if (SettingRegs[i] == setting_addr[s]) values[i] = setting_value[s];
    end
  endtask

  task automatic clear_settings();
    setting_name.delete();
    setting_addr.delete();
    setting_value.delete();
    setting_mask.delete();
    setting_other.delete();
  endtask

  // One run of the loaded case from START to done: its stream and, where the model gives them,
  // its counts. The counts are taken across the run, because the register map clears the
  // counters only at reset and through PERF_CTRL.
  task automatic settings_run(string label);
    logic [31:0] at_start[4];
    logic [31:0] in_run[4];
    longint unsigned start;
    foreach (CounterRegs[i]) host.read_value(CounterRegs[i], at_start[i]);
    u_monitor.new_run();
    u_monitor.tokens_checked = 0;
    done = 1'b0;
    start = cycle;
    host.write_ok(RegRunCtrl, 32'h1);
    wait_done(int'(watchdog_limit), label);
    if (!done || abandoned) return;
    check_stream(label);
    foreach (CounterRegs[i]) begin
      host.read_value(CounterRegs[i], in_run[i]);
      in_run[i] -= at_start[i];
      if (expected_run_counts[i] >= 0 && in_run[i] != 32'(expected_run_counts[i])) begin
        string name = counter_label(i);
        fail($sformatf(
             "%s %0d in the %s, the run model gives %0d",
             name,
             in_run[i],
             label,
             expected_run_counts[i]
             ));
      end
    end
    $display(
        "MEASURE %s: %0d tokens in %0d cycles, %0d accepted, %0d rejected, %0d squashes, %0d steps",
        label, u_monitor.tokens_checked, cycle - start, in_run[0], in_run[1], in_run[2], in_run[3]);
  endtask

  // Every valid and ready output low, and the interrupt quiet, while reset_with_access holds reset
  bit reset_watch = 1'b0;
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    if (reset_watch && !rst_n) begin
      reset_edges++;
      if (lite.rsp.aw_ready !== 1'b0 || lite.rsp.w_ready !== 1'b0 || lite.rsp.b_valid !== 1'b0 ||
          lite.rsp.ar_ready !== 1'b0 || lite.rsp.r_valid !== 1'b0 || lpr_req[0].ar_valid !== 1'b0 ||
          lpr_req[0].r_ready !== 1'b0 || lpr_req[1].ar_valid !== 1'b0 ||
          lpr_req[1].r_ready !== 1'b0 || lpw_req.aw_valid !== 1'b0 || lpw_req.w_valid !== 1'b0 ||
          lpw_req.b_ready !== 1'b0 || nm_req.ar_valid !== 1'b0 || nm_req.r_ready !== 1'b0 ||
          irq !== 1'b0) begin
        fail("valid, ready or interrupt not low during reset");
      end
    end
  end

  // LPDDR read bursts in flight, both managers
  int unsigned reads_open = 0;

  always @(posedge clk) begin
    if (!rst_n) reads_open = 0;
    else begin
      for (int port = 0; port < 2; port++) begin
        if (lpr_req[port].ar_valid && lpr_rsp[port].ar_ready) reads_open++;
        if (lpr_rsp[port].r_valid && lpr_req[port].r_ready && lpr_rsp[port].r.last &&
            reads_open != 0)
          reads_open--;
      end
    end
  end

  function automatic bit reads_in_flight();
    return reads_open != 0 && u_monitor.nms_outstanding != 0;
  endfunction

  // Reset between clock edges, released with an access already presented. The access must be
  // taken on the third edge after the release and answered OKAY, a read with expected. With
  // in_flight the reset waits, for at most ReadWait cycles, until LPDDR and NMS reads are open.
  localparam int unsigned ReadWait = 5_000;

  task automatic reset_with_access(bit write, logic [11:0] addr, logic [31:0] data,
                                   logic [31:0] expected, string what, bit in_flight = 1'b0);
    int edges = 0;
    bit address_taken = 1'b0;
    bit data_taken = 1'b0;
    int address_edge = -1;
    int data_edge = -1;
    int unsigned waited = 0;
    host.lock();
    @(posedge clk);
    while (in_flight && !reads_in_flight() && waited < ReadWait) begin
      @(posedge clk);
      waited++;
    end
    if (in_flight) begin
      $display("%0d: reset with %0d LPDDR reads, %0d NMS reads and %0d and %0d writes open", cycle,
               reads_open, u_monitor.nms_outstanding, u_monitor.outstanding_writes(0),
               u_monitor.outstanding_writes(1));
      if (!reads_in_flight()) begin
        fail("no LPDDR and NMS reads open together before the reset");
      end
    end
    #0.5 rst_n = 1'b0;
    lite.req <= '0;
    reset_watch = 1'b1;
    reset_edges = 0;
    repeat (ResetCycles) @(posedge clk);

    #0.4 rst_n = 1'b1;
    if (write) begin
      lite.req.aw.addr  <= addr;
      lite.req.aw.prot  <= '0;
      lite.req.aw_valid <= 1'b1;
      lite.req.w.data   <= data;
      lite.req.w.strb   <= 4'hF;
      lite.req.w_valid  <= 1'b1;
    end else begin
      lite.req.ar.addr  <= addr;
      lite.req.ar.prot  <= '0;
      lite.req.ar_valid <= 1'b1;
    end
    while (!(address_taken && data_taken) && edges < 20) begin
      @(posedge clk);
      edges++;
      if (!address_taken && (write ? lite.rsp.aw_ready : lite.rsp.ar_ready) === 1'b1) begin
        address_taken = 1'b1;
        address_edge  = edges;
        lite.req.aw_valid <= 1'b0;
        lite.req.ar_valid <= 1'b0;
      end
      if (!data_taken && (!write || lite.rsp.w_ready === 1'b1)) begin
        data_taken = 1'b1;
        data_edge  = edges;
        lite.req.w_valid <= 1'b0;
      end
    end
    reset_watch = 1'b0;
    if (reset_edges < ResetCycles) fail($sformatf("only %0d edges checked in reset", reset_edges));
    if (!write && address_edge != 3) begin
      fail($sformatf("read of %s after reset taken on edge %0d, expected 3", what, address_edge));
    end
    if (write && (address_edge != 3 || data_edge != 3)) begin
      fail($sformatf(
           "write of %s after reset: address taken on edge %0d, data on edge %0d, expected 3",
           what,
           address_edge,
           data_edge
           ));
    end

    // Response
    if (write) lite.req.b_ready <= 1'b1;
    else lite.req.r_ready <= 1'b1;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while ((write ? lite.rsp.b_valid : lite.rsp.r_valid) !== 1'b1 && edges < 100);
    if (write) begin
      if (lite.rsp.b_valid !== 1'b1) fail({"no response to the first write after reset, ", what});
      else if (lite.rsp.b_resp != RespOkay) begin
        fail($sformatf("first write after reset, %s: %s", what, lite.rsp.b_resp.name()));
      end
    end else begin
      if (lite.rsp.r_valid !== 1'b1) fail({"no response to the first read after reset, ", what});
      else if (lite.rsp.r.resp != RespOkay || lite.rsp.r.data !== expected) begin
        fail($sformatf(
             "first read after reset, %s: 0x%08h %s, expected 0x%08h",
             what,
             lite.rsp.r.data,
             lite.rsp.r.resp.name(),
             expected
             ));
      end
    end
    $display("%0d: reset for %0d edges, first %s of %s taken on edge %0d", cycle, reset_edges,
             write ? "write" : "read", what, address_edge);
    host.idle();
  endtask

  // The four settings at the register port alone, from power-on reset and from written values
  task automatic sample_registers_scenario();
    logic [31:0] expected[4];
    logic [31:0] seeds[$] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_0F96, 32'h0000_0001};
    logic [31:0] taken[$] = '{32'h0080_0000, 32'h7F7F_FFFF, 32'h3F00_0000, 32'h4000_0001};
    logic [31:0] refused[$] = '{
        32'h0000_0000,
        32'h007F_FFFF,
        32'h0000_0001,
        32'h7F80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'h8000_0000,
        32'hBF80_0000,
        32'h8080_0000,
        32'hFF80_0000
    };
    expected = SettingResets;
    check_settings(expected, "after power-on reset");

    // Enable: bit 0 only, the rest ignored and read as zero
    host.write_ok(RegSampleCtrl, 32'hFFFF_FFFF);
    expected[0] = 32'h1;
    check_settings(expected, "after 0xFFFFFFFF to SAMPLE_CTRL");
    host.write_ok(RegSampleCtrl, 32'hFFFF_FFFE);
    expected[0] = 32'h0;
    check_settings(expected, "after 0xFFFFFFFE to SAMPLE_CTRL");

    // Seed halves, each bit at both values, neither half disturbing the other
    foreach (seeds[p]) begin
      host.write_ok(RegSampleSeedLo, seeds[p]);
      host.write_ok(RegSampleSeedHi, ~seeds[p]);
      expected[1] = seeds[p];
      expected[2] = ~seeds[p];
      check_settings(expected, $sformatf("after seed 0x%08h_%08h", ~seeds[p], seeds[p]));
    end

    // 1/T: positive normal numbers are taken, anything else refused without a change
    foreach (taken[v]) begin
      host.write_expect(RegSampleInvTemp, taken[v], RespOkay, 4'hF, $sformatf(
                        "SAMPLE_INV_TEMP 0x%08h", taken[v]));
      expected[3] = taken[v];
      check_settings(expected, $sformatf("after 1/T 0x%08h", taken[v]));
    end
    foreach (refused[v]) begin
      host.write_expect(RegSampleInvTemp, refused[v], RespSlverr, 4'hF, $sformatf(
                        "SAMPLE_INV_TEMP 0x%08h", refused[v]));
      check_settings(expected, $sformatf("after refused 1/T 0x%08h", refused[v]));
    end
    host.write_expect(RegSampleSeedLo, 32'h1234_5678, RespSlverr, 4'b0011,
                      "SAMPLE_SEED_LO partial strobe");
    host.write_expect(RegSampleCtrl, 32'h1, RespSlverr, 4'b0001, "SAMPLE_CTRL partial strobe");
    check_settings(expected, "after partial strobes");

    // Resets from written values, a read and then a write in the first cycle after each
    expected = '{32'h1, 32'hDEAD_BEEF, 32'h0BAD_F00D, 32'h4080_0000};
    foreach (SettingRegs[i]) host.write_ok(SettingRegs[i], expected[i]);
    check_settings(expected, "before the first reset");
    reset_with_access(1'b0, RegSampleInvTemp, 32'h0, InvTempReset, "SAMPLE_INV_TEMP");
    expected = SettingResets;
    check_settings(expected, "after the first reset");
    expected = '{32'h1, 32'h0BAD_F00D, 32'hDEAD_BEEF, 32'h3E80_0000};
    foreach (SettingRegs[i]) host.write_ok(SettingRegs[i], expected[i]);
    check_settings(expected, "before the second reset");
    reset_with_access(1'b1, RegSampleSeedHi, 32'h1357_9BDF, 32'h0, "SAMPLE_SEED_HI");
    expected = SettingResets;
    expected[2] = 32'h1357_9BDF;
    check_settings(expected, "after the second reset and a write in its first cycle");
  endtask

  function automatic bit same_stream(int tokens[$]);
    if (tokens.size() != u_monitor.expected_tokens.size()) return 1'b0;
    foreach (tokens[i]) if (tokens[i] != u_monitor.expected_tokens[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Two cases of one model without a reset between them: the first run, the second case's
  // settings written once it has stopped, and the second run over the memory the first left.
  // A greedy second case only clears the enable, so its run keeps the first seed and 1/T.
  task automatic rerun_scenario();
    string base = case_dir;
    string case_args = "";
    string extra[2] = '{"", ""};
    string dirs[2];
    int first_stream[$];
    logic [31:0] expected[4];
    logic [31:0] first[4];
    void'($value$plusargs("case_args=%s", case_args));
    void'($value$plusargs("first_args=%s", extra[0]));
    void'($value$plusargs("second_args=%s", extra[1]));
    foreach (dirs[run]) begin
      dirs[run] = {base, run == 0 ? "/first" : "/second"};
      case_dir  = dirs[run];
      make_case(extra[run] == "" ? case_args : {case_args, ",", extra[run]});
      if (errors != 0) return;
    end

    // First run
    case_dir = dirs[0];
    load_case();
    if (errors != 0) return;
    if (setting_name.size() == 0) begin
      fail("the first case is not stochastic");
      return;
    end
    first_stream = u_monitor.expected_tokens;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    host.write_ok(RegIrqEnable, 32'h1F);
    expected = SettingResets;
    case_settings(expected);
    first = expected;
    check_settings(expected, "before the first run");
    settings_run("first run");
    if (errors != 0 || abandoned) return;

    // Second case's settings while stopped
    case_dir = dirs[1];
    clear_settings();
    u_monitor.forget_case();
    load_case(1'b0);
    if (errors != 0) return;
    if (same_stream(first_stream)) begin
      fail("both cases give one stream, so the second run cannot show the new settings");
      return;
    end
    if (setting_name.size() == 0) begin
      host.write_ok(RegSampleCtrl, 32'h0);
      expected[0] = 32'h0;
    end else begin
      foreach (setting_addr[s]) host.write_ok(setting_addr[s], setting_value[s]);
      case_settings(expected);
      if (expected[1] == first[1] && expected[2] == first[2] && expected[3] == first[3]) begin
        fail("the second case has the first case's seed and 1/T");
        return;
      end
    end
    check_settings(expected, "before the second run");
    $display("%0d: settings 0x%0h 0x%08h_%08h 0x%08h, then 0x%0h 0x%08h_%08h 0x%08h", cycle,
             first[0], first[2], first[1], first[3], expected[0], expected[2], expected[1],
             expected[3]);
    settings_run("second run");
  endtask

  // Reset in the middle of a stochastic run, while the target verifies and the draft has a step
  // under way, then the case again from its host writes, which program both contexts and write
  // the same settings. The memory keeps what the cut run left.
  task automatic reset_rerun_scenario();
    string case_args = "";
    logic [31:0] generated = '0;
    logic [31:0] expected[4];
    if ($value$plusargs("case_args=%s", case_args)) make_case(case_args);
    if (errors != 0) return;
    load_case();
    if (errors != 0) return;
    if (setting_name.size() == 0) begin
      fail("the case is not stochastic");
      return;
    end
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    for (int c = 0; c < 2; c++) host.write_ok(CtxBank[c] + CtxRetryBudget, RetryBudget);
    host.write_ok(RegIrqEnable, 32'h1F);
    u_monitor.new_run();
    host.write_ok(RegRunCtrl, 32'h1);

    // Cut
    while (!done) begin
      if (irq === 1'b1) service_irq();
      host.read_value(RegGenerated, generated);
      if (generated >= ResetAfterTokens && target_verifying() && draft_running()) break;
      repeat (16) @(posedge clk);
    end
    if (done) begin
      fail($sformatf(
           "the run ended before a verify with a draft step beside it, %0d tokens", generated));
      return;
    end
    $display("%0d: %0d tokens out, the target verifying %0d tokens at %0d, the draft at %0d", cycle,
             generated, u_monitor.step_tokens(u_monitor.step_of(0)), u_monitor.step_position(
             u_monitor.step_of(0)), u_monitor.step_position(u_monitor.step_of(1)));
    reset_with_access(1'b0, RegSampleInvTemp, 32'h0, InvTempReset, "SAMPLE_INV_TEMP", 1'b1);
    squashes_seen   = '0;
    restart_pending = 1'b0;
    u_monitor.forget_steps();
    u_monitor.forget_case();
    clear_settings();

    // Reset state
    expected = SettingResets;
    check_settings(expected, "after the reset in the run");
    host.read_expect(RegStatus, 32'h0, '1, RespOkay, "STATUS after the reset in the run");
    host.read_expect(RegCommitted, 32'h0, '1, RespOkay, "COMMITTED after the reset in the run");
    host.read_expect(RegGenerated, 32'h0, '1, RespOkay, "GENERATED after the reset in the run");
    host.read_expect(RegIrqStatus, 32'h0, '1, RespOkay, "IRQ_STATUS after the reset in the run");
    foreach (CounterRegs[i]) begin
      host.read_expect(CounterRegs[i], 32'h0, '1, RespOkay, {
                       counter_label(i), " after the reset in the run"});
    end
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxStatus, CtxStatusReset, '1, RespOkay, $sformatf(
                       "CTX_STATUS of context %0d after the reset in the run", c));
      host.read_expect(CtxBank[c] + CtxArm, 32'h0, 32'hF, RespOkay, $sformatf(
                       "ARM of context %0d after the reset in the run", c));
    end

    // The case again
    load_case(1'b0);
    if (errors != 0) return;
    apply_host_writes("host.txt");
    for (int c = 0; c < 2; c++) host.write_ok(CtxBank[c] + CtxRetryBudget, RetryBudget);
    host.write_ok(RegIrqEnable, 32'h1F);
    case_settings(expected);
    check_settings(expected, "written again after the reset");
    settings_run("run after the reset");
    if ($test$plusargs("expect_parallel") && u_monitor.steps_seen[1] == 0) begin
      fail("the draft never ran a step");
    end
  endtask

  // Progress lines
  // A long run prints where it stands every +progress=N cycles, so a slow run can be told from a
  // hung one while it is still going.
  longint unsigned progress_period = 0;

  always @(posedge clk) begin
    if (progress_period != 0 && cycle % progress_period == 0) begin
      $display(
          "PROGRESS cycle %0d: %0d target and %0d draft steps, %0d commits, %0d tokens, positions %0d and %0d, %0d rejections",
          cycle, u_monitor.steps_seen[0], u_monitor.steps_seen[1], u_monitor.commits,
          u_monitor.tokens_checked, u_monitor.max_position[0], u_monitor.max_position[1],
          u_monitor.rejections);
    end
  end

  // Run

  // RUN_CFG writes with a draft depth of 0 during the run, which the register map refuses: each
  // must get SLVERR and leave RUN_CFG as it was, and every verify keeps the run's depth
  longint unsigned next_zero_write = 0;
  int unsigned zero_writes = 0;
  int unsigned zero_verifies = 0;
  logic [31:0] run_cfg_value = '0;
  bit run_cfg_known = 1'b0;

  always @(posedge clk) begin
    if (rst_n && scenario == "depth_zero" && run_cfg_known && u_dut.launch_valid &&
        u_dut.launch_ready && u_dut.launch.ctx == 1'b0 && u_dut.generated != 0 &&
        u_dut.launch.step.tokens != 4'd1) begin
      zero_verifies++;
      if (int'(u_dut.launch.step.tokens) != int'(run_cfg_value[6:4]) + 1) begin
        fail($sformatf(
             "verify of %0d tokens at depth %0d", u_dut.launch.step.tokens, run_cfg_value[6:4]));
      end
    end
  end

  task automatic depth_zero_scenario();
    if (!run_cfg_known) begin
      host.read_value(RegRunCfg, run_cfg_value);
      run_cfg_known = 1'b1;
      if (run_cfg_value[6:4] == 3'd0) fail("the case runs with a draft depth of 0");
    end
    if (cycle < next_zero_write) return;
    next_zero_write = cycle + $urandom_range(30_000, 3_000);
    host.write_expect(RegRunCfg, run_cfg_value & ~32'h70, RespSlverr, 4'hF, "RUN_CFG depth 0");
    host.write_expect(RegRunCfg, (run_cfg_value & ~32'h73) | 32'h1, RespSlverr, 4'hF,
                      "RUN_CFG sequential depth 0");
    host.read_expect(RegRunCfg, run_cfg_value, 32'hF3, RespOkay, "RUN_CFG after depth 0");
    zero_writes++;
  endtask

  // Every failed burst was dropped and counted for the draft alone, and PERF_CTRL clears both.
  // FAULT_INFO of both contexts is checked clear at done.
  task automatic check_squash_faults();
    logic [31:0] value[2];
    longint unsigned start = cycle;
    while (draft_nms_open() != 0 && cycle - start < 20_000) @(posedge clk);
    repeat (20) @(posedge clk);
    for (int c = 0; c < 2; c++) host.read_value(CtxBank[c] + CtxSquashFaults, value[c]);
    $display(
        "MEASURE squash_fault %0d failed draft reads over %0d squashes, SQUASH_FAULTS %0d and %0d",
        squash_faults_caused, squash_fault_squashes, value[0], value[1]);
    if (squash_faults_caused == 0) fail("no draft read was held at a squash request");
    if (value[1] != squash_faults_caused) begin
      fail($sformatf(
           "draft SQUASH_FAULTS %0d, %0d failed reads met a squash", value[1], squash_faults_caused
           ));
    end
    if (value[0] != 0) fail($sformatf("target SQUASH_FAULTS %0d, expected 0", value[0]));
    host.write_ok(RegPerfCtrl, 32'h1);
    for (int c = 0; c < 2; c++) begin
      host.read_expect(CtxBank[c] + CtxSquashFaults, 32'h0, '1, RespOkay,
                       "SQUASH_FAULTS after clear");
    end
  endtask

  task automatic run_case();
    string case_args;
    logic [31:0] value;
    logic [31:0] low;
    longint unsigned start;
    logic [31:0] accepted;
    logic [31:0] rejected;
    logic [31:0] steps;
    longint unsigned cycles;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR");
      return;
    end
    if (scenario == "lm_head") begin
      lm_head_scenario();
      return;
    end
    if (scenario == "rerun") begin
      rerun_scenario();
      return;
    end
    if (scenario == "reset_rerun") begin
      reset_rerun_scenario();
      return;
    end
    if ($value$plusargs("case_args=%s", case_args)) make_case(case_args);
    if (errors != 0) return;
    load_case();
    if (errors != 0) return;
    u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt");
    for (int c = 0; c < 2; c++) host.write_ok(CtxBank[c] + CtxRetryBudget, RetryBudget);
    if (scenario == "random") begin
      fault_expected = '{1'b1, 1'b1};
      armed_draft = 1;
      tree_changes = $test$plusargs("tree") || $test$plusargs("tree_weighted");
      tree_weighted = $test$plusargs("tree_weighted");
    end
    if (scenario == "switch_first_launch") begin
      switch_scenario();
      if (errors != 0) return;
    end else begin
      host.write_ok(RegIrqEnable, 32'h1F);
      host.write_ok(RegRunCtrl, 32'h1);
    end
    start = cycle;
    while (!done) begin
      if (irq === 1'b1) service_irq();
      follow_restarts();
      case (scenario)
        "none": ;
        "hold_kv": hold_scenario();
        "error_draft_read": error_scenario("draft_read");
        "error_draft_write": error_scenario("draft_write");
        "error_target_read": error_scenario("target_read");
        "random": random_scenario();
        "reject0_inflight": reject0_scenario();
        "depth_zero": depth_zero_scenario();
        "settings": settings_scenario();
        "switch_verify": switch_verify_scenario();
        "load_restart": load_restart_scenario();
        "switch_first_launch": ;
        default: begin
          fail({"unknown scenario ", scenario});
          return;
        end
      endcase
      repeat (16) @(posedge clk);
    end

    // Results
    if (abandoned) return;

    // A run that ends in tree mode may end with up to six accepted tokens pending, which the
    // history holds and COMMITTED, the target's KV length, does not
    if (tree_changes) begin
      host.read_value(RegCommitted, value);
      if (value > expected_committed || value + 6 < expected_committed) begin
        fail($sformatf(
             "COMMITTED %0d at done, the history holds %0d entries", value, expected_committed + 1
             ));
      end
      $display("MEASURE random_tree %0d tokens pending at done", expected_committed - value);
    end else begin
      host.read_expect(RegCommitted, expected_committed, '1, RespOkay, "COMMITTED at done");
    end
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, "GENERATED at done");
    host.read_expect(RegStatus, 32'h2, 32'h3, RespOkay, "STATUS at done");
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0) begin
      fail("token history differs from target-only decoding");
    end
    if (u_monitor.tokens_checked != expected_generated) begin
      fail($sformatf(
           "monitor checked %0d tokens of %0d", u_monitor.tokens_checked, expected_generated));
    end
    for (int c = 0; c < 2; c++) begin
      host.read_value(CtxBank[c] + CtxFaultInfo, value);
      if (!fault_expected[c] && value[31])
        fail($sformatf("context %0d FAULT_INFO 0x%08h", c, value));
      if (fault_expected[c] && scenario != "random" && faults[c] == 0) begin
        fail($sformatf("no fault of context %0d after the injected SLVERR", c));
      end
      if (fault_expected[c] && scenario != "random" && value[31] && value[3:0] != CauseSlverr) begin
        fail($sformatf("context %0d FAULT_INFO 0x%08h, expected cause %0d", c, value, CauseSlverr));
      end
    end
    host.read_value(RegAccepted, accepted);
    host.read_value(RegRejected, rejected);
    host.read_value(RegSquashes, value);
    host.read_value(RegSteps, steps);
    host.read_value(RegCyclesLo, low);
    cycles = low;
    $display("MEASURE accepted %0d", accepted);
    $display("MEASURE rejected %0d", rejected);
    $display("MEASURE acceptance %0.3f",
             accepted + rejected == 0 ? 0.0 : real'(accepted) / real'(accepted + rejected));
    if (coupling_mean >= 0.0) begin
      $display("MEASURE coupling %0.4f a token over %0d positions (model)", coupling_mean,
               coupling_positions);
    end
    $display("MEASURE squashes %0d", value);
    $display("MEASURE steps %0d", steps);
    $display("MEASURE cycles %0d", cycle - start);
    $display("MEASURE draft_steps %0d", u_monitor.steps_seen[1]);
    $display("MEASURE restart_worst_register %0d over %0d squashes", restart_worst, restarts_read);
    if (port_restarts != 0) begin
      $display("MEASURE restart_worst_ports %0d over %0d held squashes", port_restart_worst,
               port_restarts);
    end
    $display("MEASURE positions target %0d draft %0d", u_monitor.max_position[0],
             u_monitor.max_position[1]);

    // What each scenario has to have shown
    if ($test$plusargs("expect_parallel") && u_monitor.steps_seen[1] == 0) begin
      fail("the draft never ran a step");
    end
    if ($test$plusargs("expect_all_accept")) begin
      if (rejected != 0) fail($sformatf("%0d drafts rejected with the exact VQ copy", rejected));
      if (accepted == 0) fail("no draft accepted");
    end
    if ($test$plusargs("expect_squashes") && (value == 0 || rejected == 0)) begin
      fail($sformatf("%0d squashes and %0d rejections with the random draft", value, rejected));
    end
    if ($value$plusargs("expect_wrap=%d", low)) begin
      for (int c = 0; c < 2; c++) begin
        if (u_monitor.max_position[c] < int'(low)) begin
          fail($sformatf(
               "context %0d reached position %0d, the ring wraps at %0d",
               c,
               u_monitor.max_position[c],
               low
               ));
        end
      end
    end
    if (scenario == "hold_kv") begin
      if (port_restarts == 0)
        fail($sformatf("no squash with KV writes open in %0d holds", hold_attempts));
      if (restarts_read == 0) fail("no restart measured");
      if (port_restart_worst > longint'(RestartBudget)) begin
        fail($sformatf(
             "restarted draft asked for data %0d cycles after the last write response",
             port_restart_worst
             ));
      end
    end
    if (draft_expect) begin
      int unsigned bytes = 0;
      foreach (kv_bytes_checked[id]) bytes += kv_bytes_checked[id];
      $display("MEASURE draft_kv %0d bytes of %0d history-fed draft steps as the model, %0d differ",
               bytes, kv_bytes_checked.num(), kv_mismatches);
      if (bytes == 0) fail("no draft append checked against the model");
    end
    if (scenario == "reject0_inflight") begin
      reject0_results();
      if (squash_fault) check_squash_faults();
      if (port_restarts == 0) fail("no restart measured at the ports after a held squash");
      if (port_restart_worst > longint'(RestartBudget)) begin
        fail($sformatf(
             "restarted draft asked for data %0d cycles after the last write response",
             port_restart_worst
             ));
      end
    end
    if (scenario == "depth_zero") begin
      $display("MEASURE depth_zero %0d refused RUN_CFG pairs, %0d verifies checked", zero_writes,
               zero_verifies);
      if (zero_writes < 3) fail("fewer than three refused RUN_CFG writes during the run");
      if (zero_verifies < 2) fail("fewer than two verifies checked against the run's depth");
      host.read_expect(RegRunCfg, run_cfg_value, 32'hF3, RespOkay, "RUN_CFG at done");
    end
    if (scenario == "settings") begin
      $display("MEASURE settings %0d refused writes while running, %0d of them during a verify",
               setting_writes, setting_writes_in_verify);
      if (setting_writes < 2 * setting_name.size()) begin
        fail($sformatf("%0d refused setting writes, fewer than two a setting", setting_writes));
      end
      if (setting_writes_in_verify == 0) fail("no setting write during a verify");
      settings_when_stopped();
    end
    if (scenario == "switch_verify") begin
      if (switch_hold_model >= 0) hold_value_ring(switch_hold_model, 1'b0);
      $display(
          "MEASURE switch_verify %0d arms during verifies, %0d model switches at the ports, %0d of them during a verify",
          arms_in_verify, u_monitor.switches, switches_in_verify);
      $display("MEASURE switch_squashes %0d squashes met a pending draft model switch",
               switch_squashes);
      if (arms_in_verify == 0) fail("no draft model armed during a verify");
      if (u_monitor.switches == 0) fail("no draft model switch reached the ports");
      if (switch_squashes == 0) fail("no squash met a pending draft model switch");
      if (restarts_read == 0) fail("no restart measured after a squash");
    end
    if (scenario == "load_restart") load_restart_results();
    if (scenario == "switch_first_launch") begin
      $display("MEASURE switch %0d runs with the ARM at its distance from the first launch",
               switch_runs);
      if (u_monitor.switches <= switch_base_switches) begin
        fail("the last run switched to no new draft model at the ports");
      end
    end
    if (scenario == "random") begin
      $display(
          "MEASURE random %0d configuration changes, %0d draft switches armed, %0d model switches seen, SLVERR armed %0d target %0d draft, faults %0d target %0d draft",
          config_changes, switch_arms, u_monitor.switches, injected[0], injected[1], faults[0],
          faults[1]);
      if (faults[0] + faults[1] == 0) fail("no fault in the random run");
      if (u_monitor.switches == 0) fail("no draft model switch reached the ports");
      if (tree_changes) begin
        $display(
            "MEASURE random_tree %0d RUN_CFG writes of tree mode, %0d TREE_SHAPE writes, %0d target and %0d draft tree steps",
            tree_mode_writes, shape_changes, u_monitor.tree_steps[0], u_monitor.tree_steps[1]);
        if (tree_mode_writes == 0 || shape_changes == 0)
          fail("no tree mode or no TREE_SHAPE write among the random changes");
        if (u_monitor.tree_steps[0] == 0) fail("no tree verify in the random run");
      end
    end
  endtask

  initial begin
    int unsigned value;
    void'($value$plusargs("scenario=%s", scenario));
    squash_fault = $test$plusargs("squash_fault");
    if ($value$plusargs("cycles=%d", value)) watchdog_limit = value;
    if ($value$plusargs("progress=%d", value)) progress_period = value;
    if ($value$plusargs("change_min=%d", value)) change_min = value;
    if ($value$plusargs("change_max=%d", value)) change_max = value;
    start_host();
    if (scenario == "registers") test_registers();
    else if (scenario == "sample_registers") sample_registers_scenario();
    else run_case();
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
