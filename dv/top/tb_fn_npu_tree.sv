// Top-level tree-mode runs of fn_npu, one scenario per run chosen by +scenario=NAME
`timescale 1ns / 1ps

module tb_fn_npu_tree;
  import fn_axi_pkg::*;
  import fn_host_pkg::*;

  `include "npu_tb_regs.svh"

  localparam int unsigned ModeTree = 3;
  localparam int unsigned RetryBudget = 255;
  localparam longint unsigned DefaultWatchdog = 8_000_000;
  localparam string TbName = "tb_fn_npu_tree";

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
  addr_t nms_lo[4];
  addr_t nms_hi[4];

  // Tree counts of expect.txt, -1 where the model gives none
  typedef enum int {
    CountVerifies,
    CountTrees,
    CountOffchain,
    CountPending,
    CountPendingEnd,
    CountTrimmed
  } tree_count_e;
  localparam int unsigned TreeCounts = 6;
  localparam string TreeCountName[TreeCounts] = '{
      "verifies",
      "trees",
      "offchain",
      "pending",
      "pending_end",
      "trimmed"
  };
  int expected_tree[TreeCounts];
  logic [31:0] expected_shape;

  task automatic read_tree_counts();
    int fd;
    string key;
    string line;
    int value;
    foreach (expected_tree[i]) expected_tree[i] = -1;
    expected_shape = TreeShapeReset;
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      bit known = 1'b0;
      if (key == "shape") begin
        void'($fscanf(fd, "%h", expected_shape));
        continue;
      end
      foreach (TreeCountName[i]) begin
        if (key == TreeCountName[i]) begin
          void'($fscanf(fd, "%d", value));
          expected_tree[i] = value;
          known = 1'b1;
        end
      end
      if (!known) void'($fgets(line, fd));
    end
    $fclose(fd);
  endtask

  task automatic load_regions();
    int fd;
    string key;
    string line;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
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
        "nms": begin
          void'($fscanf(fd, "%d %h %h", a, b, c));
          nms_lo[a] = b;
          nms_hi[a] = c;
        end
        default:   void'($fgets(line, fd));
      endcase
    end
    $fclose(fd);
  endtask

  task automatic load_case();
    bit ok;
    load_images();
    read_expected_counts(expected_committed, expected_generated, expected_run_counts, ok);
    if (!ok) return;
    prompt_len = expected_committed + 1 - expected_generated;
    read_tree_counts();
    prompt_len = prompt_len + (expected_tree[CountPendingEnd] > 0 ? expected_tree[CountPendingEnd] :
        0);
    load_regions();
    u_monitor.load_case(case_dir);
    load_launches();
  endtask

  task automatic arm_draft(int number);
    bit ok;
    write_draft_registers(number, ok);
    if (ok) host.write_ok(CtxBank[1] + CtxArm, 32'h1);
  endtask

  // Launches of the run model (launches.txt)

  typedef struct {
    int p;
    int n;
    int floor;
    bit tree;
    int base;
    int lane_offset[8];
    int slot_offset[8];
    logic [7:0] visible[8];
    int tokens[8];
  } launch_t;
  launch_t model_launches[2][$];
  int model_order[$];
  bit launches_known = 1'b0;

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  task automatic load_launches();
    int fd;
    string key;
    int ctx;
    launch_t l;
    foreach (model_launches[c]) model_launches[c].delete();
    model_order.delete();
    launches_known = 1'b0;
    fd = $fopen({case_dir, "/launches.txt"}, "r");
    if (fd == 0) return;
    launches_known = 1'b1;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      string lanes;
      string slots;
      string rows;
      if (key != "step") begin
        fail({"unknown key in launches.txt: ", key});
        break;
      end
      void'($fscanf(fd, "%d %d %d %d %s", ctx, l.p, l.n, l.floor, key));
      l.tree = key == "region";
      l.base = l.p;
      for (int i = 0; i < 8; i++) begin
        l.lane_offset[i] = i;
        l.slot_offset[i] = i;
        l.visible[i] = 8'((16'h1 << (i + 1)) - 1);
        l.tokens[i] = -1;
      end
      if (l.tree) begin
        // The packed region_t that may follow the rows gives nothing more
        void'($fscanf(fd, "%d %s %s %s %s", l.base, lanes, slots, rows, key));
        if (key != "tokens") void'($fscanf(fd, "%s", key));
        for (int i = 0; i < 8; i++) begin
          l.lane_offset[i] = hex_digit(lanes[i]);
          l.slot_offset[i] = hex_digit(slots[i]);
          l.visible[i] = 8'(hex_digit(rows[2*i]) * 16 + hex_digit(rows[2*i+1]));
        end
      end
      for (int i = 0; i < l.n; i++) void'($fscanf(fd, "%d", l.tokens[i]));
      model_launches[ctx].push_back(l);
      model_order.push_back(ctx);
    end
    $fclose(fd);
    $display("launches.txt: %0d target and %0d draft launches", model_launches[0].size(),
             model_launches[1].size());
  endtask

  // Launches at the controller's launch port

  typedef struct {
    int ctx;
    longint unsigned at;
    int history;
    launch_t l;
  } seen_t;
  seen_t seen_launches[$];

  function automatic launch_t from_step(fn_pkg::step_t step);
    launch_t l;
    l.p = int'(step.position);
    l.n = int'(step.tokens);
    l.floor = int'(step.floor);
    l.base = int'(step.region.base);
    l.tree = 1'b0;
    for (int i = 0; i < 8; i++) begin
      l.lane_offset[i] = int'(step.region.lane_offset[i]);
      l.slot_offset[i] = int'(step.region.slot_offset[i]);
      l.visible[i] = step.region.visible[i];
      l.tokens[i] = int'(step.token_ids[i]);
    end
    return l;
  endfunction

  // Lanes and region slots past the step are free
  function automatic bit same_launch(launch_t a, launch_t b);
    int used;
    if (a.p != b.p || a.n != b.n || a.floor != b.floor || a.base != b.base) return 1'b0;
    used = a.p + a.n - a.base;
    for (int i = 0; i < a.n; i++) begin
      if (a.tokens[i] != b.tokens[i] || a.lane_offset[i] != b.lane_offset[i]) return 1'b0;
      for (int j = 0; j < used && j < 8; j++) if (a.visible[i][j] != b.visible[i][j]) return 1'b0;
    end
    for (int j = 0; j < used && j < 8; j++) if (a.slot_offset[j] != b.slot_offset[j]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string launch_text(launch_t l);
    string text = $sformatf("P %0d n %0d F %0d B %0d lanes", l.p, l.n, l.floor, l.base);
    for (int i = 0; i < l.n; i++) text = {text, $sformatf(" %0d", l.lane_offset[i])};
    text = {text, " rows"};
    for (int i = 0; i < l.n; i++) text = {text, $sformatf(" %02h", l.visible[i])};
    text = {text, " tokens"};
    for (int i = 0; i < l.n; i++) text = {text, $sformatf(" %0d", l.tokens[i])};
    return text;
  endfunction

  // Each launch must be the model's next one of its context. A relaunch after a fault repeats a
  // launch of the last few, so the comparison may step back to it.
  localparam int unsigned RelaunchReach = 12;
  bit compare_launches = 1'b0;
  int launch_index[2] = '{0, 0};
  int unsigned launch_mismatches = 0;
  int unsigned launch_rewinds = 0;

  function automatic void compare_launch(int ctx, launch_t l);
    int at = launch_index[ctx];
    if (at < model_launches[ctx].size() && same_launch(l, model_launches[ctx][at])) begin
      launch_index[ctx]++;
      return;
    end
    for (int j = at - 1; j >= 0 && j >= at - int'(RelaunchReach); j--) begin
      if (same_launch(l, model_launches[ctx][j])) begin
        launch_index[ctx] = j + 1;
        launch_rewinds++;
        return;
      end
    end
    launch_mismatches++;
    if (launch_mismatches <= 5) begin
      fail($sformatf(
           "context %0d launch %0d: %s, the model's %s",
           ctx,
           at,
           launch_text(
               l
           ),
           at < model_launches[ctx].size() ? launch_text(
               model_launches[ctx][at]
           ) : "run has ended"
           ));
    end
    for (int j = at; j < model_launches[ctx].size() && j < at + int'(RelaunchReach); j++) begin
      if (same_launch(l, model_launches[ctx][j])) begin
        launch_index[ctx] = j + 1;
        return;
      end
    end
    launch_index[ctx]++;
  endfunction

  // Port-level tree statistics

  // Run settings as the register port took them
  logic [31:0] run_cfg_now = '0;
  longint unsigned run_cfg_written_at = 0;
  logic [31:0] shape_now = TreeShapeReset;
  logic [11:0] lite_aw_addr[$];
  logic [31:0] lite_w_data[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (lite.req.aw_valid && lite.rsp.aw_ready) lite_aw_addr.push_back(lite.req.aw.addr);
      if (lite.req.w_valid && lite.rsp.w_ready) lite_w_data.push_back(lite.req.w.data);
      if (lite.rsp.b_valid && lite.req.b_ready && lite_aw_addr.size() != 0 &&
          lite_w_data.size() != 0) begin
        logic [11:0] addr;
        logic [31:0] data;
        addr = lite_aw_addr.pop_front();
        data = lite_w_data.pop_front();
        if (lite.rsp.b_resp == RespOkay) begin
          if (addr == RegRunCfg) begin
            run_cfg_now = data;
            run_cfg_written_at = cycle;
          end
          if (addr == RegTreeShape) shape_now = data;
        end
      end
    end
  end

  function automatic int shape_nodes(logic [31:0] shape);
    return int'(shape[2:0]);
  endfunction

  // One record per target step, retries folded in
  typedef struct {
    launch_t l;
    longint unsigned at;
    int root_lane;
    int root;
    bit tree_mode;
    logic [31:0] shape;
    int draft_steps;
    int level_steps;
    bit draft_faulted;
    int accepted;
    int main;
    bit walked;
    bit cut;
  } verify_t;
  verify_t target_steps[$];
  bit tree_started = 1'b0;
  bit start_tree_mode = 1'b0;
  logic [31:0] start_shape;
  int tree_draft_steps = 0;
  int tree_level_steps = 0;
  int unsigned target_retries = 0;
  bit draft_fault_seen = 1'b0;
  int count[TreeCounts] = '{0, 0, 0, 0, 0, 0};
  int unsigned height_checked = 0;
  int unsigned height_errors = 0;
  int unsigned draft_steps_total = 0;
  int unsigned heights_total = 0;
  int unsigned kv_length_checked = 0;
  bit check_heights = 1'b1;

  function automatic bit is_level(launch_t l);
    return l.base != l.p;
  endfunction

  // Node lanes of a verify: lanes past the root. Node depth is its position past the root's, and
  // its parent is the deepest other node lane (or the root) it sees.
  function automatic int lane_position(launch_t l, int i);
    return l.base + l.lane_offset[i];
  endfunction

  function automatic int parent_lane(launch_t l, int root_lane, int i);
    int best = root_lane;
    for (int j = root_lane + 1; j < l.n; j++) begin
      if (j != i && l.visible[i][j-(l.base-l.p)] && lane_position(l, j) > lane_position(l, best))
        best = j;
    end
    return best;
  endfunction

  function automatic int tree_height(verify_t v);
    int h = 0;
    for (int i = v.root_lane + 1; i < v.l.n; i++)
    if (lane_position(v.l, i) - v.root > h) h = lane_position(v.l, i) - v.root;
    return h;
  endfunction

  // The accepted path from the root by the committed history, and its main-chain prefix
  function automatic void walk(ref verify_t v);
    int x = v.root_lane;
    int depth = 1;
    v.accepted = 0;
    v.main = 0;
    v.cut = 1'b0;
    forever begin
      int next = -1;
      if (!u_monitor.history.exists(v.root + depth)) begin
        v.cut = 1'b1;
        break;
      end
      for (int i = v.root_lane + 1; i < v.l.n; i++) begin
        if (parent_lane(
                v.l, v.root_lane, i
            ) == x && lane_position(
                v.l, i
            ) == v.root + depth && v.l.tokens[i] == u_monitor.history[v.root+depth]) begin
          next = i;
          break;
        end
      end
      if (next < 0) break;
      v.accepted++;
      if (next == v.root_lane + depth && v.main == depth - 1) v.main = depth;
      x = next;
      depth++;
    end
    v.walked = 1'b1;
  endfunction

  function automatic void close_verify(int index);
    verify_t v = target_steps[index];
    if (v.walked || v.l.n <= v.root_lane + 1) return;
    walk(v);
    target_steps[index] = v;
    if (v.tree_mode) count[CountOffchain] += v.accepted - v.main;
  endfunction

  // A run's last verify may have path nodes past MAX_TOKENS, which ACCEPTED and the off-chain
  // count take but the history does not show, so its nodes left unwalked are a tolerance
  function automatic int cut_slack();
    verify_t v;
    if (target_steps.size() == 0) return 0;
    v = target_steps[$];
    if (!v.walked || !v.cut) return 0;
    return v.l.n - v.root_lane - 1 - v.accepted;
  endfunction

  function automatic bit count_matches(int i, int value, int expected);
    if (i == CountOffchain) return value <= expected && expected <= value + cut_slack();
    return value == expected;
  endfunction

  function automatic void on_target_launch(launch_t l, int history);
    verify_t v;
    int nodes;
    if (target_steps.size() != 0 && target_steps[$].l.p == l.p) begin
      target_retries++;
      if (!same_launch(l, target_steps[$].l)) begin
        fail($sformatf(
             "relaunched target step %s differs from its first launch %s",
             launch_text(
                 l
             ),
             launch_text(
                 target_steps[$].l
             )
             ));
      end
      return;
    end
    if (target_steps.size() != 0) begin
      verify_t last;
      close_verify(target_steps.size() - 1);
      last = target_steps[$];

      // KV length after a verify: the root, its accepted main-chain prefix, and the pending tokens
      // lead the next step
      if (last.walked && last.tree_mode) begin
        kv_length_checked++;
        if (l.p != last.root + 1 + last.main || history - l.p != last.accepted - last.main) begin
          fail($sformatf(
               "target step after the tree verify at %0d starts at slot %0d with %0d pending, expected %0d with %0d (%0d accepted, %0d on the main chain)",
               last.l.p,
               l.p,
               history - l.p,
               last.root + 1 + last.main,
               last.accepted - last.main,
               last.accepted,
               last.main
               ));
        end
      end
    end
    v.l = l;
    v.at = cycle;
    v.root_lane = history - l.p;
    v.root = history;
    v.tree_mode = tree_started ? start_tree_mode : run_cfg_now[1:0] == 2'(ModeTree);
    v.shape = tree_started ? start_shape : shape_now;
    v.draft_steps = tree_draft_steps;
    v.level_steps = tree_level_steps;
    v.draft_faulted = draft_fault_seen;
    v.walked = 1'b0;
    v.accepted = 0;
    v.main = 0;
    // The prompt step's last lane is the first input, and the host wrote its history
    if (target_steps.size() == 0) v.root_lane = l.n - 1;
    if (v.root_lane < 0) v.root_lane = 0;
    v.root = l.p + v.root_lane;
    nodes  = l.n - v.root_lane - 1;
    if (target_steps.size() != 0) begin
      count[CountPending] += v.root_lane;
      if (nodes > 0) count[CountVerifies]++;
      if (nodes > 0 && v.tree_mode) begin
        int want = shape_nodes(v.shape);
        count[CountTrees]++;
        if (want > 7 - v.root_lane) begin
          count[CountTrimmed]++;
          want = 7 - v.root_lane;
        end
        if (nodes != want) begin
          fail($sformatf(
               "tree verify at %0d carries %0d nodes with %0d pending, shape 0x%08h gives %0d",
               l.p,
               nodes,
               v.root_lane,
               v.shape,
               want
               ));
        end

        // A tree of height h costs h draft steps: the level-0 step and one a level after it
        if (check_heights && !v.draft_faulted && v.draft_steps > 0) begin
          int h = tree_height(v);
          int steps = v.level_steps + 1;
          height_checked++;
          heights_total += h;
          draft_steps_total += steps;
          if (steps != h) begin
            height_errors++;
            if (height_errors <= 5) begin
              fail($sformatf(
                   "tree verified at %0d has height %0d and took %0d level steps after its level-0 step",
                   l.p,
                   h,
                   v.level_steps
                   ));
            end
          end
        end
      end
    end
    target_steps.push_back(v);
    tree_started = 1'b0;
    tree_draft_steps = 0;
    tree_level_steps = 0;
    draft_fault_seen = 1'b0;
  endfunction

  // A tree starts with its level-0 step, the last chain step before the level steps, so the
  // settings are taken again at every chain step of the draft
  function automatic void on_draft_launch(launch_t l);
    tree_draft_steps++;
    if (is_level(l)) begin
      tree_level_steps++;
    end else begin
      tree_started = 1'b1;
      start_tree_mode = run_cfg_now[1:0] == 2'(ModeTree);
      start_shape = shape_now;
      tree_level_steps = 0;
    end
  endfunction

  int unsigned launches_seen[2] = '{0, 0};
  int level_launches = 0;
  bit draft_in_level = 1'b0;
  int unsigned level_aborts = 0;
  int unsigned draft_aborts = 0;

  // Aborts of the draft, and whether a level step was running at each. A faulted draft leaves
  // the run in target-only mode until its relaunch, so from the first fault on the steps depend
  // on timing and only the stream and the port-level rules are checked.
  bit timed_steps = 1'b0;
  int trees_at_fault = -1;

  always @(posedge clk) begin
    if (rst_n && u_dut.abort[1]) begin
      draft_aborts++;
      if (draft_in_level) level_aborts++;
      if (scenario == "error_level" && !timed_steps) begin
        timed_steps = 1'b1;
        compare_launches = 1'b0;
        trees_at_fault = count[CountTrees];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.launch_valid && u_dut.launch_ready) begin
      seen_t s;
      int ctx;
      ctx = int'(u_dut.launch.ctx);
      s.ctx = ctx;
      s.at = cycle;
      s.history = u_monitor.history_last;
      s.l = from_step(u_dut.launch.step);
      u_monitor.note_launch(ctx, u_dut.launch.step);
      seen_launches.push_back(s);
      launches_seen[ctx]++;
      if (compare_launches) compare_launch(ctx, s.l);
      if (ctx == 0) on_target_launch(s.l, s.history);
      else begin
        on_draft_launch(s.l);
        draft_in_level = is_level(s.l);
        if (is_level(s.l)) level_launches++;
      end
    end
  end

  // Run state

  bit done = 1'b0;
  bit parked = 1'b0;
  int unsigned faults[2] = '{0, 0};
  bit fault_expected[2] = '{1'b0, 1'b0};
  bit park_expected = 1'b0;
  longint unsigned parked_at = 0;

  task automatic service_irq();
    logic [31:0] seen;
    logic [31:0] info;
    host.read_value(RegIrqStatus, seen);
    seen &= 32'h1F;
    if (seen == 0) return;
    host.write_ok(RegIrqStatus, seen);
    for (int c = 0; c < 2; c++) begin
      if (seen[IrqFault0+c]) begin
        faults[c]++;
        if (c == 1) draft_fault_seen = 1'b1;
        host.read_value(CtxBank[c] + CtxFaultInfo, info);
        $display("%0d: fault of context %0d, FAULT_INFO 0x%08h", cycle, c, info);
        if (!fault_expected[c]) fail($sformatf("fault of context %0d, FAULT_INFO 0x%08h", c, info));
        else if (info[3:0] != CauseSlverr)
          fail($sformatf("context %0d fault cause %0d, injected SLVERR", c, info[3:0]));
      end
      if (seen[IrqParked0+c]) begin
        $display("%0d: context %0d parked", cycle, c);
        if (c == 1 && park_expected && !parked) begin
          parked = 1'b1;
          parked_at = cycle;
        end else begin
          fail($sformatf("context %0d parked", c));
          done = 1'b1;
        end
      end
    end
    if (seen[IrqDone]) done = 1'b1;
  endtask

  task automatic steady_timing();
    host.ready_stall_pct = 0;
    u_lpddr.set_latency(u_lpddr.MeanLatency, 0);
    u_lpddr.set_backpressure(0);
    u_lpddr.set_refresh(0, 0);
    u_lpddr.reorder = 1'b0;
    u_lpddr.interleave = 1'b0;
  endtask

  // Scenarios

  // Host writes of changes.txt. "round R steps N" writes while STEPS reads N, in the target step
  // of round R - 1; with +change_at=level they are made instead between two level steps of the
  // tree that round verifies, which must give the same run. "round R generated N" writes once
  // GENERATED reaches N.
  typedef struct {
    int round;
    bit by_steps;
    int value;
    int first;
    int last;
  } change_t;
  change_t changes[$];
  string change_lines[$];
  bit change_at_level = 1'b0;
  bit with_changes = 1'b0;
  bit draft_preset = 1'b0;
  // STEPS counts on over runs without a reset between them
  logic [31:0] steps_at_start = '0;
  int unsigned changes_made = 0;
  int unsigned changes_mid_tree = 0;
  int leave_check_step = -1;
  int unsigned leave_pending = 0;
  int unsigned leaves_checked = 0;

  task automatic load_changes();
    int fd;
    string key;
    string line;
    fd = $fopen({case_dir, "/changes.txt"}, "r");
    if (fd == 0) begin
      fail("no changes.txt");
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      change_t change;
      int round;
      int value;
      string kind;
      if (line.len() < 2) continue;
      if ($sscanf(line, "round %d %s %d", round, kind, value) == 3) begin
        change.round = round;
        change.by_steps = kind == "steps";
        change.value = value;
        change.first = change_lines.size();
        change.last = change_lines.size();
        changes.push_back(change);
      end else if (changes.size() != 0) begin
        change_lines.push_back(line);
        changes[$].last = change_lines.size();
      end else begin
        fail({"changes.txt starts without a round: ", line});
      end
    end
    $fclose(fd);
  endtask

  task automatic apply_change(change_t change);
    for (int i = change.first; i < change.last; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      int number;
      if ($sscanf(change_lines[i], "W %h %h", addr, data) == 2) host.write_ok(addr, data);
      else if ($sscanf(change_lines[i], "draft %d", number) == 1) begin
        if (!draft_preset) arm_draft(number);
      end else fail({"unknown change action ", change_lines[i]});
    end
    changes_made++;
  endtask

  // Target steps so far, the prompt step first, so round R - 1 is target step R
  function automatic int target_step_count();
    return target_steps.size();
  endfunction

  task automatic changes_scenario();
    change_t change;
    logic [31:0] value;
    if (changes.size() == 0) return;
    change = changes[0];
    if (change.by_steps && change_at_level) begin
      // Between level steps of round R - 1's tree: target steps 0 to R - 1 launched and a level
      // step since
      if (target_step_count() < change.round) return;
      if (target_step_count() > change.round) begin
        fail($sformatf("round %0d began before a level step of its tree was seen", change.round));
        void'(changes.pop_front());
        return;
      end
      if (tree_level_steps == 0) return;
      apply_change(change);
      if (target_step_count() != change.round) begin
        fail($sformatf(
             "the change for round %0d landed after the tree's verify launched", change.round));
      end else changes_mid_tree++;
      $display("%0d: change for round %0d written after level step %0d of its tree", cycle,
               change.round, tree_level_steps);
    end else if (change.by_steps) begin
      host.read_value(RegSteps, value);
      value -= steps_at_start;
      if (value < change.value) return;
      if (value > change.value)
        fail($sformatf(
             "STEPS read %0d before the change for round %0d at %0d",
             value,
             change.round,
             change.value
             ));
      apply_change(change);
      $display("%0d: change for round %0d written at STEPS %0d", cycle, change.round, value);
    end else begin
      host.read_value(RegGenerated, value);
      if (value < change.value) return;
      apply_change(change);
      $display("%0d: change for round %0d written at GENERATED %0d", cycle, change.round, value);
    end
    void'(changes.pop_front());
    leave_check_step = target_step_count() + (change.by_steps && change_at_level ? 1 : 0);
  endtask

  // With +expect_leave_pending, the first target step after each change that leaves tree mode
  // must lead with pending tokens
  task automatic leave_follow();
    if (leave_check_step < 0 || target_step_count() <= leave_check_step) return;
    leaves_checked++;
    leave_pending += target_steps[leave_check_step].root_lane;
    $display("%0d: target step at %0d after the change leads with %0d pending tokens", cycle,
             target_steps[leave_check_step].l.p, target_steps[leave_check_step].root_lane);
    leave_check_step = -1;
  endtask

  // One SLVERR in a draft level step (on the draft's codebook reads) or in a tree verify (on the
  // target's weight streams), armed at the launch
  bit error_armed = 1'b0;
  int error_after = 1;
  int error_step = -1;
  launch_t error_launch;

  task automatic error_scenario(string which);
    if (error_armed || seen_launches.size() == 0) return;
    if (target_step_count() <= error_after) return;
    if (which == "level") begin
      seen_t s = seen_launches[$];
      if (s.ctx != 1 || !is_level(s.l) || cycle > s.at + 200) return;
      u_nms.add_error_range(nms_lo[1], nms_hi[1], RespSlverr, 1);
      fault_expected[1] = 1'b1;
      error_launch = s.l;
      error_step = seen_launches.size();
    end else begin
      seen_t s = seen_launches[$];
      if (s.ctx != 0 || s.l.n < 2 || !(s.l.base == s.l.p && s.l.n > 1 && !chain_like(
              s.l
          )) || cycle > s.at + 200)
        return;
      u_lpddr.add_error_range(target_streams_lo, target_streams_hi, RespSlverr, 1'b1, 1'b0, 1);
      fault_expected[0] = 1'b1;
      error_launch = s.l;
      error_step = seen_launches.size();
    end
    error_armed = 1'b1;
    $display("%0d: SLVERR armed in the %s step %s", cycle, which, launch_text(error_launch));
  endtask

  function automatic bit chain_like(launch_t l);
    for (int i = 0; i < l.n; i++) begin
      if (l.lane_offset[i] != i) return 1'b0;
      for (int j = 0; j < l.n; j++) if (l.visible[i][j] != (j <= i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // After the fault: a level-step fault rebuilds the tree from a chain step at the draft's
  // committed state, a verify fault relaunches the same tree
  task automatic error_results(string which);
    int next = -1;
    if (!error_armed) begin
      fail({"no SLVERR armed in a ", which, " step"});
      return;
    end
    for (int i = error_step; i < seen_launches.size(); i++) begin
      if (seen_launches[i].ctx == (which == "level" ? 1 : 0)) begin
        next = i;
        break;
      end
    end
    if (next < 0) begin
      fail("no relaunch after the injected error");
      return;
    end
    if (which == "level") begin
      $display("MEASURE error_level: %0d draft aborts, %0d of them in a level step", draft_aborts,
               level_aborts);
      if (level_aborts == 0) fail("no draft abort came in a level step");
      if (count[CountTrees] <= trees_at_fault) fail("no tree verified after the level-step fault");
      if (is_level(seen_launches[next].l)) begin
        fail($sformatf(
             "draft relaunched after a level-step fault with level step %s",
             launch_text(
                 seen_launches[next].l
             )
             ));
      end
    end else if (!same_launch(seen_launches[next].l, error_launch)) begin
      fail($sformatf(
           "verify relaunched as %s, the faulted one was %s",
           launch_text(
               seen_launches[next].l
           ),
           launch_text(
               error_launch
           )
           ));
    end
    $display("relaunch after the %s fault: %s", which, launch_text(seen_launches[next].l));
    if (faults[which=="level"?1 : 0] == 0) fail({"no fault after the SLVERR in the ", which});
  endtask

  // A draft parked by NMS SLVERRs while tokens are pending: armed at the draft's first launch
  // after a tree verify that left tokens pending, with more errors than the retry budget
  localparam int unsigned ParkBudget = 1;
  bit park_armed = 1'b0;
  int park_pending = -1;
  int park_step = -1;

  task automatic park_scenario();
    verify_t last;
    if (park_armed || target_step_count() < 2 || seen_launches.size() == 0) return;
    if (seen_launches[$].ctx != 1) return;
    close_verify(target_step_count() - 1);
    last = target_steps[$];
    if (!last.walked || !last.tree_mode || last.accepted == last.main) return;
    u_nms.add_error_range(nms_lo[1], nms_hi[1], RespSlverr, 1000);
    park_armed = 1'b1;
    park_pending = last.accepted - last.main;
    park_step = target_step_count();
    $display("%0d: NMS SLVERR armed with %0d tokens pending after the verify at %0d", cycle,
             park_pending, last.l.p);
  endtask

  // TREE_SHAPE writes: refused ones keep the shape, fields of nodes above n read back as written
  task automatic shape_registers();
    logic [31:0] legal[4] = '{32'h1110_0007, 32'h0000_0003, 32'h7777_2103, 32'h2103_2107};
    logic [31:0] refused[7] = '{
        32'h0000_0000,
        32'h0000_0011,
        32'h0000_0005,
        32'h0000_0202,
        32'h0111_1106,
        32'hFFFF_FFFF,
        32'h7654_3218
    };
    logic [31:0] now = TreeShapeReset;
    host.read_expect(RegTreeShape, TreeShapeReset, '1, RespOkay, "TREE_SHAPE at reset");
    foreach (legal[i]) begin
      host.write_expect(RegTreeShape, legal[i], RespOkay, 4'hF, $sformatf(
                        "TREE_SHAPE 0x%08h", legal[i]));
      now = legal[i] & 32'h7777_7777;
      host.read_expect(RegTreeShape, now, '1, RespOkay, $sformatf(
                       "TREE_SHAPE read back after 0x%08h", legal[i]));
      foreach (refused[j]) begin
        host.write_expect(RegTreeShape, refused[j], RespSlverr, 4'hF, $sformatf(
                          "TREE_SHAPE 0x%08h", refused[j]));
        host.read_expect(RegTreeShape, now, '1, RespOkay, $sformatf(
                         "TREE_SHAPE after the refused 0x%08h", refused[j]));
      end
    end

    // Bits outside the fields are dropped, and a value with them is still checked
    host.write_expect(RegTreeShape, 32'h8888_888B, RespOkay, 4'hF, "TREE_SHAPE 0x8888888B");
    host.read_expect(RegTreeShape, 32'h0000_0003, '1, RespOkay, "TREE_SHAPE read back 0x8888888B");
    host.write_expect(RegTreeShape, 32'h8888_889D, RespSlverr, 4'hF, "TREE_SHAPE 0x8888889D");
    host.read_expect(RegTreeShape, 32'h0000_0003, '1, RespOkay, "TREE_SHAPE after 0x8888889D");
  endtask

  // Target verify from its launch to its history write, for the figure runs
  bit verify_watch = 1'b0;
  longint verify_launch = -1;
  int verify_p = -1;
  int verify_n = 0;
  longint unsigned verify_cycles[int];

  always @(posedge clk) begin
    if (rst_n && verify_watch) begin
      if (u_dut.launch_valid && u_dut.launch_ready && u_dut.launch.ctx == 1'b0) begin
        verify_launch = longint'(cycle);
        verify_p = int'(u_dut.launch.step.position);
        verify_n = int'(u_dut.launch.step.tokens);
      end
      if (verify_launch >= 0 && lpw_req.aw_valid && lpw_rsp.aw_ready &&
          lpw_req.aw.id.client == ClientHistory) begin
        if (verify_n == 8 && !verify_cycles.exists(verify_p))
          verify_cycles[verify_p] = cycle - longint'(verify_launch);
        verify_launch = -1;
      end
    end
  end

  // Draft program bank at the run's first draft launch. ARM [2] and [3] (CTX_STATUS [17] and
  // [16]) must show a valid bank draft_bank, the one the program waiting since its arm while
  // idle was loaded into.
  int draft_bank = -1;
  int unsigned draft_launches_before = 0;
  bit bank_checked = 1'b0;

  task automatic check_draft_bank(string label);
    logic [31:0] arm;
    logic [31:0] status;
    host.read_value(CtxBank[1] + CtxArm, arm);
    host.read_value(CtxBank[1] + CtxStatus, status);
    bank_checked = 1'b1;
    $display("%0d: after the first draft launch of the %s ARM reads 0x%0h, CTX_STATUS 0x%08h",
             cycle, label, arm & 32'hF, status);
    if (arm[3:2] != {1'(draft_bank), 1'b1} || status[17:16] != {1'b1, 1'(draft_bank)}) begin
      fail($sformatf(
           "draft bank after its first launch of the %s: ARM 0x%0h, CTX_STATUS 0x%08h, expected bank %0d valid",
           label,
           arm & 32'hF,
           status,
           draft_bank
           ));
    end
  endtask

  // Draft stores of the data client near the store bases of gen_case.py --draft-store: program
  // A's BASE5, program B's BASE5 and program B's BASE6
  localparam int unsigned StoreAreas = 3;
  localparam addr_t StoreBase[StoreAreas] = '{
      addr_t'(32'h6000_0000),
      addr_t'(32'h6100_0000),
      addr_t'(32'h6200_0000)
  };
  localparam string StoreName[StoreAreas] = '{"A's BASE5", "B's BASE5", "B's BASE6"};
  int unsigned draft_stores[StoreAreas];

  always @(posedge clk) begin
    if (rst_n && lpw_req.aw_valid && lpw_rsp.aw_ready && lpw_req.aw.id.client == ClientData &&
        lpw_req.aw.id.ctx == 1'b1) begin
      for (int i = 0; i < int'(StoreAreas); i++) begin
        if (lpw_req.aw.addr >= StoreBase[i] && lpw_req.aw.addr < StoreBase[i] + 4096)
          draft_stores[i]++;
      end
    end
  end

  task automatic check_stores(string label, int unsigned expected[StoreAreas]);
    $display("MEASURE %s: draft store bursts at A's BASE5 %0d, B's BASE5 %0d, B's BASE6 %0d",
             label, draft_stores[0], draft_stores[1], draft_stores[2]);
    for (int i = 0; i < int'(StoreAreas); i++) begin
      if ((expected[i] == 0) != (draft_stores[i] == 0)) begin
        fail($sformatf(
             "%0d draft store bursts at %s (0x%0h) in the %s, expected %s",
             draft_stores[i],
             StoreName[i],
             StoreBase[i],
             label,
             expected[i] == 0 ? "none" : "some"
             ));
      end
    end
  endtask

  // One SLVERR on the second token-history read burst of the run, which is issued again. The
  // history client carries no context of its own, so the burst is known by its order: the
  // target's prompt read comes first and the draft's prompt read second, and the draft's first
  // launch shows afterwards which one failed. +error_delay=N answers the failing burst N cycles
  // late, so that the target can commit its first token before the draft launches.
  task automatic arm_history_error();
    lp_id_t value = '0;
    lp_id_t mask = '0;
    int unsigned delay = 0;
    value.client = ClientHistory;
    mask.client  = rd_client_e'(2'b11);
    void'($value$plusargs("error_delay=%d", delay));
    u_lpddr.fail_reads_of(8'(value), 8'(mask), RespSlverr, 1, 1, delay);
  endtask

  task automatic history_error_results();
    int first = -1;
    foreach (seen_launches[i]) begin
      if (seen_launches[i].ctx == 1) begin
        first = i;
        break;
      end
    end
    $display("MEASURE history_error: %0d errors injected, first draft launch %s",
             u_lpddr.rules.errors_injected, first < 0 ? "none" : launch_text(seen_launches[first].l
             ));
    if (u_lpddr.rules.errors_injected != 1)
      fail($sformatf("%0d history read errors injected, one wanted", u_lpddr.rules.errors_injected
           ));
    if (first < 0) begin
      fail("the draft never launched");
    end else if (seen_launches[first].l.p != 0 || seen_launches[first].l.n != int'(prompt_len) + 1 ||
                 is_level(
            seen_launches[first].l
        )) begin
      fail($sformatf(
           "the draft's first launch %s is not the level-0 step over the %0d prompt tokens and the root",
           launch_text(
               seen_launches[first].l
           ),
           prompt_len
           ));
    end
  endtask

  // Run and results

  logic [31:0] counters_at_start[4];
  localparam logic [11:0] CounterRegs[4] = '{RegAccepted, RegRejected, RegSquashes, RegSteps};
  localparam string CounterNames[4] = '{"ACCEPTED", "REJECTED", "SQUASHES", "STEPS"};
  logic [31:0] run_counts[4];

  // One run of the case in case_dir from its host writes to done
  task automatic one_run(string label, bit steady);
    logic [31:0] value;
    longint unsigned start;
    load_case();
    if (errors != 0) return;
    if (steady) steady_timing();
    else u_lpddr.set_refresh(u_lpddr.RefreshPeriod, u_lpddr.RefreshCycles);
    apply_host_writes("host.txt", draft_preset);
    if (errors + host.errors != 0) begin
      fail({label, ": a set-up write was refused, so the run is not started"});
      return;
    end
    for (int c = 0; c < 2; c++) host.write_ok(CtxBank[c] + CtxRetryBudget, RetryBudget);
    if (scenario == "park") host.write_ok(CtxBank[1] + CtxRetryBudget, ParkBudget);
    if (with_changes) load_changes();
    if ($value$plusargs("latency=%d", value)) u_lpddr.set_latency(value, 0);
    if (scenario == "history_error") arm_history_error();
    foreach (draft_stores[i]) draft_stores[i] = 0;
    draft_launches_before = launches_seen[1];
    bank_checked = 1'b0;
    foreach (CounterRegs[i]) host.read_value(CounterRegs[i], counters_at_start[i]);
    steps_at_start = counters_at_start[3];
    host.write_ok(RegIrqEnable, 32'h1F);
    done = 1'b0;
    compare_launches = launches_known && !$test$plusargs("no_launches");
    start = cycle;
    host.write_ok(RegRunCtrl, 32'h1);
    while (!done) begin
      if (irq === 1'b1) service_irq();
      if (draft_bank >= 0 && !bank_checked && launches_seen[1] > draft_launches_before)
        check_draft_bank(label);
      if (with_changes) begin
        changes_scenario();
        leave_follow();
      end
      case (scenario)
        "none", "figure_verify", "figure_accept", "chain_equal", "changes", "second_program",
            "history_error":
        ;
        "error_level": error_scenario("level");
        "error_verify": error_scenario("verify");
        "park": park_scenario();
        default: begin
          fail({"unknown scenario ", scenario});
          return;
        end
      endcase
      @(posedge clk);
    end
    if (target_step_count() != 0) close_verify(target_step_count() - 1);
    if (draft_bank >= 0 && !bank_checked) fail({"the draft never launched in the ", label});
    foreach (CounterRegs[i]) begin
      host.read_value(CounterRegs[i], value);
      run_counts[i] = value - counters_at_start[i];
    end
    check_results(label, cycle - start);
  endtask

  // Counts of a change from target-only mode, from the steps at the ports. STEPS already reads
  // the change's value while round R - 2's commit waits for its history write, so the write may
  // be taken at round R - 1 and the model's counts depend on timing.
  task automatic check_port_counts(string label, logic [31:0] committed, logic [31:0] generated,
                                   bit faulted);
    int accepted = 0;
    int nodes_total = 0;
    int after = 0;
    int first_after = -1;
    int last_entry = int'(prompt_len + generated) - 1;
    int kv_length = last_entry;
    for (int i = 1; i < target_step_count(); i++) begin
      verify_t v = target_steps[i];
      int nodes = v.l.n - v.root_lane - 1;
      if (v.at > run_cfg_written_at) begin
        after++;
        if (first_after < 0) first_after = i - 1;
        if (nodes <= 0 || !v.tree_mode)
          fail($sformatf(
               "target step at %0d, launched after the RUN_CFG write, verifies no tree", v.l.p));
      end else if (v.at < run_cfg_written_at && nodes > 0) begin
        fail($sformatf("target step at %0d carries drafts before the RUN_CFG write", v.l.p));
      end
      if (nodes > 0) begin
        accepted += v.accepted;
        nodes_total += nodes;
      end
    end
    if (target_step_count() > 1 && target_steps[$].tree_mode) begin
      verify_t v = target_steps[$];
      int kept = last_entry - v.root;
      kv_length = v.root + 1 + (v.main < kept - 1 ? v.main : kept - 1);
    end
    $display(
        "MEASURE %s: change taken at round %0d, %0d target steps after it, %0d walked accepted of %0d nodes",
        label, first_after, after, accepted, nodes_total);
    if (after == 0) fail({"no target step after the change in the ", label});
    if (count[CountTrees] != after || count[CountVerifies] != after) begin
      fail($sformatf(
           "%0d verifies and %0d trees in the %s, %0d target steps after the change",
           count[CountVerifies],
           count[CountTrees],
           label,
           after
           ));
    end
    if (int'(run_counts[0]) < accepted || int'(run_counts[0]) > accepted + cut_slack() ||
        int'(run_counts[0] + run_counts[1]) != nodes_total) begin
      fail($sformatf(
           "ACCEPTED %0d REJECTED %0d in the %s, the verifies walk %0d accepted of %0d nodes",
           run_counts[0],
           run_counts[1],
           label,
           accepted,
           nodes_total
           ));
    end
    if (!faulted && run_counts[3] != launches_seen[0] + launches_seen[1]) begin
      fail($sformatf(
           "STEPS %0d in the %s, %0d launches at the ports",
           run_counts[3],
           label,
           launches_seen[0] + launches_seen[1]
           ));
    end
    if (int'(committed) != kv_length)
      fail($sformatf(
           "COMMITTED %0d at done in the %s, the last verify gives %0d", committed, label, kv_length
           ));
  endtask

  task automatic check_results(string label, longint unsigned cycles);
    logic [31:0] committed;
    logic [31:0] generated;
    bit faulted = faults[0] + faults[1] != 0;
    bit port_counts = $test$plusargs("counts_at_ports") && with_changes;
    if (!port_counts)
      host.read_expect(RegCommitted, expected_committed, '1, RespOkay, {"COMMITTED at done, ", label
                       });
    host.read_expect(RegGenerated, expected_generated, '1, RespOkay, {"GENERATED at done, ", label
                     });
    host.read_expect(RegStatus, 32'h2, 32'h3, RespOkay, {"STATUS at done, ", label});
    if (u_lpddr.compare_image({case_dir, "/history.img"}) != 0)
      fail({"token history differs from target-only decoding, ", label});
    if (u_monitor.tokens_checked != expected_generated) begin
      fail($sformatf(
           "monitor checked %0d tokens of %0d, %s",
           u_monitor.tokens_checked,
           expected_generated,
           label
           ));
    end

    // Counters: ACCEPTED and REJECTED always as the model's, SQUASHES and STEPS without faults
    for (int i = 0; i < 4; i++) begin
      if (expected_run_counts[i] < 0 || parked || timed_steps) continue;
      if (i >= 2 && faulted) continue;
      // The draft's prompt step is lost with its failed history read, so only STEPS differs
      if (i == 3 && scenario == "history_error") continue;
      if (port_counts && i != 2) continue;
      if (run_counts[i] != 32'(expected_run_counts[i])) begin
        fail($sformatf(
             "%s %0d in the %s, the run model gives %0d",
             CounterNames[i],
             run_counts[i],
             label,
             expected_run_counts[i]
             ));
      end
    end

    // Tree counts at the ports against the model's, except after adaptive parallel rounds,
    // where the model gives no ACCEPTED because the steps depend on timing
    host.read_value(RegCommitted, committed);
    host.read_value(RegGenerated, generated);
    count[CountPendingEnd] = int'(prompt_len + generated) - 1 - int'(committed);
    for (int i = 0; i < int'(TreeCounts); i++) begin
      if (expected_tree[i] < 0 || parked || timed_steps || expected_run_counts[0] < 0 ||
          port_counts)
        continue;
      if (!count_matches(i, count[i], expected_tree[i])) begin
        fail($sformatf(
             "%s %0d at the ports in the %s, the run model gives %0d",
             TreeCountName[i],
             count[i],
             label,
             expected_tree[i]
             ));
      end
    end
    if (port_counts) check_port_counts(label, committed, generated, faulted);
    if (compare_launches) begin
      for (int c = 0; c < 2; c++) begin
        if (launch_index[c] != model_launches[c].size()) begin
          fail($sformatf(
               "context %0d reached launch %0d of the model's %0d, %s",
               c,
               launch_index[c],
               model_launches[c].size(),
               label
               ));
        end
      end
    end

    $display(
        "MEASURE %s: %0d tokens in %0d cycles, ACCEPTED %0d REJECTED %0d SQUASHES %0d STEPS %0d",
        label, u_monitor.tokens_checked, cycles, run_counts[0], run_counts[1], run_counts[2],
        run_counts[3]);
    $display(
        "MEASURE %s: verifies %0d trees %0d offchain %0d pending %0d pending_end %0d trimmed %0d (model %0d %0d %0d %0d %0d %0d)",
        label, count[0], count[1], count[2], count[3], count[4], count[5], expected_tree[0],
        expected_tree[1], expected_tree[2], expected_tree[3], expected_tree[4], expected_tree[5]);
    $display(
        "MEASURE %s: %0d trees checked for height, %0d draft steps for %0d levels, %0d KV lengths after a verify checked",
        label, height_checked, draft_steps_total, heights_total, kv_length_checked);
    $display(
        "MEASURE %s: %0d launches compared (%0d target, %0d draft), %0d relaunches, %0d target retries",
        label, launch_index[0] + launch_index[1], launch_index[0], launch_index[1], launch_rewinds,
        target_retries);
  endtask

  // Flags of what each run must have shown
  task automatic check_expectations();
    int low;
    if ($test$plusargs("expect_offchain") && expected_tree[CountOffchain] <= 0)
      fail("the case has no off-chain acceptance");
    if ($test$plusargs("expect_pending") && expected_tree[CountPending] <= 0)
      fail("the case has no pending tokens");
    if ($test$plusargs("expect_trimmed") && expected_tree[CountTrimmed] <= 0)
      fail("the case has no trimmed tree");
    if ($test$plusargs("expect_trees") && count[CountTrees] == 0) fail("no tree verified");
    if ($test$plusargs("expect_heights") && height_checked == 0) fail("no tree height checked");
    if ($test$plusargs("expect_level_steps") && level_launches == 0)
      fail("no draft level step launched");
    if ($value$plusargs("expect_wrap=%d", low)) begin
      for (int c = 0; c < 2; c++) begin
        if (u_monitor.max_position[c] < low) begin
          fail($sformatf(
               "context %0d reached position %0d, the ring wraps at %0d",
               c,
               u_monitor.max_position[c],
               low
               ));
        end
      end
    end
    if (with_changes) begin
      $display(
          "MEASURE changes %0d made, %0d between level steps, %0d leaves with %0d tokens pending",
          changes_made, changes_mid_tree, leaves_checked, leave_pending);
      if (changes.size() != 0) fail($sformatf("%0d changes never made", changes.size()));
      if (change_at_level && changes_mid_tree == 0) fail("no change made between level steps");
      if ($test$plusargs("expect_leave_pending") && leave_pending == 0)
        fail("tree mode was left with no token pending");
    end
    if (scenario == "park") begin
      int after = 0;
      if (!park_armed) fail("no verify left tokens pending for the park");
      if (!parked) fail("the draft was not parked");
      foreach (target_steps[i]) begin
        if (parked && target_steps[i].at > parked_at &&
            target_steps[i].l.n > target_steps[i].root_lane + 1)
          after++;
      end
      $display(
          "MEASURE park: %0d tokens pending at the errors, draft faults %0d, parked at %0d, first target step after leads with %0d",
          park_pending, faults[1], parked_at,
          park_step < target_step_count() ? target_steps[park_step].root_lane : -1);
      if (park_step < 0 || park_step >= target_step_count() ||
          target_steps[park_step].root_lane != park_pending) begin
        fail("the target step after the pending verify does not lead with its pending tokens");
      end
      if (after != 0) fail($sformatf("%0d target steps carry drafts after the park", after));
    end
  endtask

  task automatic run_scenario();
    string case_args;
    string other_args;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR");
      return;
    end
    change_at_level = $test$plusargs("change_at=level") || $test$plusargs("change_at_level");
    with_changes = scenario == "changes";
    void'($value$plusargs("draft_bank=%d", draft_bank));
    if (scenario == "second_program") begin
      second_program_scenario();
      return;
    end
    if (scenario == "figure_verify" || scenario == "figure_accept" || scenario == "chain_equal") begin
      figure_scenario();
      return;
    end
    if ($value$plusargs("case_args=%s", case_args)) make_case(case_args);
    if (errors != 0) return;
    if (scenario == "error_level" || scenario == "error_verify") begin
      void'($value$plusargs("error_after=%d", error_after));
      check_heights = 1'b1;
    end
    if (scenario == "park") begin
      fault_expected[1] = 1'b1;
      park_expected = 1'b1;
    end
    one_run(scenario, 1'b0);
    if (scenario == "history_error") history_error_results();
    if (errors != 0) return;
    check_expectations();
    if (scenario == "error_level") error_results("level");
    if (scenario == "error_verify") error_results("verify");
  endtask

  // Two runs without a reset between them. The first, in sequential mode, runs draft program A,
  // which stores to br5. Program B, which stores to br6, is then armed while idle with its own
  // BASE5 and BASE6, and the second run starts target-only and changes to tree mode, so B's
  // first launch is a level-0 step.
  task automatic second_program_scenario();
    string base = case_dir;
    string args[2];
    bit ok;
    bit met;
    if (!$value$plusargs(
            "case_args=%s", args[0]
        ) || !$value$plusargs(
            "other_args=%s", args[1]
        )) begin
      fail("second_program needs +case_args and +other_args");
      return;
    end
    for (int run = 0; run < 2; run++) begin
      case_dir = {base, run == 0 ? "/first" : "/second"};
      make_case(args[run]);
      if (errors != 0) return;
    end

    case_dir   = {base, "/first"};
    draft_bank = 1;
    one_run("first run", 1'b0);
    check_stores("first run", '{1, 0, 0});
    if (errors != 0) return;

    case_dir = {base, "/second"};
    write_draft_registers(2, ok);
    if (!ok) return;
    host.write_ok(CtxBank[1] + CtxArm, 32'h1);
    host.poll(CtxBank[1] + CtxArm, 32'h1, 32'h0, 200000, met);
    if (!met) fail("arm of program B still pending while idle");
    forget_run();
    draft_bank   = 0;
    draft_preset = 1'b1;
    with_changes = 1'b1;
    one_run("second run", 1'b0);
    check_stores("second run", '{0, 0, 1});
    if (u_lpddr.word_written(StoreBase[1])) fail("the word at program B's BASE5 was written");
    check_expectations();
  endtask

  // The model's launches through the port-level statistics, with the history of the case: the
  // counts that the runs compare with the model's must come out as the model's. No design runs.
  task automatic replay_scenario();
    string case_args;
    int history;
    bit ok;
    int index[2] = '{0, 0};
    int fd;
    string kind;
    logic [11:0] addr;
    logic [31:0] data;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR");
      return;
    end
    if ($value$plusargs("case_args=%s", case_args)) make_case(case_args);
    if (errors != 0) return;
    read_expected_counts(expected_committed, expected_generated, expected_run_counts, ok);
    read_tree_counts();
    prompt_len = expected_committed + 1 - expected_generated +
        (expected_tree[CountPendingEnd] > 0 ? expected_tree[CountPendingEnd] : 0);
    u_monitor.load_case(case_dir);
    load_launches();
    fd = $fopen({case_dir, "/host.txt"}, "r");
    while (fd != 0 && $fscanf(
        fd, "%s %h %h", kind, addr, data
    ) == 3) begin
      if (kind == "W" && addr == RegRunCfg) run_cfg_now = data;
      if (kind == "W" && addr == RegTreeShape) shape_now = data;
      if (kind == "P") void'($fscanf(fd, "%h", data));
    end
    if (fd != 0) $fclose(fd);
    foreach (u_monitor.expected_tokens[i]) u_monitor.history[i] = u_monitor.expected_tokens[i];
    history = -1;
    foreach (model_order[k]) begin
      int ctx = model_order[k];
      launch_t l = model_launches[ctx][index[ctx]];
      index[ctx]++;
      if (ctx == 1) begin
        on_draft_launch(l);
        if (is_level(l)) level_launches++;
        continue;
      end
      on_target_launch(l, history);
      close_verify(target_steps.size() - 1);
      history = target_steps[$].root + target_steps[$].accepted + 1;
    end
    // The run's last verify may be cut at MAX_TOKENS, so pending_end is left to the runs, which
    // take it from COMMITTED and GENERATED
    for (int i = 0; i < int'(TreeCounts); i++) begin
      if (i == CountPendingEnd) continue;
      if (expected_tree[i] >= 0 && !count_matches(i, count[i], expected_tree[i])) begin
        fail($sformatf(
             "replay: %s %0d, the run model gives %0d", TreeCountName[i], count[i], expected_tree[i]
             ));
      end
    end
    begin
      int accepted = 0;
      int rejected = 0;
      foreach (target_steps[i]) begin
        if (i == 0 || target_steps[i].l.n <= target_steps[i].root_lane + 1) continue;
        accepted += target_steps[i].accepted;
        rejected += target_steps[i].l.n - target_steps[i].root_lane - 1 - target_steps[i].accepted;
      end
      if (accepted > expected_run_counts[0] || expected_run_counts[0] > accepted + cut_slack() ||
          accepted + rejected != expected_run_counts[0] + expected_run_counts[1]) begin
        fail($sformatf(
             "replay: %0d accepted and %0d rejected, the run model gives %0d and %0d",
             accepted,
             rejected,
             expected_run_counts[0],
             expected_run_counts[1]
             ));
      end
      $display(
          "MEASURE replay: %0d launches, verifies %0d trees %0d offchain %0d pending %0d pending_end %0d trimmed %0d, %0d accepted %0d rejected, %0d heights and %0d KV lengths checked",
          model_order.size(), count[0], count[1], count[2], count[3], count[4], count[5], accepted,
          rejected, height_checked, kv_length_checked);
    end
    if (model_order.size() == 0) fail("replay: no launches in the case");
  endtask

  // Figures, two runs from reset of the same decoder and prompt: verify cycles of a 7-node tree
  // against an 8-token chain, and accepted tokens a verify of a 7-node tree against a 7-node
  // chain with the coarse draft
  localparam real VerifyBudget = 0.01;

  task automatic reset_run();
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    forget_run();
    run_cfg_now = '0;
    shape_now   = TreeShapeReset;
  endtask

  // Testbench state of a run, cleared for the next one
  task automatic forget_run();
    u_monitor.forget_steps();
    u_monitor.forget_case();
    u_monitor.new_run();
    u_monitor.tokens_checked = 0;
    seen_launches.delete();
    target_steps.delete();
    launch_index = '{0, 0};
    launch_rewinds = 0;
    launches_seen = '{0, 0};
    level_launches = 0;
    target_retries = 0;
    height_checked = 0;
    height_errors = 0;
    draft_steps_total = 0;
    heights_total = 0;
    kv_length_checked = 0;
    count = '{0, 0, 0, 0, 0, 0};
    tree_started = 1'b0;
    tree_draft_steps = 0;
    tree_level_steps = 0;
    done = 1'b0;
  endtask

  task automatic figure_scenario();
    string base = case_dir;
    string args[2];
    longint unsigned tree_cycles[int];
    longint unsigned chain_cycles[int];
    int accepted[2];
    int verifies[2];
    logic [31:0] counts[2][4];
    if (!$value$plusargs(
            "case_args=%s", args[0]
        ) || !$value$plusargs(
            "other_args=%s", args[1]
        )) begin
      fail("the figure runs need +case_args and +other_args");
      return;
    end
    for (int run = 0; run < 2; run++) begin
      case_dir = {base, run == 0 ? "/tree" : "/chain"};
      make_case(args[run]);
      if (errors != 0) return;
      if (run != 0) reset_run();
      verify_cycles.delete();
      verify_watch = 1'b1;
      one_run(run == 0 ? "tree run" : "chain run", scenario == "figure_verify");
      verify_watch = 1'b0;
      if (errors != 0) return;
      if (run == 0) check_expectations();
      if (run == 0) tree_cycles = verify_cycles;
      else chain_cycles = verify_cycles;
      accepted[run] = int'(run_counts[0]);
      counts[run]   = run_counts;
      verifies[run] = count[CountVerifies];
    end
    if (scenario == "figure_verify") begin
      int compared = 0;
      foreach (tree_cycles[p]) begin
        real ratio;
        if (!chain_cycles.exists(p)) continue;
        compared++;
        ratio = real'(tree_cycles[p]) / real'(chain_cycles[p]);
        $display("MEASURE verify_cycles at %0d: 7-node tree %0d, 8-token chain %0d, ratio %0.4f",
                 p, tree_cycles[p], chain_cycles[p], ratio);
        if (ratio > 1.0 + VerifyBudget || ratio < 1.0 - VerifyBudget) begin
          fail($sformatf(
               "tree verify at %0d takes %0d cycles, the chain verify %0d (over %0.0f%%)",
               p,
               tree_cycles[p],
               chain_cycles[p],
               VerifyBudget * 100
               ));
        end
      end
      if (compared == 0) fail("no 8-lane verify at one position in both runs");
    end else if (scenario == "chain_equal") begin
      // The chain shape commits as sequential mode at its depth, with the same ACCEPTED and
      // REJECTED, while its level-0 steps make its draft steps differ
      for (int i = 0; i < 2; i++) begin
        if (counts[0][i] != counts[1][i]) begin
          fail($sformatf(
               "%s %0d with the chain shape, %0d in sequential mode",
               CounterNames[i],
               counts[0][i],
               counts[1][i]
               ));
        end
      end
      if (verifies[0] != verifies[1])
        fail($sformatf(
             "%0d verifies with the chain shape, %0d in sequential mode", verifies[0], verifies[1]
             ));
      if (launches_seen[1] == 0) fail("the draft never launched");
      $display(
          "MEASURE chain_equal: ACCEPTED %0d REJECTED %0d and %0d verifies in both, STEPS %0d and %0d",
          counts[0][0], counts[0][1], verifies[0], counts[0][3], counts[1][3]);
    end else begin
      real tree_rate;
      real chain_rate;
      if (verifies[0] == 0 || verifies[1] == 0) begin
        fail("a figure run has no verify");
        return;
      end
      tree_rate  = real'(accepted[0]) / verifies[0];
      chain_rate = real'(accepted[1]) / verifies[1];
      $display("MEASURE accepted_per_verify tree %0.3f (%0d over %0d), chain %0.3f (%0d over %0d)",
               tree_rate, accepted[0], verifies[0], chain_rate, accepted[1], verifies[1]);
      if (tree_rate <= chain_rate) begin
        fail($sformatf(
             "the 7-node tree accepts %0.3f tokens a verify, the 7-node chain %0.3f",
             tree_rate,
             chain_rate
             ));
      end
    end
  endtask

  initial begin
    int unsigned value;
    void'($value$plusargs("scenario=%s", scenario));
    if ($value$plusargs("cycles=%d", value)) watchdog_limit = value;
    start_host();
    if (scenario == "shape_registers") shape_registers();
    else if (scenario == "replay") replay_scenario();
    else run_scenario();
    repeat (20) @(posedge clk);
    end_test();
  end

endmodule
