// Port monitor of fn_npu: token stream, KV ring reads, write drain and counter faults
`timescale 1ns / 1ps

module fn_npu_monitor
  import fn_axi_pkg::*;
#(
    parameter string Name = "monitor"
) (
    input logic       clk_i,
    input logic       rst_ni,
    input lite_req_t  lite_req_i,
    input lite_rsp_t  lite_rsp_i,
    input lp_rd_req_t rd0_req_i,
    input lp_rd_rsp_t rd0_rsp_i,
    input lp_rd_req_t rd1_req_i,
    input lp_rd_rsp_t rd1_rsp_i,
    input lp_wr_req_t wr_req_i,
    input lp_wr_rsp_t wr_rsp_i,
    input nm_rd_req_t nm_req_i,
    input nm_rd_rsp_t nm_rsp_i
);

  localparam int unsigned MaxModels = 4;
  localparam int unsigned MaxRings = 256;
  localparam int unsigned SpareSlots = 16;
  localparam logic [11:0] FaultInfoReg[2] = '{12'h278, 12'h478};
  localparam int unsigned CauseCounterOverflow = 7;
  localparam int unsigned CauseCounterAtEnd = 8;

  longint unsigned cycle = 0;
  int unsigned violations = 0;
  int unsigned report_limit = 5;
  int unsigned kind_count[string];

  // Each kind of violation is printed a few times and counted always
  function automatic void violation(string kind, string what);
    violations++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    if (kind_count[kind]++ < report_limit) $error("%s %0d: %s: %s", Name, cycle, kind, what);
  endfunction

  // Token history
  bit history_on = 1'b0;
  addr_t hist_base = '0;
  int unsigned hist_log2 = 10;
  int unsigned prompt_len = 1;
  int expected_tokens[$];
  int history[int];
  int committed = -1;
  int unsigned tokens_checked = 0;
  int unsigned token_errors = 0;
  int unsigned commits = 0;
  int history_last = -1;
  longint unsigned history_at = 0;
  localparam int unsigned HistoryQuiet = 64;

  // Counter faults: a well-formed program never ends or overflows with a counter out of step
  bit [15:0] causes_allowed = 16'hFFFF & ~(16'(1) << CauseCounterOverflow) &
      ~(16'(1) << CauseCounterAtEnd);
  int unsigned faults_seen[2][16];
  logic [11:0] lite_reads[$];

  // Models: tables, rings and the context that runs them
  int unsigned n_models = 0;
  int m_ctx[MaxModels];
  addr_t m_gammas[MaxModels];
  longint unsigned m_gammas_bytes[MaxModels];
  addr_t m_rope[MaxModels];
  int unsigned m_rope_log2[MaxModels];
  addr_t m_emb[MaxModels];
  int unsigned m_emb_log2[MaxModels];
  int unsigned m_vocab[MaxModels];
  int m_cap[MaxModels];
  int m_head_dim[MaxModels];
  addr_t m_kv_lo[MaxModels];
  addr_t m_kv_hi[MaxModels];
  longint unsigned m_ring_bytes[MaxModels];
  int unsigned m_rings[MaxModels];
  int m_slot_base[MaxModels];
  bit m_ring_kind[MaxModels][MaxRings];
  int seeds[2] = '{0, 0};

  // Slot state: the position it holds, the step that wrote it, and when it was rejected
  int slot_pos[];
  int slot_step[];
  longint slot_rejected[];

  // Steps, by id, as seen at the ports
  int current_step[2] = '{0, 0};
  int next_step = 1;
  int st_ctx[int];
  int st_model[int];
  longint unsigned st_start[int];
  bit st_other[int];
  bit st_final[int];
  int st_pos_min[int];
  int st_pos_max[int];
  int st_pos_count[int];
  int st_token[int];
  int st_tokens[int];
  int st_p[int];
  int st_n[int];
  int st_floor[int];
  int st_lt[int];
  int st_hist[int];
  longint st_prev_b[int];
  longint st_last_b[int];
  int unsigned st_writes[int];

  int cur_model[2] = '{-1, -1};
  int floor_of[int];
  int reject_from[int];
  int token_at[int][int];
  int max_position[2] = '{-1, -1};
  longint last_b[2] = '{-1, -1};
  int unsigned steps_seen[2] = '{0, 0};
  int unsigned switches = 0;

  // Statistics
  longint unsigned kv_read_beats = 0;
  longint unsigned kv_slots_checked = 0;
  longint unsigned kv_write_bytes = 0;
  int unsigned rejections = 0;
  int unsigned nms_outstanding = 0;
  longint unsigned nms_bursts = 0;

  // NMS bursts in flight, by ID in issue order, so their addresses tell whose reads they are
  addr_t nms_open[int][$];

  // Last AW and W handshakes of each step's data writes
  longint st_last_aw[int];
  longint st_last_w[int];

  // Tree steps: the region each launch carried, from the testbench's view of the launch. A
  // step whose region is the chain region is judged as every chain step.
  typedef struct {
    int p;
    int n;
    int floor;
    int base;
    int root;
    int lane_pos[8];
    int slot_pos[8];
    bit [7:0] visible[8];
    int tokens[8];
  } region_t;
  region_t launched[2];
  bit launch_tree[2] = '{1'b0, 1'b0};
  region_t st_region[int];
  int st_tree[int];
  int st_rope[int][$];
  int tree_serial[2] = '{0, 0};
  int tree_slots[$];
  int unsigned tree_steps[2] = '{0, 0};
  longint unsigned tree_slots_checked = 0;

  // Writes in flight
  typedef struct {
    int ctx;
    rd_client_e client;
    addr_t addr;
    int beats;
    int step;
    int model;
    longint unsigned issued;
    int id;
    int slots[$];
  } aw_t;
  aw_t aw_order[$];
  aw_t aw_open[int];
  lp_w_t w_waiting[$];
  int w_beat = 0;

  // Configuration

  task automatic set_history(addr_t base, int unsigned log2, int unsigned prompt);
    hist_base  = base;
    hist_log2  = log2;
    prompt_len = prompt;
    history_on = 1'b1;
  endtask

  // A new run rewrites the history from its prompt on
  task automatic new_run();
    committed = -1;
    history_last = -1;
    history.delete();
  endtask

  // Drops the models and the expected stream, ahead of another case in the same simulation
  task automatic forget_case();
    expected_tokens.delete();
    n_models = 0;
    foreach (m_rings[m]) m_rings[m] = 0;
    seeds = '{0, 0};
    cur_model = '{-1, -1};
    token_at.delete();
    floor_of.delete();
    reject_from.delete();
    tree_slots.delete();
    launch_tree = '{1'b0, 1'b0};
  endtask

  task automatic expect_token(int token);
    expected_tokens.push_back(token);
  endtask

  task automatic allow_cause(int cause, bit allowed);
    causes_allowed[cause] = allowed;
  endtask

  // Reads monitor.txt and the tokens of expect.txt from a decoding case
  task automatic load_case(string dir);
    int fd;
    string key;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    longint unsigned e;
    longint unsigned f;
    longint unsigned g;
    longint unsigned h;
    longint unsigned i;
    longint unsigned j;
    longint unsigned k;
    string line;
    fd = $fopen({dir, "/monitor.txt"}, "r");
    if (fd == 0) begin
      violation("config", {"cannot open ", dir, "/monitor.txt"});
      return;
    end
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "hist": begin
          void'($fscanf(fd, "%h %d", a, b));
          hist_base  = a;
          hist_log2  = int'(b);
          history_on = 1'b1;
        end
        "prompt": begin
          void'($fscanf(fd, "%d", a));
          prompt_len = int'(a);
        end
        "seed": begin
          void'($fscanf(fd, "%d %d", a, b));
          seeds[a] = int'(b);
        end
        "model": begin
          void'($fscanf(fd, "%d %d %h %d %h %d %h %d %d %d %d", a, b, c, d, e, f, g, h, i, j, k));
          add_model(int'(a), int'(b), c, d, e, int'(f), g, int'(h), int'(i), int'(j), int'(k));
        end
        "ring": begin
          void'($fscanf(fd, "%d %d %h", a, b, c));
          add_ring(int'(a), int'(b), c);
        end
        default: violation("config", {"unknown key in monitor.txt: ", key});
      endcase
    end
    $fclose(fd);
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(
          fd, "%s", key
      ) == 1) begin
        if (key == "token") begin
          void'($fscanf(fd, "%d", a));
          expected_tokens.push_back(int'(a));
        end else begin
          void'($fgets(line, fd));
        end
      end
      $fclose(fd);
    end
    allocate_slots();
  endtask

  function automatic void add_model(
      int number, int ctx, addr_t gammas, longint unsigned gammas_bytes, addr_t rope, int rope_log2,
      addr_t emb, int emb_log2, int vocab, int capacity, int head_dim);
    if (number >= int'(MaxModels)) begin
      violation("config", $sformatf("model %0d past the monitor's %0d", number, MaxModels));
      return;
    end
    m_ctx[number] = ctx;
    m_gammas[number] = gammas;
    m_gammas_bytes[number] = gammas_bytes;
    m_rope[number] = rope;
    m_rope_log2[number] = rope_log2;
    m_emb[number] = emb;
    m_emb_log2[number] = emb_log2;
    m_vocab[number] = vocab;
    m_cap[number] = capacity;
    m_head_dim[number] = head_dim;
    m_ring_bytes[number] = longint'(capacity) * head_dim;
    m_rings[number] = 0;
    if (number + 1 > int'(n_models)) n_models = number + 1;
  endfunction

  // Rings of a model follow each other at the ring size
  function automatic void add_ring(int number, int kind, addr_t base);
    int r = int'(m_rings[number]);
    if (r == 0) m_kv_lo[number] = base;
    else if (base != m_kv_lo[number] + r * m_ring_bytes[number]) begin
      violation("config", $sformatf(
                "ring %0d of model %0d at 0x%010h is not contiguous", r, number, base));
    end
    m_ring_kind[number][r] = kind[0];
    m_rings[number] = r + 1;
    m_kv_hi[number] = base + m_ring_bytes[number];
  endfunction

  function automatic void allocate_slots();
    int total = 0;
    for (int m = 0; m < int'(n_models); m++) begin
      m_slot_base[m] = total;
      total += int'(m_rings[m]) * m_cap[m];
    end
    slot_pos = new[total];
    slot_step = new[total];
    slot_rejected = new[total];
    foreach (slot_pos[k]) begin
      slot_pos[k] = -1;
      slot_step[k] = -1;
      slot_rejected[k] = -1;
    end

    // Seeded positions hold entries of the prompt, in the first model of each context
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < int'(n_models); m++) begin
        if (m_ctx[m] != c) continue;
        for (int p = 0; p < seeds[c]; p++) begin
          for (int r = 0; r < int'(m_rings[m]); r++) begin
            int k = m_slot_base[m] + r * m_cap[m] + p % m_cap[m];
            slot_pos[k]  = p;
            slot_step[k] = 0;
          end
        end
        break;
      end
    end
  endfunction

  // Queries for the testbench

  function automatic int step_of(int ctx);
    return current_step[ctx];
  endfunction

  function automatic int step_position(int id);
    return st_final.exists(id) && st_final[id] ?
        st_p[id] : (st_pos_count.exists(id) && st_pos_count[id] != 0 ? st_pos_min[id] : -1);
  endfunction

  function automatic int step_tokens(int id);
    return st_pos_count.exists(id) ? st_pos_count[id] : 0;
  endfunction

  function automatic longint step_start(int id);
    return st_start.exists(id) ? longint'(st_start[id]) : -1;
  endfunction

  // Last write response of the context before the step started
  function automatic longint step_previous_response(int id);
    return st_prev_b.exists(id) ? st_prev_b[id] : -1;
  endfunction

  function automatic int outstanding_writes(int ctx);
    int count = 0;
    foreach (aw_open[id]) if (aw_open[id].ctx == ctx && aw_open[id].client == ClientData) count++;
    return count;
  endfunction

  // NMS bursts in flight whose address lies in [lo, hi)
  function automatic int nms_outstanding_in(addr_t lo, addr_t hi);
    int count = 0;
    foreach (nms_open[id]) begin
      for (int i = 0; i < nms_open[id].size(); i++) begin
        if (nms_open[id][i] >= lo && nms_open[id][i] < hi) count++;
      end
    end
    return count;
  endfunction

  // Input token of a one-token step (its embedding row), -1 before it is read
  function automatic int step_token(int id);
    return st_token.exists(id) ? st_token[id] : -1;
  endfunction

  // Last cycle with an AW or W handshake of the step's data writes, -1 if none
  function automatic longint step_last_write(int id);
    longint last = -1;
    if (st_last_aw.exists(id)) last = st_last_aw[id];
    if (st_last_w.exists(id) && st_last_w[id] > last) last = st_last_w[id];
    return last;
  endfunction

  function automatic bit is_tree(int id);
    return st_region.exists(id);
  endfunction

  // Called at every launch handshake. Lane i of a step at slot P appends slot P + i, and the
  // region gives each lane's position and what the region slots hold.
  function automatic void note_launch(int ctx, fn_pkg::step_t step);
    region_t r;
    bit chain;
    r.p = int'(step.position);
    r.n = int'(step.tokens);
    r.floor = int'(step.floor);
    r.base = int'(step.region.base);
    r.root = ctx == 0 ? history_last - r.p : -1;
    chain = r.base == r.p;
    for (int i = 0; i < 8; i++) begin
      r.lane_pos[i] = r.base + int'(step.region.lane_offset[i]);
      r.slot_pos[i] = r.base + int'(step.region.slot_offset[i]);
      r.visible[i]  = step.region.visible[i];
      r.tokens[i]   = int'(step.token_ids[i]);
      if (i < r.n) begin
        if (step.region.lane_offset[i] != 3'(i) || step.region.slot_offset[i] != 3'(i)) chain = 0;
        for (int j = 0; j < r.n; j++) if (r.visible[i][j] != (j <= i)) chain = 1'b0;
      end
    end
    launched[ctx] = r;
    launch_tree[ctx] = !chain;
  endfunction

  // The step ids go on, but no step is open, as after a reset in the middle of a run
  function automatic void forget_steps();
    current_step = '{0, 0};
  endfunction

  function automatic int outstanding_kv_writes(int ctx);
    int count = 0;
    foreach (aw_open[id]) begin
      if (aw_open[id].ctx == ctx && aw_open[id].client == ClientData && aw_open[id].model >= 0)
        count++;
    end
    return count;
  endfunction

  function automatic int model_of_address(addr_t addr);
    for (int m = 0; m < int'(n_models); m++) begin
      if (m_rings[m] != 0 && addr >= m_kv_lo[m] && addr < m_kv_hi[m]) return m;
    end
    return -1;
  endfunction

  function automatic bit in_table(addr_t addr, addr_t base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // Steps

  function automatic void start_step(int ctx, int model);
    int id = next_step++;
    current_step[ctx] = id;
    st_ctx[id] = ctx;
    st_model[id] = model;
    st_start[id] = cycle;
    st_other[id] = 1'b0;
    st_final[id] = 1'b0;
    st_pos_min[id] = 0;
    st_pos_max[id] = -1;
    st_pos_count[id] = 0;
    st_token[id] = -1;
    st_tokens[id] = 0;
    st_lt[id] = committed;
    st_hist[id] = history_last;
    st_prev_b[id] = last_b[ctx];
    st_last_b[id] = -1;
    st_writes[id] = 0;
    steps_seen[ctx]++;
    st_rope[id] = {};
    if (launch_tree[ctx]) begin
      st_region[id] = launched[ctx];
      tree_steps[ctx]++;
    end else begin
      tree_serial[ctx]++;
    end
    launch_tree[ctx] = 1'b0;
    st_tree[id] = tree_serial[ctx];
  endfunction

  function automatic void note_rope(int id, int position);
    st_rope[id].push_back(position);
    if (st_pos_count[id] == 0 || position < st_pos_min[id]) st_pos_min[id] = position;
    if (position > st_pos_max[id]) st_pos_max[id] = position;
    st_pos_count[id]++;
  endfunction

  function automatic void note_token(int id, int token);
    if (st_token[id] != token) begin
      st_tokens[id]++;
      st_token[id] = token;
    end
  endfunction

  // Entries at positions from p on are rejected for the model, from cycle when
  function automatic void reject(int ctx, int model, int p, longint unsigned when);
    int key = ctx * MaxModels + model;
    if (reject_from.exists(key) && reject_from[key] >= 0 && reject_from[key] <= p) return;
    reject_from[key] = p;
    rejections++;
    for (int r = 0; r < int'(m_rings[model]); r++) begin
      for (int s = 0; s < m_cap[model]; s++) begin
        int k = m_slot_base[model] + r * m_cap[model] + s;
        if (slot_pos[k] >= p && slot_rejected[k] < 0) slot_rejected[k] = longint'(when);
      end
    end
  endfunction

  // Positions and window of the step are fixed at its first KV access
  function automatic void finalize_step(int id);
    int ctx = st_ctx[id];
    int m = st_model[id];
    int key = ctx * MaxModels + m;
    int span = m_cap[m] - int'(SpareSlots);
    if (st_final[id]) return;
    st_final[id] = 1'b1;
    if (is_tree(id)) begin
      finalize_tree_step(id);
    end else if (st_pos_count[id] == 0) begin
      violation("step", $sformatf(
                "context %0d step %0d touches its KV rings before its positions", ctx, id));
      st_p[id] = 0;
      st_n[id] = 1;
    end else begin
      st_p[id] = st_pos_min[id];
      st_n[id] = st_pos_count[id];
      if (st_pos_max[id] - st_pos_min[id] + 1 != st_pos_count[id] || st_n[id] > 8) begin
        violation("step", $sformatf(
                  "context %0d step %0d gathers positions %0d to %0d in %0d rows",
                  ctx,
                  id,
                  st_pos_min[id],
                  st_pos_max[id],
                  st_pos_count[id]
                  ));
      end
    end

    // A draft model switch starts from the floor max(0, Lt - W) with nothing valid above it
    if (cur_model[ctx] != m) begin
      if (cur_model[ctx] >= 0) begin
        int expected = st_lt[id] < 0 ? -1 : (st_lt[id] > span ? st_lt[id] - span : 0);
        int now = committed > span ? committed - span : 0;
        switches++;
        for (int k = m_slot_base[m]; k < m_slot_base[m] + int'(m_rings[m]) * m_cap[m]; k++) begin
          slot_pos[k] = -1;
          slot_step[k] = -1;
          slot_rejected[k] = -1;
        end
        floor_of[key] = st_p[id];
        if (expected >= 0 && st_p[id] != expected && st_p[id] != now) begin
          violation("window floor", $sformatf(
                    "context %0d switches to model %0d at position %0d, floor max(0, Lt - W) is %0d",
                    ctx,
                    m,
                    st_p[id],
                    expected
                    ));
        end
      end else begin
        floor_of[key] = 0;
      end
      cur_model[ctx]   = m;
      reject_from[key] = -1;
    end
    if (reject_from.exists(key) && reject_from[key] >= 0 && st_p[id] <= reject_from[key]) begin
      reject_from[key] = -1;
    end
    st_floor[id] = floor_of.exists(key) ? floor_of[key] : 0;

    // A chain step of the draft ends the tree before it, whose entries are never read again
    if (ctx == 1 && !is_tree(id)) begin
      foreach (tree_slots[i]) begin
        if (slot_step[tree_slots[i]] >= 0 && is_tree(
                slot_step[tree_slots[i]]
            ) && slot_rejected[tree_slots[i]] < 0)
          slot_rejected[tree_slots[i]] = longint'(st_start[id]);
      end
      tree_slots.delete();
    end

    // One-token steps carry their token, judged against the committed history
    if (st_n[id] == 1 && st_tokens[id] == 1 && !is_tree(id)) begin
      token_at[key][st_p[id]] = st_token[id];
      if (history.exists(st_p[id]) && history[st_p[id]] != st_token[id]) begin
        reject(ctx, m, st_p[id], cycle);
      end
    end
    if (is_tree(id)) begin
      for (int i = 0; i < st_n[id]; i++)
      if (st_region[id].lane_pos[i] > max_position[ctx])
        max_position[ctx] = st_region[id].lane_pos[i];
    end else if (st_p[id] + st_n[id] - 1 > max_position[ctx]) begin
      max_position[ctx] = st_p[id] + st_n[id] - 1;
    end
  endfunction

  // GATHER by position reads one table row for each lane's position
  function automatic void finalize_tree_step(int id);
    region_t r = st_region[id];
    int want[$];
    int seen[$];
    st_p[id] = r.p;
    st_n[id] = r.n;
    for (int i = 0; i < r.n; i++) want.push_back(r.lane_pos[i]);
    seen = st_rope[id];
    want.sort();
    seen.sort();
    if (want != seen) begin
      string text = "";
      foreach (seen[i]) text = {text, $sformatf(" %0d", seen[i])};
      text = {text, " for"};
      foreach (want[i]) text = {text, $sformatf(" %0d", want[i])};
      violation(
          "tree positions", $sformatf(
          "context %0d tree step %0d at slot %0d gathers positions%s", st_ctx[id], id, r.p, text));
    end
  endfunction

  // Window of a tree step: [max(F, p_min - W + 1), P + n) in slots
  function automatic int tree_window_start(int id);
    int m = st_model[id];
    int span = m_cap[m] - int'(SpareSlots);
    int low = st_region[id].lane_pos[0];
    int start;
    for (int i = 1; i < st_n[id]; i++)
    if (st_region[id].lane_pos[i] < low) low = st_region[id].lane_pos[i];
    start = low - span + 1;
    if (start < st_floor[id]) start = st_floor[id];
    if (start < 0) start = 0;
    return start;
  endfunction

  // Position that slot u of the window must hold: below the base, the committed prefix at the
  // slot equal to its position, and from the base on the region slot's position
  function automatic int tree_slot_position(int id, int u);
    region_t r = st_region[id];
    return u < r.base ? u : r.slot_pos[u-r.base];
  endfunction

  // Region slots below the step's own appends hold entries of its own tree, of the same context
  function automatic bit tree_slot_ok(int ctx, int id, int m, int ring, int slot, int u,
                                      addr_t addr);
    int k = m_slot_base[m] + ring * m_cap[m] + slot;
    int q = tree_slot_position(id, u);
    int writer = slot_step[k];
    tree_slots_checked++;
    if (u < st_region[id].base) return slot_ok(ctx, id, m, ring, slot, q, addr);
    if (u >= st_p[id]) begin
      if (writer != id || slot_pos[k] != q) begin
        violation("own append", $sformatf(
                  "context %0d tree step %0d reads slot %0d (ring %0d, 0x%010h) for position %0d before its own append",
                  ctx,
                  id,
                  u,
                  ring,
                  addr,
                  q
                  ));
        return 1'b0;
      end
      return 1'b1;
    end
    if (writer <= 0 || !st_ctx.exists(
            writer
        ) || st_ctx[writer] != ctx || st_tree[writer] != st_tree[id] || slot_pos[k] != q) begin
      violation("tree entry", $sformatf(
                "context %0d tree step %0d reads region slot %0d (ring %0d, 0x%010h) for position %0d, which holds %s",
                ctx,
                id,
                u,
                ring,
                addr,
                q,
                slot_pos[k] < 0 ? "no valid entry" : $sformatf(
                    "position %0d of step %0d, tree %0d against %0d",
                    slot_pos[k],
                    writer,
                    writer > 0 && st_tree.exists(
                        writer
                    ) ? st_tree[writer] : -1,
                    st_tree[id]
                )
                ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Slots [lo, hi) of a model's rings rejected from cycle when
  function automatic void reject_slots(int model, int lo, int hi, longint unsigned when);
    for (int u = lo; u < hi; u++) begin
      for (int r = 0; r < int'(m_rings[model]); r++) begin
        int k = m_slot_base[model] + r * m_cap[model] + ((u % m_cap[model]) + m_cap[model]) %
            m_cap[model];
        if (slot_rejected[k] < 0) slot_rejected[k] = longint'(when);
      end
    end
  endfunction

  // KV length after a tree verify: the root, then the main-chain nodes whose tokens the history
  // holds at their positions. Its other lanes' slots hold entries that are never read again.
  function automatic int tree_kv_length(int id);
    region_t r = st_region[id];
    int root;
    int m = 0;
    if (r.root < 0 || r.root >= r.n) return -1;
    root = r.lane_pos[r.root];
    for (int j = 1; r.root + j < r.n; j++) begin
      if (r.lane_pos[r.root+j] != root + j || !history.exists(
              root + j
          ) || history[root+j] != r.tokens[r.root+j])
        break;
      m = j;
    end
    return root + 1 + m;
  endfunction

  // Commits reject the target's unverified entries and the draft's entries whose tokens differ
  function automatic void on_commit(int length, longint unsigned when);
    int old = committed;
    int id = current_step[0];
    committed = length;
    commits++;
    if (id != 0 && is_tree(id) && st_final[id] && st_model[id] >= 0) begin
      int kv = tree_kv_length(id);
      if (kv < 0) begin
        violation("tree verify", $sformatf(
                  "target tree step %0d at slot %0d has no root lane (history ends at %0d)",
                  id,
                  st_p[id],
                  st_region[id].root + st_p[id]
                  ));
      end else begin
        reject(0, st_model[id], kv, when);
        reject_slots(st_model[id], kv, st_p[id] + st_n[id], when);
      end
    end else if (id != 0 && st_final[id] && st_model[id] >= 0 && st_p[id] + st_n[id] - 1 >= length &&
        st_p[id] < length) begin
      reject(0, st_model[id], length, when);
    end
    for (int m = 0; m < int'(n_models); m++) begin
      int key = 1 * MaxModels + m;
      if (m_ctx[m] != 1 || !token_at.exists(key)) continue;
      for (int p = (old < 0 ? 0 : old + 1); p <= length; p++) begin
        if (token_at[key].exists(p) && history.exists(p) && token_at[key][p] != history[p]) begin
          reject(1, m, p, when);
          break;
        end
      end
    end
  endfunction

  // Reads

  function automatic int window_position(int id, int slot);
    int m = st_model[id];
    int capacity = m_cap[m];
    int hi = st_p[id] + st_n[id];
    int lo = hi - capacity;
    int q = lo + (((slot - lo) % capacity) + capacity) % capacity;
    int span = capacity - int'(SpareSlots);
    int start = st_p[id] - span + 1;
    if (start < st_floor[id]) start = st_floor[id];
    if (start < 0) start = 0;
    if (is_tree(id)) start = tree_window_start(id);
    return (q >= start) ? q : -1;
  endfunction

  // A K window stream reads every beat that holds one of its tiles' 128 positions, also past e
  function automatic bit in_tile_rows(int id, int first);
    int m = st_model[id];
    int capacity = m_cap[m];
    int span = capacity - int'(SpareSlots);
    int start = st_p[id] - span + 1;
    int covered;
    if (start < st_floor[id]) start = st_floor[id];
    if (start < 0) start = 0;
    if (is_tree(id)) start = tree_window_start(id);
    covered = ((st_p[id] + st_n[id] - start + 127) / 128) * 128;
    if (covered >= capacity) return 1'b1;
    for (int s = first; s < first + 32 && s < capacity; s++) begin
      if ((((s - start) % capacity) + capacity) % capacity < covered) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slot_ok(int ctx, int id, int m, int ring, int slot, int q, addr_t addr);
    int k = m_slot_base[m] + ring * m_cap[m] + slot;
    kv_slots_checked++;
    if (q >= st_p[id]) begin
      if (slot_step[k] != id || slot_pos[k] != q) begin
        violation("own append", $sformatf(
                  "context %0d step %0d reads position %0d (ring %0d slot %0d, 0x%010h) before its own append",
                  ctx,
                  id,
                  q,
                  ring,
                  slot,
                  addr
                  ));
        return 1'b0;
      end
      return 1'b1;
    end
    if (slot_pos[k] != q) begin
      violation("stale entry", $sformatf(
                "context %0d step %0d reads position %0d from ring %0d slot %0d (0x%010h), which holds %s",
                ctx,
                id,
                q,
                ring,
                slot,
                addr,
                slot_pos[k] < 0 ? "no valid entry" : $sformatf(
                    "position %0d", slot_pos[k]
                )
                ));
      return 1'b0;
    end
    if (slot_rejected[k] >= 0 && slot_rejected[k] <= longint'(st_start[id])) begin
      violation("rejected entry", $sformatf(
                "context %0d step %0d at %0d reads rejected entry %0d (ring %0d slot %0d, 0x%010h, rejected at %0d)",
                ctx,
                id,
                st_p[id],
                q,
                ring,
                slot,
                addr,
                slot_rejected[k]
                ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_kv_read(int ctx, int m, lp_ax_t ar);
    int id = current_step[ctx];
    int beats = int'(ar.len) + 1;
    if (m_ctx[m] != ctx) begin
      violation("ring owner", $sformatf(
                "context %0d reads 0x%010h in a ring of context %0d", ctx, ar.addr, m_ctx[m]));
      return;
    end
    if (id == 0 || st_model[id] != m) begin
      violation(
          "ring owner", $sformatf(
          "context %0d reads 0x%010h in model %0d, which its step does not run", ctx, ar.addr, m));
      return;
    end
    finalize_step(id);

    // The append of a step lands before its window is read
    foreach (aw_open[w]) begin
      if (aw_open[w].ctx == ctx && aw_open[w].model >= 0 && ar.addr < aw_open[w].addr +
          aw_open[w].beats * 32 && aw_open[w].addr < ar.addr + beats * 32) begin
        violation("read before append response", $sformatf(
                  "context %0d reads 0x%010h while the append at 0x%010h has no response",
                  ctx,
                  ar.addr,
                  aw_open[w].addr
                  ));
      end
    end

    for (int beat = 0; beat < beats; beat++) begin
      addr_t addr = ar.addr + beat * 32;
      longint unsigned offset = addr - m_kv_lo[m];
      int ring = int'(offset / m_ring_bytes[m]);
      longint unsigned in_ring = offset % m_ring_bytes[m];
      kv_read_beats++;
      if (m_ring_kind[m][ring] == 1'b0) begin
        // K: a beat holds 32 slots of one channel row and must lie in the window's tile rows
        int first = int'(in_ring % m_cap[m]);
        int held = 0;
        for (int s = first; s < first + 32 && s < m_cap[m]; s++) begin
          int q = window_position(id, s);
          if (q < 0) continue;
          held++;
          if (is_tree(id)) void'(tree_slot_ok(ctx, id, m, ring, s, q, addr));
          else void'(slot_ok(ctx, id, m, ring, s, q, addr));
        end
        if (held == 0 && !in_tile_rows(id, first)) begin
          violation("K beat outside window", $sformatf(
                    "context %0d step %0d reads K beat 0x%010h (ring %0d slots %0d to %0d) outside its tile rows",
                    ctx,
                    id,
                    addr,
                    ring,
                    first,
                    first + 31
                    ));
        end
      end else begin
        // V: rows of head_dim bytes, read over the window only
        int slot = int'(in_ring / m_head_dim[m]);
        int q = window_position(id, slot);
        if (q < 0) begin
          violation("V row outside window", $sformatf(
                    "context %0d step %0d at %0d reads V row of slot %0d (0x%010h) outside its window",
                    ctx,
                    id,
                    st_p[id],
                    slot,
                    addr
                    ));
        end else if (is_tree(id)) begin
          void'(tree_slot_ok(ctx, id, m, ring, slot, q, addr));
        end else begin
          void'(slot_ok(ctx, id, m, ring, slot, q, addr));
        end
      end
    end
  endfunction

  function automatic void on_read(lp_ax_t ar);
    int ctx = int'(ar.id.ctx);
    int id = current_step[ctx];
    int m;
    if (ar.id.client != ClientData || n_models == 0) return;
    m = model_of_address(ar.addr);
    if (m >= 0) begin
      if (id != 0) st_other[id] = 1'b1;
      check_kv_read(ctx, m, ar);
      return;
    end
    if (id == 0) return;
    m = st_model[id];
    if (in_table(ar.addr, m_gammas[m], m_gammas_bytes[m])) return;
    st_other[id] = 1'b1;
    if (in_table(ar.addr, m_rope[m], longint'(1) << (16 + m_rope_log2[m]))) begin
      if (!st_final[id]) note_rope(id, int'((ar.addr - m_rope[m]) >> m_rope_log2[m]));
    end else if (in_table(ar.addr, m_emb[m], longint'(m_vocab[m]) << m_emb_log2[m])) begin
      if (!st_final[id]) note_token(id, int'((ar.addr - m_emb[m]) >> m_emb_log2[m]));
    end
  endfunction

  // A new step begins when its first instruction asks for the gamma table
  function automatic void on_read_request(lp_ax_t ar);
    int ctx = int'(ar.id.ctx);
    int id = current_step[ctx];
    if (ar.id.client != ClientData) return;
    for (int m = 0; m < int'(n_models); m++) begin
      if (m_ctx[m] == ctx && in_table(ar.addr, m_gammas[m], m_gammas_bytes[m])) begin
        if (id == 0 || st_other[id] || st_model[id] != m) start_step(ctx, m);
        return;
      end
    end
  endfunction

  // Writes

  function automatic void on_write_issue(lp_ax_t aw);
    aw_t entry;
    int  ctx = int'(aw.id.ctx);
    entry.ctx = ctx;
    entry.client = aw.id.client;
    entry.addr = aw.addr;
    entry.beats = int'(aw.len) + 1;
    entry.step = current_step[ctx];
    entry.model = -1;
    entry.issued = cycle;
    entry.id = int'(aw.id);
    if (aw.id.client == ClientHistory) begin
      foreach (aw_open[w]) begin
        if (aw_open[w].ctx == 0 && aw_open[w].client == ClientData) begin
          violation("history write order", $sformatf(
                    "token-history write while the target's write at 0x%010h has no response",
                    aw_open[w].addr
                    ));
        end
      end
    end else if (aw.id.client == ClientData && n_models != 0) begin
      entry.model = model_of_address(aw.addr);
      if (entry.model >= 0) begin
        if (m_ctx[entry.model] != ctx) begin
          violation("ring owner", $sformatf(
                    "context %0d writes 0x%010h in a ring of context %0d",
                    ctx,
                    aw.addr,
                    m_ctx[entry.model]
                    ));
          entry.model = -1;
        end else if (entry.step == 0 || st_model[entry.step] != entry.model) begin
          violation("ring owner", $sformatf(
                    "context %0d appends at 0x%010h to model %0d, which its step does not run",
                    ctx,
                    aw.addr,
                    entry.model
                    ));
          entry.model = -1;
        end else begin
          st_other[entry.step] = 1'b1;
          finalize_step(entry.step);
        end
      end
    end
    if (entry.step != 0 && aw.id.client == ClientData) begin
      st_writes[entry.step]++;
      st_last_aw[entry.step] = longint'(cycle);
    end
    if (aw_open.exists(int'(aw.id)))
      violation("write ID", $sformatf("write ID 0x%0h reused while open", aw.id));
    aw_open[int'(aw.id)] = entry;
    aw_order.push_back(entry);
  endfunction

  function automatic void on_history_entry(int index, int value);
    if (index < int'(prompt_len)) begin
      violation("token", $sformatf("prompt entry %0d overwritten with %0d", index, value));
      return;
    end
    history[index] = value;
    if (expected_tokens.size() != 0) begin
      if (index >= expected_tokens.size()) begin
        token_errors++;
        violation("token", $sformatf(
                  "history entry %0d written past the %0d expected", index, expected_tokens.size()
                  ));
      end else begin
        tokens_checked++;
        if (value != expected_tokens[index]) begin
          token_errors++;
          violation("token", $sformatf(
                    "history entry %0d is token %0d, target-only decoding gives %0d",
                    index,
                    value,
                    expected_tokens[index]
                    ));
        end
      end
    end
  endfunction

  function automatic void on_write_beat(lp_w_t w);
    aw_t   entry = aw_order[0];
    addr_t beat_addr = entry.addr + w_beat * 32;
    if (entry.client == ClientData && entry.step != 0) st_last_w[entry.step] = longint'(cycle);
    if (entry.client == ClientHistory && history_on) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (w.strb[lane*4+:4] != 4'h0) begin
          int index = int'(((beat_addr + lane * 4 - hist_base) >> 2) & ((64'(1) << hist_log2) - 1));
          if (w.strb[lane*4+:4] != 4'hF)
            violation("token", $sformatf("partial history entry %0d", index));
          on_history_entry(index, int'(w.data[lane*32+:32]));
          if (index > history_last) history_last = index;
        end
      end

      // A commit may take several bursts, so it is judged once the history writes pause
      history_at = cycle;
    end else if (entry.model >= 0) begin
      int m = entry.model;
      int id = entry.step;
      int key = entry.ctx * MaxModels + m;
      longint unsigned offset = beat_addr - m_kv_lo[m];
      int ring = int'(offset / m_ring_bytes[m]);
      longint unsigned in_ring = offset % m_ring_bytes[m];
      for (int b = 0; b < 32; b++) begin
        int slot;
        int p;
        int k;
        if (!w.strb[b]) continue;
        slot = (m_ring_kind[m][ring] == 1'b0) ? int'((in_ring + b) % m_cap[m]) :
            int'((in_ring + b) / m_head_dim[m]);
        p = st_p[id] + (((slot - st_p[id]) % m_cap[m]) + m_cap[m]) % m_cap[m];
        kv_write_bytes++;
        if (is_tree(id) && p < st_p[id] + st_n[id]) begin
          if (entry.ctx == 1) tree_slots.push_back(m_slot_base[m] + ring * m_cap[m] + slot);
          p = st_region[id].lane_pos[p-st_p[id]];
        end else if (p >= st_p[id] + st_n[id]) begin
          violation("append outside positions", $sformatf(
                    "context %0d step %0d writes slot %0d (0x%010h) outside its positions %0d to %0d",
                    entry.ctx,
                    id,
                    slot,
                    beat_addr + b,
                    st_p[id],
                    st_p[id] + st_n[id] - 1
                    ));
          continue;
        end
        k = m_slot_base[m] + ring * m_cap[m] + slot;
        if (aw_open.exists(entry.id)) aw_open[entry.id].slots.push_back(k);
        slot_pos[k] = p;
        slot_step[k] = id;
        slot_rejected[k] = (reject_from.exists(key) && reject_from[key] >= 0 &&
                            p >= reject_from[key]) ? longint'(cycle) : -1;
      end
    end
    w_beat++;
    if (w_beat == entry.beats) begin
      w_beat = 0;
      void'(aw_order.pop_front());
    end
  endfunction

  // No write of a step is answered after the context's next step has begun
  function automatic void on_write_response(lp_b_t b);
    aw_t entry;
    if (!aw_open.exists(int'(b.id))) begin
      violation("write ID", $sformatf("write response with ID 0x%0h and no open burst", b.id));
      return;
    end
    entry = aw_open[int'(b.id)];
    aw_open.delete(int'(b.id));
    if (entry.client != ClientData) return;

    // A failed append leaves memory as it was, so its slots hold no valid entry
    if (b.resp != RespOkay) begin
      foreach (entry.slots[i]) begin
        slot_pos[entry.slots[i]]  = -1;
        slot_step[entry.slots[i]] = -1;
      end
    end
    last_b[entry.ctx] = longint'(cycle);
    if (entry.step != 0) st_last_b[entry.step] = longint'(cycle);
    if (entry.step != current_step[entry.ctx]) begin
      violation("write drain", $sformatf(
                "context %0d write at 0x%010h of step %0d answered after step %0d began at %0d",
                entry.ctx,
                entry.addr,
                entry.step,
                current_step[entry.ctx],
                st_start[current_step[entry.ctx]]
                ));
    end
  endfunction

  // Register port: FAULT_INFO reads show the cause of every fault the host services
  function automatic void on_lite_read(logic [11:0] addr, logic [31:0] data, resp_e resp);
    for (int c = 0; c < 2; c++) begin
      if (addr == FaultInfoReg[c] && resp == RespOkay && data[31]) begin
        faults_seen[c][data[3:0]]++;
        if (!causes_allowed[data[3:0]]) begin
          violation(
              "counter fault", $sformatf(
              "context %0d FAULT_INFO 0x%08h: cause %0d (counter out of step)", c, data, data[3:0]
              ));
        end
      end
    end
  endfunction

  // Cycles count from the first edge, as the testbenches count them
  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      // Bursts in flight end with the reset, as they do in the memory models
      lite_reads.delete();
      aw_order.delete();
      aw_open.delete();
      w_waiting.delete();
      w_beat = 0;
      nms_outstanding = 0;
      nms_open.delete();
    end else begin
      if (rd0_req_i.ar_valid) on_read_request(rd0_req_i.ar);
      if (rd1_req_i.ar_valid) on_read_request(rd1_req_i.ar);
      if (rd0_req_i.ar_valid && rd0_rsp_i.ar_ready) on_read(rd0_req_i.ar);
      if (rd1_req_i.ar_valid && rd1_rsp_i.ar_ready) on_read(rd1_req_i.ar);
      if (wr_req_i.aw_valid && wr_rsp_i.aw_ready) on_write_issue(wr_req_i.aw);

      // Write data may lead its address, so beats wait for their AW
      if (wr_req_i.w_valid && wr_rsp_i.w_ready) w_waiting.push_back(wr_req_i.w);
      while (aw_order.size() != 0 && w_waiting.size() != 0) on_write_beat(w_waiting.pop_front());
      if (wr_rsp_i.b_valid && wr_req_i.b_ready) on_write_response(wr_rsp_i.b);

      if (nm_req_i.ar_valid && nm_rsp_i.ar_ready) begin
        nms_outstanding++;
        nms_bursts++;
        nms_open[int'(nm_req_i.ar.id)].push_back(nm_req_i.ar.addr);
      end
      if (nm_rsp_i.r_valid && nm_req_i.r_ready && nm_rsp_i.r.last && nms_outstanding != 0) begin
        nms_outstanding--;
        if (nms_open.exists(int'(nm_rsp_i.r.id)) && nms_open[int'(nm_rsp_i.r.id)].size() != 0)
          void'(nms_open[int'(nm_rsp_i.r.id)].pop_front());
      end

      if (history_last > committed && cycle - history_at >= HistoryQuiet) begin
        on_commit(history_last, history_at);
      end

      if (lite_req_i.ar_valid && lite_rsp_i.ar_ready) lite_reads.push_back(lite_req_i.ar.addr);
      if (lite_rsp_i.r_valid && lite_req_i.r_ready && lite_reads.size() != 0) begin
        on_lite_read(lite_reads.pop_front(), lite_rsp_i.r.data, lite_rsp_i.r.resp);
      end
    end
  end

  function automatic void report();
    foreach (kind_count[kind])
    $display("%s: %0d violations of kind %s", Name, kind_count[kind], kind);
    $display(
        "%s: %0d target and %0d draft steps (%0d and %0d of them tree steps), %0d commits, %0d tokens checked, %0d KV read beats (%0d slots), %0d KV bytes appended, %0d rejections, %0d model switches, last positions %0d and %0d, %0d violations",
        Name, steps_seen[0], steps_seen[1], tree_steps[0], tree_steps[1], commits, tokens_checked,
        kv_read_beats, kv_slots_checked, kv_write_bytes, rejections, switches, max_position[0],
        max_position[1], violations);
  endfunction

endmodule
