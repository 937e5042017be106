// Stochastic sampling of the speculation controller, against the reference model and softmax(x / T)
module tb_fn_spec_stoch;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import spec_tb_pkg::*;

  localparam int Target = 0;
  localparam int Draft = 1;
  localparam longint WatchdogCycles = 60_000_000;
  localparam int TableEntries = 1 << 20;
  localparam int MaxVocabulary = 512;
  localparam int RingLog2 = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  run_cfg_t run_cfg;
  logic run_start, run_stop;
  logic [NumCtx-1:0][31:0] kv_seed_len;
  logic [NumCtx-1:0] bank_valid;
  logic launch_valid, launch_ready;
  launch_t launch;
  logic end_valid;
  ctx_t end_ctx;
  logic [NumCtx-1:0] squash_req, squash_done, fault_abort, retry_allowed, parked;
  ctx_state_e [NumCtx-1:0] ctx_state;
  logic hist_fault_valid;
  ext_addr_t hist_fault_addr;
  logic hist_read_fault_valid;
  fault_t hist_read_fault;
  logic cmd_valid, cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  cpl_t cpl;
  epoch_t [NumCtx-1:0] epoch;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic hist_req_valid, hist_req_ready;
  hist_req_t hist_req;
  logic hist_rsp_valid;
  hist_rsp_t hist_rsp;
  logic run_active, run_done;
  logic [31:0] committed, generated;
  logic [NumCtx-1:0][31:0] kv_len;
  logic token_commit;
  logic [3:0] accepted, rejected;
  logic squash_event;

  fn_spec dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .run_cfg_i              (run_cfg),
      .run_start_i            (run_start),
      .run_stop_i             (run_stop),
      .kv_seed_len_i          (kv_seed_len),
      .bank_valid_i           (bank_valid),
      .draft_load_start_i     (1'b0),
      .draft_load_done_i      (1'b0),
      .draft_load_error_i     (1'b0),
      .draft_cap_log2_i       (4'd8),
      .bank_hold_o            (),
      .launch_valid_o         (launch_valid),
      .launch_ready_i         (launch_ready),
      .launch_o               (launch),
      .end_valid_i            (end_valid),
      .end_ctx_i              (end_ctx),
      .squash_req_o           (squash_req),
      .squash_done_i          (squash_done),
      .fault_abort_i          (fault_abort),
      .retry_allowed_i        (retry_allowed),
      .parked_o               (parked),
      .ctx_state_o            (ctx_state),
      .hist_fault_valid_o     (hist_fault_valid),
      .hist_fault_addr_o      (hist_fault_addr),
      .hist_read_fault_valid_o(hist_read_fault_valid),
      .hist_read_fault_o      (hist_read_fault),
      .cmd_valid_i            (cmd_valid),
      .cmd_ready_o            (cmd_ready),
      .cmd_i                  (cmd),
      .cpl_valid_o            (cpl_valid),
      .cpl_o                  (cpl),
      .epoch_i                (epoch),
      .argmax_valid_i         (argmax_valid),
      .argmax_i               (argmax),
      .hist_req_valid_o       (hist_req_valid),
      .hist_req_ready_i       (hist_req_ready),
      .hist_req_o             (hist_req),
      .hist_rsp_valid_i       (hist_rsp_valid),
      .hist_rsp_i             (hist_rsp),
      .run_active_o           (run_active),
      .run_done_o             (run_done),
      .committed_o            (committed),
      .generated_o            (generated),
      .kv_len_o               (kv_len),
      .token_commit_o         (token_commit),
      .accepted_o             (accepted),
      .rejected_o             (rejected),
      .squash_event_o         (squash_event)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Test settings
  string scenario;
  string case_dir;
  int fast;

  // Run settings, one line of runs.txt each
  typedef struct {
    int mode;
    int depth;
    int vocabulary;
    longint base;
    longint prompt_len;
    int max_tokens;
    logic [63:0] seed;
    fp32_bits_t inv_temp;
    int unsigned salt;
    int span;
    int fault_rate;
    int park;
    int fixed;
    int checked;
    int enable;
    int first_token;
    real alpha;
  } run_t;

  run_t runs[$];
  run_t r;
  int run_index = 0;

  // Tables of the model: the sample of each context for an input token at a position
  logic [31:0] target_table[TableEntries];
  logic [31:0] draft_table[TableEntries];
  fp32_bits_t fixed_logits[NumCtx][int];
  int fixed_channels[NumCtx][$];
  int fixed_index[NumCtx][int];

  // Logits that change with the position, for the listed channels in their order
  localparam int FixedPerPosition = 2;
  fp32_bits_t position_logits[TableEntries];

  // Token stream of the run, by history entry, and the ring
  logic [31:0] stream[longint];
  logic [31:0] ring[int];

  // Case files of the model
  task automatic make_case(int seed, int temperature);
    string command;
    int status;
    command = $sformatf("python3 dv/model/gen_stoch_case.py %s --scenario %s --seed %0d", case_dir,
                        scenario, seed);
    if (temperature >= 0) command = {command, $sformatf(" --temperature %0d", temperature)};
    $display("%s", command);
    status = $system(command);
    if (status != 0) $fatal(1, "case generator exited with %0d", status);
  endtask

  task automatic read_runs();
    int fd;
    int count;
    fd = $fopen({case_dir, "/runs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/runs.txt", case_dir);
    void'($fscanf(fd, "%d", count));
    for (int index = 0; index < count; index++) begin
      run_t entry;
      logic [31:0] seed_high, seed_low;
      int fields;
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d %h %h %h %h %d %d %d %d %d %d %d %f",
          entry.mode,
          entry.depth,
          entry.vocabulary,
          entry.base,
          entry.prompt_len,
          entry.max_tokens,
          seed_high,
          seed_low,
          entry.inv_temp,
          entry.salt,
          entry.span,
          entry.fault_rate,
          entry.park,
          entry.fixed,
          entry.checked,
          entry.enable,
          entry.first_token,
          entry.alpha
      );
      if (fields != 18) $fatal(1, "runs.txt line %0d has %0d fields", index + 2, fields);
      entry.seed = {seed_high, seed_low};
      if ((!entry.fixed && entry.vocabulary > MaxVocabulary) ||
          (entry.checked && entry.span * entry.vocabulary > TableEntries))
        $fatal(1, "run %0d is larger than the testbench's tables", index);
      runs.push_back(entry);
    end
    $fclose(fd);
  endtask

  function automatic void load_run(int index);
    int fd;
    r = runs[index];
    stream.delete();
    ring.delete();
    for (int entry = 0; entry < (1 << RingLog2); entry++) ring[entry] = $urandom;
    fd = $fopen($sformatf("%s/prompt%0d.hex", case_dir, index), "r");
    if (fd == 0) $fatal(1, "no prompt for run %0d", index);
    for (longint entry = r.base; entry < r.prompt_len; entry++) begin
      logic [31:0] token;
      void'($fscanf(fd, "%h", token));
      stream[entry] = token;
      ring[int'(entry)&((1<<RingLog2)-1)] = token;
    end
    $fclose(fd);
    if (r.fixed) begin
      // Channels that are absent get no beat
      fd = $fopen($sformatf("%s/fixed%0d.txt", case_dir, index), "r");
      if (fd == 0) $fatal(1, "no fixed logits for run %0d", index);
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        int count;
        fixed_logits[ctx].delete();
        fixed_channels[ctx].delete();
        fixed_index[ctx].delete();
        void'($fscanf(fd, "%d", count));
        for (int item = 0; item < count; item++) begin
          int channel;
          fp32_bits_t value;
          void'($fscanf(fd, "%d %h", channel, value));
          fixed_logits[ctx][channel] = value;
          fixed_index[ctx][channel]  = fixed_channels[ctx].size();
          fixed_channels[ctx].push_back(channel);
        end
      end
      $fclose(fd);
      if (r.fixed == FixedPerPosition)
        $readmemh(
            $sformatf(
                "%s/position%0d.hex", case_dir, index
            ),
            position_logits,
            0,
            r.span * fixed_channels[Target].size() - 1
        );
    end
    if (r.checked) begin
      $readmemh($sformatf("%s/target%0d.hex", case_dir, index), target_table, 0,
                r.span * r.vocabulary - 1);
      $readmemh($sformatf("%s/draft%0d.hex", case_dir, index), draft_table, 0,
                r.span * r.vocabulary - 1);
    end
  endfunction

  // Logits, as the model's generator forms them
  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D;
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    h *= 32'h297A_2D39;
    h ^= h >> 15;
    return h;
  endfunction

  function automatic fp32_bits_t hashed_logit(int ctx, int unsigned position, int unsigned token,
                                              int unsigned channel);
    int unsigned shared, h;
    shared = mix(position, token ^ (ctx << 24), r.salt);
    h = mix(shared, channel, r.salt ^ 32'h632B_E5AB);
    if (h[31:28] == 4'd0) return {shared[31], 8'(124 + shared[2:0]), shared[25:3]};
    if (h[31:28] == 4'd1) return NegativeInf;
    case (h[31:26])
      6'd8: return {h[23], 8'hFF, 1'b1, h[21:0]};
      6'd9: return PositiveInf;
      6'd10: return {h[23], 8'h00, h[22:1], 1'b1};
      6'd11: return {h[23], 31'd0};
      default: return {h[27], 8'(122 + h[26:24]), h[22:0]};
    endcase
  endfunction

  function automatic fp32_bits_t logit_of(int ctx, longint position, token_t token, int channel);
    if (r.fixed == FixedPerPosition) begin
      longint row;
      row = position - r.base;
      if (row < 0 || row >= r.span) return NegativeInf;
      return position_logits[int'(row)*fixed_channels[Target].size()+fixed_index[Target][channel]];
    end
    if (r.fixed) return fixed_logits[ctx][channel];
    return hashed_logit(ctx, 32'(position), 32'(token), 32'(channel));
  endfunction

  // The model's sample of a context for an input token at a position
  function automatic token_t sample_of(int ctx, longint position, token_t token);
    longint row;
    row = position - r.base;
    if (row < 0 || row >= r.span || int'(token) >= r.vocabulary) begin
      fail($sformatf("no table entry for ctx %0d at %0d, token %0d", ctx, position, token));
      return '0;
    end
    return ctx == Target ? token_t'(target_table[int'(row)*r.vocabulary+int'(token)]) :
        token_t'(draft_table[int'(row)*r.vocabulary+int'(token)]);
  endfunction

  function automatic token_t stream_at(longint entry);
    if (!stream.exists(entry)) begin
      if (entry < r.prompt_len) begin
        fail($sformatf("stream entry %0d below the prompt base", entry));
        return '0;
      end
      stream[entry] = 32'(sample_of(Target, entry - 1, token_t'(stream_at(entry - 1))));
    end
    return token_t'(stream[entry]);
  endfunction

  function automatic bit exact();
    return r.checked != 0;
  endfunction

  // Scheduler model: beats, a HANDOFF and an END for each launched step
  typedef enum {
    SchedIdle,
    SchedDelay,
    SchedBeats,
    SchedHandoff,
    SchedWaitCpl,
    SchedEnd
  } sched_e;

  sched_e s_phase[NumCtx];
  int s_delay[NumCtx];
  step_t s_step[NumCtx];
  int s_tiles[NumCtx][$];
  int s_tile_index[NumCtx];
  int s_tile_offset[NumCtx];
  int s_stale_beats[NumCtx];
  epoch_t s_stale_epoch[NumCtx];
  int s_expected_accept[NumCtx];
  int s_cmd_owner;

  function automatic void sched_start(int ctx, step_t step);
    s_step[ctx]  = step;
    s_phase[ctx] = SchedDelay;
    s_delay[ctx] = fast ? 0 : $urandom_range(6, 0);
    if (r.fixed) begin
      s_tiles[ctx] = fixed_channels[ctx];
      if (!fast) s_tiles[ctx].shuffle();
    end else begin
      tile_order(r.vocabulary, 1'($urandom_range(1, 0)), s_tiles[ctx]);
    end
    s_tile_index[ctx]  = 0;
    s_tile_offset[ctx] = 0;
  endfunction

  function automatic argmax_upd_t sched_beat(int ctx);
    argmax_upd_t beat;
    int channel;
    if (r.fixed) channel = s_tiles[ctx][s_tile_index[ctx]];
    else channel = s_tiles[ctx][s_tile_index[ctx]] * TileChannels + s_tile_offset[ctx];
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx];
    beat.channel = size_t'(channel);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      token_t token;
      token = lane < int'(s_step[ctx].tokens) ? s_step[ctx].token_ids[lane] : '0;
      beat.logits[lane] = logit_of(ctx, longint'(s_step[ctx].position) + lane, token, channel);
    end
    s_tile_offset[ctx]++;
    if (r.fixed || s_tile_offset[ctx] == TileChannels || channel + 1 == r.vocabulary) begin
      s_tile_offset[ctx] = 0;
      s_tile_index[ctx]++;
    end
    return beat;
  endfunction

  int stat_handoff_with_beat = 0;

  function automatic void issue_handoff(int ctx);
    cmd_valid <= 1'b1;
    cmd <= '0;
    cmd.ctx <= ctx_t'(ctx);
    cmd.epoch <= epoch[ctx];
    cmd.opcode <= OpHandoff;
    s_cmd_owner = ctx;
  endfunction

  // Checks of every launch against the model
  longint m_lt;
  int m_expected_accept[$];
  int stat_launches = 0;
  int stat_verifies = 0;
  int stat_accepted = 0;
  int stat_tokens = 0;
  int stat_mid_drain = 0;
  int stat_stale_beats = 0;
  int stat_parks = 0;

  function automatic void check_launch(int ctx, step_t step);
    longint position;
    int tokens;
    int agreed;
    position = longint'(step.position);
    tokens   = int'(step.tokens);
    stat_launches++;
    if (ctx == Target && tokens > 1 && position + tokens > r.prompt_len) stat_verifies++;
    if (!exact()) begin
      s_expected_accept[ctx] = -1;
      return;
    end

    // Prompt and catch-up steps, and a chain step at Lt, carry committed tokens
    if (position + tokens <= r.prompt_len || (ctx == Draft && position + tokens <= m_lt + 1)) begin
      for (int lane = 0; lane < tokens; lane++) begin
        if (step.token_ids[lane] != stream_at(position + lane))
          fail($sformatf(
               "ctx %0d step at %0d lane %0d carries %0d, history entry holds %0d",
               ctx,
               position,
               lane,
               step.token_ids[lane],
               stream_at(
                   position + lane
               )
               ));
      end
      s_expected_accept[ctx] = 0;
      return;
    end

    // A chain step above Lt carries the draft's sample from the entry below
    if (ctx == Draft) begin
      if (tokens != 1)
        fail($sformatf("draft step of %0d tokens at %0d above Lt", tokens, position));
      if (step.token_ids[0] != chain_input(position))
        fail($sformatf(
             "draft step at %0d carries %0d, the draft's chain from Lt %0d has %0d",
             position,
             step.token_ids[0],
             m_lt,
             chain_input(
                 position
             )
             ));
      s_expected_accept[ctx] = -1;
      return;
    end

    // A verify carries c and the draft's chain from it
    if (position != m_lt) fail($sformatf("target step at %0d, Lt is %0d", position, m_lt));
    if (step.token_ids[0] != stream_at(position))
      fail($sformatf(
           "target step at %0d carries %0d, c is %0d",
           position,
           step.token_ids[0],
           stream_at(
               position
           )
           ));
    agreed = 0;
    for (int lane = 1; lane < tokens; lane++) begin
      token_t drafted;
      drafted = sample_of(Draft, position + lane - 1, step.token_ids[lane-1]);
      if (step.token_ids[lane] != drafted)
        fail($sformatf(
             "verify at %0d lane %0d carries %0d, the draft samples %0d",
             position,
             lane,
             step.token_ids[lane],
             drafted
             ));
      if (agreed == lane - 1 && step.token_ids[lane] == stream_at(position + lane)) agreed++;
    end
    s_expected_accept[ctx] = agreed;
  endfunction

  // Input of the draft's chain step at an entry, from c at Lt upwards
  function automatic token_t chain_input(longint position);
    token_t token;
    if (position <= m_lt) return stream_at(position);
    token = stream_at(m_lt);
    for (longint entry = m_lt; entry < position; entry++) token = sample_of(Draft, entry, token);
    return token;
  endfunction

  // History ring of the DMA model, answered in order, and the tokens written since the last commit
  int written = 0;
  longint generated_before = 0;
  bit h_busy;
  int h_timer;
  hist_rsp_t h_rsp;

  function automatic longint entry_near(int index, longint lowest);
    longint entry;
    entry = lowest + ((longint'(index) - lowest) & ((1 << RingLog2) - 1));
    return entry;
  endfunction

  function automatic void hist_accept(hist_req_t request);
    int index;
    int count;
    index = int'((request.addr - run_cfg.hist_base) >> 2);
    count = int'(request.count);
    if (count < 1 || count > 8 || index + count > (1 << RingLog2))
      fail($sformatf("history request of %0d entries at %0d", count, index));
    h_busy = 1'b1;
    h_timer = fast ? 1 : $urandom_range(8, 1);
    h_rsp = '0;
    h_rsp.write = request.write;
    if (request.write) begin
      for (int lane = 0; lane < count; lane++) begin
        longint entry;
        entry = entry_near((index + lane) & ((1 << RingLog2) - 1), m_lt + 1);
        ring[(index+lane)&((1<<RingLog2)-1)] = request.data[lane];
        if (r.first_token >= 0 && request.data[lane] != 32'(r.first_token))
          fail($sformatf("first token %0d, the model samples %0d", request.data[lane], r.first_token
               ));
        if (!exact()) count_token(request.data[lane]);
        else if (request.data[lane] != 32'(stream_at(entry)))
          fail($sformatf(
               "history entry %0d written with %0d, the model samples %0d",
               entry,
               request.data[lane],
               stream_at(
                   entry
               )
               ));
        stat_tokens++;
      end
      written += count;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        h_rsp.data[lane] = lane < count ? ring[(index+lane)&((1<<RingLog2)-1)] : $urandom;
      end
    end
  endfunction

  // Counts of the sampled tokens, for the chi-square test
  longint token_count[MaxVocabulary];

  function automatic void count_token(logic [31:0] token);
    if (int'(token) >= r.vocabulary) fail($sformatf("token %0d outside the vocabulary", token));
    else if (int'(token) < MaxVocabulary) token_count[int'(token)]++;
  endfunction

  // Acceptance, for the coupling test
  longint accepted_total = 0;
  longint trials_total = 0;

  function automatic void check_commit();
    int expected;
    int count;
    if (m_expected_accept.size() == 0) begin
      fail("commit without a retired target step");
      return;
    end
    expected = m_expected_accept.pop_front();
    if (expected >= 0) begin
      if (int'(accepted) != expected)
        fail($sformatf("commit at Lt %0d accepted %0d, the model %0d", m_lt, accepted, expected));
      count = expected + 1;
      if (r.max_tokens != 0 && longint'(count) > r.max_tokens - generated_before)
        count = int'(r.max_tokens - generated_before);
      if (written != count)
        fail($sformatf("commit at Lt %0d wrote %0d tokens, the model %0d", m_lt, written, count));
    end
    if (longint'(committed) != (generated_before == 0 ? r.prompt_len - 1 : m_lt) + written ||
        longint'(generated) != generated_before + written)
      fail($sformatf(
           "COMMITTED %0d and GENERATED %0d after writing %0d tokens from Lt %0d",
           committed,
           generated,
           written,
           m_lt
           ));
    accepted_total += accepted;
    trials_total += accepted + (rejected != '0 ? 1 : 0);
    stat_accepted += accepted;
    written = 0;
    generated_before = longint'(generated);
  endfunction

  // Run sequencing
  int idle_cycles = 0;
  int run_cycles = 0;
  int parked_cycles = 0;
  int abort_timer[NumCtx];
  bit abort_retry[NumCtx];
  bit run_on = 1'b0;
  bit stopping = 1'b0;
  bit park_armed = 1'b0;
  bit finished = 1'b0;
  longint cycle = 0;

  function automatic void start_run();
    load_run(run_index);
    run_cfg = '0;
    run_cfg.mode = spec_mode_e'(r.mode);
    run_cfg.depth = 3'(r.depth);
    run_cfg.max_tokens = 32'(r.max_tokens);
    run_cfg.hist_size_log2 = 5'(RingLog2);
    run_cfg.hist_base = {8'($urandom), 30'($urandom), 2'b00};
    run_cfg.prompt_len = 32'(r.prompt_len);
    kv_seed_len[Target] = 32'(r.base);
    kv_seed_len[Draft] = 32'(r.base);
    bank_valid = 2'b11;
    run_cfg.sample.enable = r.enable != 0;
    run_cfg.sample.seed = r.seed;
    run_cfg.sample.inv_temp = r.inv_temp;
    for (int channel = 0; channel < MaxVocabulary; channel++) token_count[channel] = 0;
    accepted_total = 0;
    trials_total = 0;
    m_lt = r.base;
    written = 0;
    generated_before = 0;
    m_expected_accept.delete();
    run_cycles = 0;
    parked_cycles = 0;
    stopping = 1'b0;
    park_armed = r.park != 0;
    run_on = 1'b1;
    run_start <= 1'b1;
  endfunction

  function automatic void check_run_end();
    longint first;
    if (!exact()) return;
    if (m_lt >= r.prompt_len && longint'(generated) != m_lt - r.prompt_len + 1)
      fail($sformatf("GENERATED %0d at the end with Lt %0d", generated, m_lt));
    if (!stopping && generated != 32'(r.max_tokens))
      fail($sformatf("run ended at %0d tokens of %0d", generated, r.max_tokens));
    first = m_lt - (1 << RingLog2) + 1;
    if (first < r.prompt_len) first = r.prompt_len;
    for (longint entry = first; entry <= m_lt; entry++) begin
      if (ring[int'(entry)&((1<<RingLog2)-1)] != 32'(stream_at(entry)))
        fail($sformatf(
             "history entry %0d holds %0d, the model samples %0d",
             entry,
             ring[int'(entry)&((1<<RingLog2)-1)],
             stream_at(
                 entry
             )
             ));
    end
  endfunction

  // Chi-square of the sampled tokens against softmax(x / T). The critical values are the chance
  // 0.001 points of the chi-square distribution, from chi_square_critical() of the reference model
  // (bisection of the regularized upper incomplete gamma function), and agree with printed tables.
  function automatic real chi_square_critical(int freedom);
    case (freedom)
      3: return 16.266236;
      5: return 20.515006;
      7: return 24.321886;
      default: return -1.0;
    endcase
  endfunction

  function automatic void judge_chi_square();
    real weight[MaxVocabulary];
    real peak, total, statistic, critical, inv_temp;
    longint draws;
    inv_temp = value_of(r.inv_temp);
    draws = 0;
    peak = -1.0e300;
    for (int channel = 0; channel < r.vocabulary; channel++) begin
      draws += token_count[channel];
      if (value_of(fixed_logits[Target][channel]) * inv_temp > peak)
        peak = value_of(fixed_logits[Target][channel]) * inv_temp;
    end
    total = 0.0;
    for (int channel = 0; channel < r.vocabulary; channel++) begin
      weight[channel] = $exp(value_of(fixed_logits[Target][channel]) * inv_temp - peak);
      total += weight[channel];
    end
    statistic = 0.0;
    for (int channel = 0; channel < r.vocabulary; channel++) begin
      real expected;
      expected = real'(draws) * weight[channel] / total;
      if (expected < 5.0) fail($sformatf("token %0d expects only %.2f draws", channel, expected));
      statistic += (real'(token_count[channel]) - expected) ** 2 / expected;
      $display("tb_fn_spec_stoch: token %0d drawn %0d times, expected %.1f", channel,
               token_count[channel], expected);
    end
    critical = chi_square_critical(r.vocabulary - 1);
    $display("tb_fn_spec_stoch: 1/T %.6f, %0d draws, chi-square %.3f, critical value %.3f",
             inv_temp, draws, statistic, critical);
    if (critical < 0.0) fail($sformatf("no critical value for %0d tokens", r.vocabulary));
    if (draws < 200000) fail($sformatf("only %0d draws", draws));
    if (statistic > critical)
      fail($sformatf(
           "chi-square %.3f above %.3f: the samples do not follow softmax(x / T)",
           statistic,
           critical
           ));
  endfunction

  function automatic void judge_acceptance();
    real measured, sigma;
    measured = real'(accepted_total) / real'(trials_total);
    sigma = $sqrt(r.alpha * (1.0 - r.alpha) / real'(trials_total));
    $display("tb_fn_spec_stoch: 1/T %.6f, %0d trials, acceptance %.5f, coupling %.5f, sigma %.5f",
             value_of(r.inv_temp), trials_total, measured, r.alpha, sigma);
    if (trials_total < 10000) fail($sformatf("only %0d trials", trials_total));
    if (measured > r.alpha + 3.0 * sigma || measured < r.alpha - 3.0 * sigma)
      fail("acceptance more than three standard deviations from the coupling's");
  endfunction

  // Aborts of a context whose step is draining its beats
  function automatic bit abort_due(int ctx);
    if (!run_on || stopping || r.fault_rate == 0 || abort_timer[ctx] != 0) return 1'b0;
    if (s_phase[ctx] != SchedBeats || (s_tile_index[ctx] == 0 && s_tile_offset[ctx] == 0))
      return 1'b0;
    return $urandom_range(r.fault_rate - 1, 0) == 0;
  endfunction

  function automatic void abort(int ctx);
    fault_abort[ctx] <= 1'b1;
    epoch[ctx] <= epoch[ctx] + epoch_t'(1);
    s_stale_epoch[ctx] = epoch[ctx];
    s_stale_beats[ctx] = $urandom_range(3, 0);
    if (cmd_valid && !cmd_ready && s_cmd_owner == ctx) cmd_valid <= 1'b0;
    s_phase[ctx] = SchedIdle;
    abort_timer[ctx] = $urandom_range(30, 4);
    abort_retry[ctx] = !(park_armed && ctx == Target && m_lt > r.prompt_len + 4);
    if (!abort_retry[ctx]) park_armed = 1'b0;
    stat_mid_drain++;
  endfunction

  initial begin
    int seed;
    int temperature;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "exact";
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR for the generated case");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("temperature=%d", temperature)) temperature = -1;
    fast = scenario == "chi" || scenario == "accept";
    make_case(seed, temperature);
    read_runs();

    // RUN_CFG resets to depth 1 and never holds 0
    run_cfg = '0;
    run_cfg.depth = 3'd1;
    run_start = 1'b0;
    run_stop = 1'b0;
    kv_seed_len = '0;
    bank_valid = '0;
    launch_ready = 1'b0;
    end_valid = 1'b0;
    end_ctx = '0;
    squash_done = '0;
    fault_abort = '0;
    retry_allowed = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    argmax_valid = 1'b0;
    argmax = '0;
    hist_req_ready = 1'b0;
    hist_rsp_valid = 1'b0;
    hist_rsp = '0;
    h_busy = 1'b0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      s_phase[ctx] = SchedIdle;
      s_stale_beats[ctx] = 0;
      abort_timer[ctx] = 0;
      epoch[ctx] = epoch_t'($urandom);
    end
    repeat (4) @(posedge clk);
    if (launch_valid || hist_req_valid || cpl_valid || run_active)
      fail("a valid output is high in reset");
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_spec_stoch: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (rst_n && !finished) begin
      bit beat_sent;
      bit handoff_sent;
      bit end_sent;

      // Observe the cycle that just ended
      if (cpl_valid) begin
        int ctx;
        ctx = int'(cpl.ctx);
        if (cpl.epoch == epoch[ctx]) begin
          if (s_phase[ctx] != SchedWaitCpl) fail($sformatf("completion of ctx %0d not due", ctx));
          s_phase[ctx] = SchedEnd;
          s_delay[ctx] = fast ? 0 : $urandom_range(5, 0);
        end
      end
      if (launch_valid && launch_ready && !fault_abort[launch.ctx]) begin
        if (s_phase[launch.ctx] != SchedIdle)
          fail("launch while the scheduler still runs the context");
        check_launch(int'(launch.ctx), launch.step);
        sched_start(int'(launch.ctx), launch.step);
      end
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        if (s_phase[s_cmd_owner] == SchedHandoff) s_phase[s_cmd_owner] = SchedWaitCpl;
      end
      if (hist_req_valid && hist_req_ready) begin
        if (h_busy) fail("second history request while one is outstanding");
        hist_accept(hist_req);
      end
      if (token_commit) check_commit();
      m_lt = longint'(committed);
      if (parked[Target]) stat_parks++;
      if (run_done) begin
        if (!run_on) fail("run done outside a run");
        check_run_end();
        run_on = 1'b0;
        idle_cycles = 0;
        if (scenario == "chi") judge_chi_square();
        if (scenario == "accept") judge_acceptance();
      end

      // Pulses end
      run_start <= 1'b0;
      run_stop <= 1'b0;
      end_valid <= 1'b0;
      fault_abort <= '0;
      squash_done <= '0;
      hist_rsp_valid <= 1'b0;
      argmax_valid <= 1'b0;

      // Aborts in mid-drain, and the squash done that follows each
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (abort_timer[ctx] != 0) begin
          if (--abort_timer[ctx] == 0) begin
            squash_done[ctx]   <= 1'b1;
            retry_allowed[ctx] <= abort_retry[ctx];
          end
        end else if (abort_due(ctx)) begin
          abort(ctx);
        end
      end

      // Scheduler: one END, one beat and one HANDOFF a cycle at most
      end_sent = 1'b0;
      beat_sent = 1'b0;
      handoff_sent = cmd_valid && !cmd_ready;
      for (int step = 0; step < NumCtx; step++) begin
        int ctx;
        ctx = fast ? step : (step + int'(cycle % 2)) % NumCtx;
        case (s_phase[ctx])
          SchedDelay: if (s_delay[ctx]-- == 0) s_phase[ctx] = SchedBeats;
          SchedBeats: begin
            if (!beat_sent && !fault_abort[ctx] && (fast || $urandom_range(7, 0) != 0)) begin
              argmax_valid <= 1'b1;
              argmax <= sched_beat(ctx);
              beat_sent = 1'b1;
              if (s_tile_index[ctx] == s_tiles[ctx].size()) begin
                s_phase[ctx] = SchedHandoff;
                s_delay[ctx] = fast ? 0 : $urandom_range(3, 0);
                // Now and then the HANDOFF comes with the last beat
                if (!fast && !handoff_sent && $urandom_range(3, 0) == 0) begin
                  issue_handoff(ctx);
                  handoff_sent = 1'b1;
                  stat_handoff_with_beat++;
                end
              end
            end
          end
          SchedHandoff: begin
            if (s_delay[ctx] > 0) begin
              s_delay[ctx]--;
            end else if (!handoff_sent && !(cmd_valid && s_cmd_owner == ctx)) begin
              issue_handoff(ctx);
              handoff_sent = 1'b1;
            end
          end
          SchedEnd: begin
            if (s_delay[ctx] > 0) begin
              s_delay[ctx]--;
            end else if (!end_sent) begin
              end_valid <= 1'b1;
              end_ctx   <= ctx_t'(ctx);
              s_phase[ctx] = SchedIdle;
              end_sent = 1'b1;
              if (ctx == Target &&
                  longint'(s_step[Target].position) + s_step[Target].tokens >= r.prompt_len)
                m_expected_accept.push_back(s_expected_accept[Target]);
            end
          end
          default: ;
        endcase
      end

      // Beats of an aborted step's old epoch, which would win every lane
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (!beat_sent && s_stale_beats[ctx] > 0 && !fault_abort[ctx]) begin
          argmax_valid <= 1'b1;
          argmax <= '0;
          argmax.ctx <= ctx_t'(ctx);
          argmax.epoch <= s_stale_epoch[ctx];
          argmax.channel <= size_t'($urandom_range(r.vocabulary - 1, 0));
          argmax.logits <= {TokenLanes{PositiveInf}};
          s_stale_beats[ctx]--;
          stat_stale_beats++;
          beat_sent = 1'b1;
        end
      end

      // History responses
      if (h_busy && --h_timer == 0) begin
        hist_rsp_valid <= 1'b1;
        hist_rsp <= h_rsp;
        h_busy = 1'b0;
      end

      // Handshake readiness
      launch_ready   <= fast || $urandom_range(9, 0) < 7;
      hist_req_ready <= fast || $urandom_range(9, 0) < 6;

      // Run sequencing
      if (run_on) begin
        run_cycles++;
        if (ctx_state[Target] == CtxParked) parked_cycles++;
        if (!stopping && parked_cycles == 20) begin
          run_stop <= 1'b1;
          stopping = 1'b1;
        end
        if (run_cycles == 50_000_000) begin
          fail("run did not end");
          finished = 1'b1;
        end
      end else if (abort_timer[0] == 0 && abort_timer[1] == 0 && !h_busy) begin
        idle_cycles++;
        if (idle_cycles == 10) begin
          if (run_index == runs.size()) begin
            finished = 1'b1;
            $display("tb_fn_spec_stoch: %0d runs, %0d launches, %0d verifies, %0d tokens",
                     runs.size(), stat_launches, stat_verifies, stat_tokens);
            $display("tb_fn_spec_stoch: %0d drafts accepted, %0d HANDOFFs with the last beat",
                     stat_accepted, stat_handoff_with_beat);
            $display("tb_fn_spec_stoch: %0d aborts in mid-drain, %0d stale beats, %0d parks",
                     stat_mid_drain, stat_stale_beats, stat_parks);
            if (scenario == "exact" && (stat_verifies == 0 || stat_mid_drain == 0 ||
                                        stat_parks == 0))
              fail("coverage: no verifies, aborts in mid-drain or parks");
            if (errors == 0) $display("PASS tb_fn_spec_stoch");
            else $display("FAIL tb_fn_spec_stoch: %0d mismatches", errors);
            $finish;
          end else begin
            start_run();
            run_index++;
          end
        end
      end
    end
  end

endmodule
