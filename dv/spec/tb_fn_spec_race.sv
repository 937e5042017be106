// Stochastic race of the argmax against the C references of the noise and of FP32, both
// contexts interleaved, with aborts in mid-drain, stale beats, greedy phases in between and lanes
// at the positions of tree steps

module tb_fn_spec_race;

  import fn_pkg::*;
  import fn_regs_pkg::*;
  import fn_spec_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned MaxVocabulary = 700;

  import "DPI-C" function void sample_threefry(
    input  int unsigned c0,
    input  int unsigned c1,
    input  int unsigned k0,
    input  int unsigned k1,
    output int unsigned y0,
    output int unsigned y1
  );
  import "DPI-C" function int unsigned sample_noise_fp32(input int unsigned w);
  import "DPI-C" function int unsigned fp_ref_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_mul(
    input int unsigned a,
    input int unsigned b
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] clear;
  pos_t launch_position;
  logic [3:0] launch_tokens;
  region_t launch_region;
  sample_cfg_t sample;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic cmd_valid, cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  cpl_t cpl;
  logic result_valid;
  ctx_t result_ctx;
  token_t [TokenLanes-1:0] result_tokens;
  token_t [TokenLanes-1:0][TreeMaxChildren-1:0] result_ranks;

  logic race_in_valid, race_key_valid;
  argmax_upd_t race_in, race_key;
  pos_t race_entry;
  logic [TokenLanes-1:0] race_lanes;
  logic [TokenLanes-1:0][LaneOffsetW-1:0] race_offsets;
  logic [NumCtx-1:0] race_busy;

  fn_spec_race u_race (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sample_i    (sample),
      .beat_valid_i(race_in_valid),
      .beat_i      (race_in),
      .entry_i     (race_entry),
      .lanes_i     (race_lanes),
      .offsets_i   (race_offsets),
      .key_valid_o (race_key_valid),
      .key_o       (race_key),
      .busy_o      (race_busy)
  );

  fn_spec_argmax dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .epoch_i          (epoch),
      .clear_i          (clear),
      .sample_enable_i  (sample.enable),
      .launch_position_i(launch_position),
      .launch_tokens_i  (launch_tokens),
      .launch_region_i  (launch_region),
      .race_valid_o     (race_in_valid),
      .race_beat_o      (race_in),
      .race_entry_o     (race_entry),
      .race_lanes_o     (race_lanes),
      .race_offsets_o   (race_offsets),
      .race_valid_i     (race_key_valid),
      .race_key_i       (race_key),
      .race_busy_i      (race_busy),
      .argmax_valid_i   (argmax_valid),
      .argmax_i         (argmax),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .result_valid_o   (result_valid),
      .result_ctx_o     (result_ctx),
      .result_tokens_o  (result_tokens),
      .result_ranks_o   (result_ranks)
  );

  // Reference of one lane: the four best by the order key of the compare unit, NaN skipped, ties
  // to the lower channel
  localparam int unsigned Ranks = TreeMaxChildren;

  typedef struct {
    int count;
    int unsigned key[Ranks];
    int channel[Ranks];
  } lane_best_t;

  function automatic bit is_nan(int unsigned value);
    return value[30:23] == 8'hFF && value[22:0] != 0;
  endfunction

  function automatic int unsigned order_key(int unsigned value);
    if (value[30:23] == 0) return 32'h8000_0000;
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  function automatic void fold(ref lane_best_t best, input int unsigned value, input int channel);
    int unsigned key;
    int place;
    if (is_nan(value)) return;
    key   = order_key(value);
    place = best.count;
    while (place > 0 && (key > best.key[place-1] || (key == best.key[place-1]
                                                      && channel < best.channel[place-1]))) begin
      place--;
    end
    if (place >= Ranks) return;
    for (int rank = Ranks - 1; rank > place; rank--) begin
      best.key[rank] = best.key[rank-1];
      best.channel[rank] = best.channel[rank-1];
    end
    best.key[place] = key;
    best.channel[place] = channel;
    if (best.count < Ranks) best.count++;
  endfunction

  function automatic int best_channel(lane_best_t best);
    return best.count == 0 ? 0 : best.channel[0];
  endfunction

  // Lane positions: a chain, the sample offsets of a verify with pending lanes and siblings, the
  // nodes of a draft level, or any lanes that cover one range of offsets
  localparam logic [TokenLanes-1:0][LaneOffsetW-1:0] VerifyOffsets = {
    3'd4, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd1, 3'd0
  };

  bit all_tree;

  function automatic region_t random_region(pos_t position, int tokens, output bit tree,
                                            output bit shared);
    region_t region;
    int lowest, span;
    region = chain_region(position);
    tree   = 1'b0;
    shared = 1'b0;
    case ($urandom_range(
        5, all_tree ? 2 : 0
    ))
      0, 1: ;
      2: region.lane_offset = VerifyOffsets;
      3: begin
        lowest = $urandom_range(TokenLanes - 2, 1);
        for (int lane = 0; lane < TokenLanes; lane++) region.lane_offset[lane] = 3'(lowest);
      end
      default: begin
        span   = $urandom_range(tokens, 1);
        lowest = $urandom_range(TokenLanes - span, 0);
        for (int lane = 0; lane < TokenLanes; lane++) begin
          region.lane_offset[lane] =
              3'(lowest + (lane < span ? lane : $urandom_range(span - 1, 0)));
        end
        for (int lane = tokens - 1; lane > 0; lane--) begin
          int other;
          logic [LaneOffsetW-1:0] held;
          other = $urandom_range(lane, 0);
          held = region.lane_offset[lane];
          region.lane_offset[lane] = region.lane_offset[other];
          region.lane_offset[other] = held;
        end
        // Lanes past the count hold any offset
        for (int lane = tokens; lane < TokenLanes; lane++) region.lane_offset[lane] = 3'($urandom);
      end
    endcase
    if (region.lane_offset != chain_region(position).lane_offset) begin
      region.base = position - pos_t'($urandom_range(7, 0));
      tree = 1'b1;
    end
    for (int lane = 0; lane < tokens; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (region.lane_offset[lane] == region.lane_offset[other]) shared = 1'b1;
      end
    end
    return region;
  endfunction

  function automatic int unsigned noise_of(sample_cfg_t settings, pos_t entry, int channel);
    int unsigned y0, y1;
    sample_threefry(channel, entry >> 1, settings.seed[31:0], settings.seed[63:32], y0, y1);
    return sample_noise_fp32(entry[0] ? y1 : y0);
  endfunction

  // A logit near the lane's peak region, with NaN, infinities, zeros, subnormals and repeats
  int unsigned last_logit[TokenLanes];

  function automatic int unsigned random_logit(int lane);
    int unsigned value;
    case ($urandom_range(
        999, 0
    ))
      0, 1, 2, 3: value = 32'h7FC0_0000 | $urandom_range(255, 1);
      4: value = $urandom_range(9, 0) == 0 ? 32'h7F80_0000 : 32'hFF80_0000;
      5, 6: value = 32'h0000_0000;
      7, 8: value = 32'h8000_0000;
      9, 10: value = $urandom_range(32'h007F_FFFF, 1);
      11, 12, 13, 14, 15, 16, 17, 18, 19, 20: value = last_logit[lane];
      default: begin
        // Mostly |x| below 2, so the noise decides many lanes
        value = {1'($urandom), 8'($urandom_range(127, 112)), 23'($urandom)};
      end
    endcase
    last_logit[lane] = value;
    return value;
  endfunction

  typedef enum {
    JobIdle,
    JobBeats,
    JobHandoff,
    JobWait
  } job_e;

  job_e phase[NumCtx];
  int order[NumCtx][$];
  pos_t position[NumCtx];
  region_t region[NumCtx];
  int tokens[NumCtx];
  lane_best_t model[NumCtx][TokenLanes];
  lane_best_t greedy[NumCtx][TokenLanes];
  epoch_t handoff_epoch[NumCtx];
  int rest[NumCtx];

  int errors = 0;
  int results_checked = 0;
  int lanes_checked = 0;
  int noise_decided = 0;
  int aborts = 0;
  int stale_sent = 0;
  int greedy_results = 0;
  int odd_starts = 0;
  int wraps = 0;
  int longest_wait = 0;
  int tree_results = 0;
  int shared_results = 0;
  int short_results = 0;
  int ranks_checked = 0;
  bit tree_job[NumCtx];
  bit shared_job[NumCtx];
  int wait_cycles[NumCtx];
  bit stochastic;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic pos_t random_position();
    case ($urandom_range(
        7, 0
    ))
      0: return pos_t'(-$urandom_range(12, 1));
      1: return pos_t'($urandom_range(20, 0));
      default: return pos_t'($urandom);
    endcase
  endfunction

  // Settings change only while nothing is in flight, as the register port ensures
  task automatic new_settings(bit enable);
    sample.enable = enable;
    sample.seed   = {32'($urandom), 32'($urandom)};
    case ($urandom_range(
        4, 0
    ))
      0: sample.inv_temp = 32'h3F80_0000;
      1: sample.inv_temp = 32'h3F00_0000;
      2: sample.inv_temp = 32'h4000_0000;
      3: sample.inv_temp = 32'h3A83_126F;
      default: sample.inv_temp = {1'b0, 8'($urandom_range(130, 124)), 23'($urandom)};
    endcase
    stochastic = enable;
  endtask

  // A beat of random logits, folded into the reference
  function automatic argmax_upd_t model_beat(int ctx, int channel);
    argmax_upd_t beat;
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx];
    beat.channel = size_t'(channel);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      int unsigned logit, value;
      logit = random_logit(lane);
      beat.logits[lane] = logit;
      if (stochastic) begin
        value = fp_ref_add(
            fp_ref_mul(
                logit, sample.inv_temp
            ),
            noise_of(
                sample,
                region[ctx].base + pos_t'(region[ctx].lane_offset[lane]) + pos_t'(1),
                channel)
        );
      end else begin
        value = logit;
      end
      fold(model[ctx][lane], value, channel);
      fold(greedy[ctx][lane], logit, channel);
    end
    return beat;
  endfunction

  function automatic void check_lanes(int ctx);
    for (int lane = 0; lane < tokens[ctx]; lane++) begin
      int   want;
      pos_t entry;
      want  = best_channel(model[ctx][lane]);
      entry = region[ctx].base + pos_t'(region[ctx].lane_offset[lane]) + pos_t'(1);
      lanes_checked++;
      if (stochastic && greedy[ctx][lane].count != 0 && greedy[ctx][lane].channel[0] != want) begin
        noise_decided++;
      end
      if (int'(result_tokens[lane]) != want) begin
        fail($sformatf(
             "context %0d lane %0d at entry %0d: token %0d, expected %0d",
             ctx,
             lane,
             entry,
             result_tokens[lane],
             want
             ));
      end
      for (int rank = 0; rank < model[ctx][lane].count; rank++) begin
        ranks_checked++;
        if (int'(result_ranks[lane][rank]) != model[ctx][lane].channel[rank]) begin
          fail($sformatf(
               "context %0d lane %0d at entry %0d: rank %0d is channel %0d, expected %0d",
               ctx,
               lane,
               entry,
               rank,
               result_ranks[lane][rank],
               model[ctx][lane].channel[rank]
               ));
        end
      end
    end
    results_checked++;
  endfunction

  // One LM head of context 0 streamed back to back, with its HANDOFF presented beside the last
  // beat. Cycles count the clock edges from the one that takes the first beat to the one that
  // posts the completion. Driving and sampling happen at the falling edge.
  localparam int unsigned MeasureVocabulary = 4096;

  task automatic measure_head(bit enable, output int cycles);
    bit accepted;
    new_settings(enable);
    repeat (4) @(negedge clk);
    position[0] = pos_t'($urandom);
    tokens[0]   = TokenLanes;
    region[0]   = chain_region(position[0]);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      model[0][lane].count  = 0;
      greedy[0][lane].count = 0;
    end
    clear = 2'b01;
    launch_position = position[0];
    launch_tokens = 4'(TokenLanes);
    launch_region = region[0];
    @(negedge clk);
    clear = '0;
    cycles = 0;
    accepted = 1'b0;
    for (int channel = 0; channel < MeasureVocabulary; channel++) begin
      argmax_valid = 1'b1;
      argmax = model_beat(0, channel);
      if (channel == MeasureVocabulary - 1) begin
        cmd_valid = 1'b1;
        cmd = '0;
        cmd.ctx = '0;
        cmd.epoch = epoch[0];
        cmd.opcode = OpHandoff;
        accepted = cmd_ready;
      end
      @(negedge clk);
      cycles++;
    end
    argmax_valid = 1'b0;
    while (!cpl_valid) begin
      if (accepted) cmd_valid = 1'b0;
      accepted = cmd_valid && cmd_ready;
      @(negedge clk);
      cycles++;
      if (cycles > 2 * MeasureVocabulary) begin
        fail("no completion of the HANDOFF");
        break;
      end
    end
    cmd_valid = 1'b0;
    if (!result_valid) fail("completion without results");
    else check_lanes(0);
    if (!enable) greedy_results++;
  endtask

  // Stimulus, one clock at a time
  int jobs_left[NumCtx];
  int beat_ctx;
  int watchdog = 0;
  bit finished = 1'b0;
  bit launched;
  int phases_left;
  int greedy_every;

  function automatic bit all_idle();
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      if (phase[ctx] != JobIdle || jobs_left[ctx] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic start_phase();
    for (int ctx = 0; ctx < NumCtx; ctx++) jobs_left[ctx] = $urandom_range(8, 3);
  endtask

  initial begin
    if (!$value$plusargs("phases=%d", phases_left)) phases_left = 12;
    all_tree = $test$plusargs("tree");
    epoch = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      epoch[ctx] = epoch_t'($urandom);
      phase[ctx] = JobIdle;
      rest[ctx]  = 0;
    end
    for (int lane = 0; lane < TokenLanes; lane++) last_logit[lane] = 32'h3F80_0000;
    clear = '0;
    launch_position = '0;
    launch_tokens = 4'(TokenLanes);
    launch_region = chain_region('0);
    argmax_valid = 1'b0;
    argmax = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    new_settings(1'b1);
    start_phase();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  bit measure;
  int measured[2];

  initial begin
    measure = $test$plusargs("measure");
    if (measure) begin
      wait (rst_n);
      repeat (2) @(negedge clk);
      measure_head(1'b0, measured[0]);
      measure_head(1'b1, measured[1]);
      $display("tb_fn_spec_race: LM head of %0d channels, %0d cycles greedy, %0d cycles stochastic",
               MeasureVocabulary, measured[0], measured[1]);
      // A greedy argmax takes at least one cycle per beat, so this bounds the top four within 1%
      foreach (measured[mode]) begin
        if (measured[mode] * 100 > MeasureVocabulary * 101) begin
          fail($sformatf("%0d cycles for %0d beats", measured[mode], MeasureVocabulary));
        end
      end
      if (results_checked != 2 || noise_decided == 0) fail("an LM head was not checked");
      if (errors == 0) $display("PASS tb_fn_spec_race");
      else $display("FAIL tb_fn_spec_race: %0d errors", errors);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !finished && !measure) begin
      watchdog++;
      if (watchdog > WatchdogCycles) begin
        $display("FAIL tb_fn_spec_race: watchdog");
        $finish;
      end

      // Results of the last cycle
      if (result_valid) begin
        int ctx;
        ctx = int'(result_ctx);
        if (phase[ctx] != JobWait) begin
          fail($sformatf("result of context %0d without a HANDOFF", ctx));
        end else begin
          check_lanes(ctx);
          if (!stochastic) greedy_results++;
          if (tree_job[ctx]) tree_results++;
          if (shared_job[ctx]) shared_results++;
          if (tokens[ctx] < TokenLanes) short_results++;
        end
      end
      if (cpl_valid) begin
        int ctx;
        ctx = int'(cpl.ctx);
        if (phase[ctx] == JobWait) begin
          if (wait_cycles[ctx] > longest_wait) longest_wait = wait_cycles[ctx];
          phase[ctx] <= JobIdle;
          rest[ctx]  <= $urandom_range(40, 0);
        end
      end

      // Drive the next cycle
      clear <= '0;
      argmax_valid <= 1'b0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (phase[ctx] == JobWait) wait_cycles[ctx]++;
      end

      // HANDOFF handshake
      if (cmd_valid && cmd_ready) begin
        phase[int'(cmd.ctx)] <= JobWait;
        wait_cycles[int'(cmd.ctx)] = 0;
        cmd_valid <= 1'b0;
      end else if (!cmd_valid) begin
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          if (phase[ctx] == JobHandoff && !cmd_valid) begin
            cmd_valid <= 1'b1;
            cmd.ctx <= ctx_t'(ctx);
            cmd.epoch <= epoch[ctx];
            cmd.opcode <= OpHandoff;
            handoff_epoch[ctx] = epoch[ctx];
            break;
          end
        end
      end

      // Launches, one per cycle
      launched = 1'b0;
      begin
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          if (!launched && phase[ctx] == JobIdle && jobs_left[ctx] != 0) begin
            if (rest[ctx] != 0) begin
              rest[ctx]--;
            end else begin
              int vocabulary;
              launched = 1'b1;
              jobs_left[ctx]--;
              position[ctx] = random_position();
              tokens[ctx] = $urandom_range(3, 0) == 0 ? $urandom_range(TokenLanes, 1) : TokenLanes;
              region[ctx] =
                  random_region(position[ctx], tokens[ctx], tree_job[ctx], shared_job[ctx]);
              begin
                pos_t first;
                first = pos_t'(-1);
                for (int lane = 0; lane < tokens[ctx]; lane++) begin
                  pos_t entry;
                  entry = region[ctx].base + pos_t'(region[ctx].lane_offset[lane]) + pos_t'(1);
                  if (entry - region[ctx].base < first - region[ctx].base) first = entry;
                end
                if (first[0]) odd_starts++;
              end
              if (position[ctx] > pos_t'(-9)) wraps++;
              clear[ctx] <= 1'b1;
              launch_position <= position[ctx];
              launch_tokens <= 4'(tokens[ctx]);
              launch_region <= region[ctx];
              vocabulary = $urandom_range(MaxVocabulary, 1);
              order[ctx].delete();
              for (int v = 0; v < vocabulary; v++) order[ctx].push_back(v);
              order[ctx].shuffle();
              for (int lane = 0; lane < TokenLanes; lane++) begin
                model[ctx][lane].count  = 0;
                greedy[ctx][lane].count = 0;
              end
              phase[ctx] <= JobBeats;
            end
          end
        end
      end

      // One beat of a context with beats left, a stale beat, or an abort in mid-drain
      beat_ctx = $urandom_range(NumCtx - 1, 0);
      if (phase[beat_ctx] != JobBeats) beat_ctx = NumCtx - 1 - beat_ctx;
      if (phase[beat_ctx] == JobBeats && !clear[beat_ctx] && $urandom_range(9, 0) != 0) begin
        argmax_upd_t beat;
        int ctx;
        ctx = beat_ctx;
        beat.ctx = ctx_t'(ctx);
        if ($urandom_range(299, 0) == 0) begin
          // Abort: the context drops its step and launches anew, beats in flight must vanish
          epoch[ctx] <= epoch[ctx] + epoch_t'(1);
          jobs_left[ctx]++;
          aborts++;
          phase[ctx] <= JobIdle;
          rest[ctx]  <= $urandom_range(3, 0);
        end else if ($urandom_range(99, 0) == 0) begin
          beat.epoch   = epoch[ctx] - epoch_t'(1);
          beat.channel = size_t'($urandom_range(MaxVocabulary - 1, 0));
          for (int lane = 0; lane < TokenLanes; lane++) beat.logits[lane] = 32'h7F80_0000;
          argmax_valid <= 1'b1;
          argmax <= beat;
          stale_sent++;
        end else begin
          beat = model_beat(ctx, order[ctx].pop_front());
          argmax_valid <= 1'b1;
          argmax <= beat;
          if (order[ctx].size() == 0) phase[ctx] <= JobHandoff;
        end
      end

      // Next phase with new settings, greedy every third
      if (all_idle() && !launched && !cmd_valid && !argmax_valid) begin
        if (phases_left == 0) begin
          finished = 1'b1;
          $display(
              "tb_fn_spec_race: %0d results (%0d greedy, %0d with tree positions, %0d with shared positions, %0d short), %0d lanes, %0d ranks, %0d sampled away from the argmax, %0d aborts, %0d stale beats, %0d odd first entries, %0d near the wrap, longest HANDOFF %0d cycles",
              results_checked, greedy_results, tree_results, shared_results, short_results,
              lanes_checked, ranks_checked, noise_decided, aborts, stale_sent, odd_starts, wraps,
              longest_wait);
          if (results_checked < 40 || greedy_results == 0 || aborts == 0 || noise_decided == 0
              || tree_results == 0 || shared_results == 0 || short_results == 0) begin
            fail("too few results, greedy phases, aborts, sampled lanes or tree positions");
          end
          if (longest_wait > RaceLatency + 4) begin
            fail($sformatf("a HANDOFF waited %0d cycles", longest_wait));
          end
          if (errors == 0) $display("PASS tb_fn_spec_race");
          else $display("FAIL tb_fn_spec_race: %0d errors", errors);
          $finish;
        end else begin
          phases_left--;
          new_settings(phases_left % 3 != 1);
          start_phase();
        end
      end
    end
  end

endmodule
