// Argmax, top four and HANDOFF of the speculation controller, both contexts interleaved, and the
// step region that goes to the race with each beat

module tb_fn_spec_argmax;

  import fn_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned BigVocabulary = 131072;
  localparam int unsigned Ranks = TreeMaxChildren;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  epoch_t [NumCtx-1:0] epoch;
  logic [NumCtx-1:0] clear;
  logic argmax_valid;
  argmax_upd_t argmax;
  logic cmd_valid, cmd_ready;
  cmd_t cmd;
  logic cpl_valid;
  cpl_t cpl;
  logic result_valid;
  ctx_t result_ctx;
  token_t [TokenLanes-1:0] result_tokens;
  token_t [TokenLanes-1:0][Ranks-1:0] result_ranks;
  logic [3:0] launch_tokens;
  region_t launch_region;
  pos_t race_entry;
  logic [TokenLanes-1:0] race_lanes;
  logic [TokenLanes-1:0][LaneOffsetW-1:0] race_offsets;

  fn_spec_argmax dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .epoch_i        (epoch),
      .clear_i        (clear),
      .launch_tokens_i(launch_tokens),
      .launch_region_i(launch_region),
      .race_entry_o   (race_entry),
      .race_lanes_o   (race_lanes),
      .race_offsets_o (race_offsets),
      .argmax_valid_i (argmax_valid),
      .argmax_i       (argmax),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .result_valid_o (result_valid),
      .result_ctx_o   (result_ctx),
      .result_tokens_o(result_tokens),
      .result_ranks_o (result_ranks)
  );

  // Reference of the four best of a lane, by value with both zeros and the subnormals equal, ties
  // to the lower channel and NaN skipped
  typedef struct {
    int count;
    fp32_bits_t value[Ranks];
    int channel[Ranks];
  } lane_top_t;

  int tie_ranks = 0;
  int adjacent_ties = 0;
  int zero_ties = 0;
  int lower_after_higher = 0;

  function automatic void top_clear(ref lane_top_t top);
    top.count = 0;
  endfunction

  function automatic bit ahead_of(fp32_bits_t value, int channel, fp32_bits_t other_value,
                                  int other_channel);
    if (value_of(value) != value_of(other_value)) return value_of(value) > value_of(other_value);
    return channel < other_channel;
  endfunction

  // last_channel is the channel of the context's beat in the cycle before, or -1
  // The list goes in and out by value, because Verilator takes no ref argument in a function that
  // also counts into the testbench's variables
  function automatic lane_top_t top_fold(lane_top_t top, fp32_bits_t value, int channel,
                                         int last_channel);
    int place;
    if (is_nan(value)) return top;
    place = top.count;
    for (int rank = top.count - 1; rank >= 0; rank--) begin
      if (ahead_of(value, channel, top.value[rank], top.channel[rank])) place = rank;
    end
    for (int rank = 0; rank < top.count; rank++) begin
      if (value_of(value) == value_of(top.value[rank]) && place < Ranks) begin
        tie_ranks++;
        if (top.channel[rank] == last_channel) adjacent_ties++;
        if (value_of(value) == 0.0 && value != top.value[rank]) zero_ties++;
        if (channel < top.channel[rank]) lower_after_higher++;
      end
    end
    if (place >= Ranks) return top;
    for (int rank = Ranks - 1; rank > place; rank--) begin
      top.value[rank]   = top.value[rank-1];
      top.channel[rank] = top.channel[rank-1];
    end
    top.value[place]   = value;
    top.channel[place] = channel;
    if (top.count < Ranks) top.count++;
    return top;
  endfunction

  // Jobs: one LM head per job, ended by a HANDOFF
  typedef enum {
    JobIdle,
    JobBeats,
    JobHandoff,
    JobWait,
    JobRest
  } job_e;

  job_e phase[NumCtx];
  int vocabulary[NumCtx];
  int channels[NumCtx][$];
  int wanted[NumCtx][TokenLanes];
  fp32_bits_t peak[NumCtx][TokenLanes];
  bit all_nan[NumCtx][TokenLanes];
  bit ranked[NumCtx];
  fp32_bits_t palette[NumCtx][TokenLanes][$];
  lane_top_t model[NumCtx][TokenLanes];
  epoch_t handoff_epoch[NumCtx];
  bit squashed[NumCtx];
  int stale_beats[NumCtx];
  int rest[NumCtx];
  bit result_seen[NumCtx];
  int jobs_done[NumCtx];
  int big_jobs[NumCtx];
  int last_channel[NumCtx];
  int last_sent[NumCtx];

  int jobs_per_ctx;
  int big_per_ctx;
  bit all_ranked;
  int cycle = 0;
  int errors = 0;
  int results_checked = 0;
  int ranked_checked = 0;
  int ranks_checked = 0;
  int big_checked = 0;
  int squashes = 0;
  int stale_sent = 0;
  int handoff_same_cycle = 0;

  // Region side of a beat: the first entry after the base, the lanes below the token count and
  // the lane offsets of the region given with the context's clear
  typedef struct {
    bit valid;
    pos_t entry;
    logic [TokenLanes-1:0] lanes;
    logic [TokenLanes-1:0][LaneOffsetW-1:0] offsets;
  } race_side_t;

  race_side_t ctx_side[NumCtx];
  int cleared_at[NumCtx];
  race_side_t sent_side[2];
  race_side_t next_side;
  region_t next_region;
  int next_tokens;
  int sides_checked = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // Channel orders: tiles of 128 ascending channels, in order or shuffled, or every channel shuffled
  function automatic void channel_order(int ctx);
    int tiles[$];
    channels[ctx].delete();
    if (ranked[ctx] && $urandom_range(1, 0) == 0) begin
      for (int channel = 0; channel < vocabulary[ctx]; channel++) channels[ctx].push_back(channel);
      channels[ctx].shuffle();
      return;
    end
    tile_order(vocabulary[ctx], $urandom_range(1, 0), tiles);
    foreach (tiles[tile]) begin
      for (int offset = 0; offset < TileChannels; offset++) begin
        if (tiles[tile] * TileChannels + offset < vocabulary[ctx]) begin
          channels[ctx].push_back(tiles[tile] * TileChannels + offset);
        end
      end
    end
  endfunction

  // A ranked lane draws every logit from a palette, so a small palette repeats its values often
  // and the four ranks are decided by ties
  function automatic void fill_palette(int ctx, int lane);
    int size;
    palette[ctx][lane].delete();
    case ($urandom_range(
        3, 0
    ))
      0: size = 2;
      1: size = 6;
      2: size = 40;
      default: size = vocabulary[ctx];
    endcase
    for (int entry = 0; entry < size; entry++) begin
      if ($urandom_range(3, 0) == 0) palette[ctx][lane].push_back(random_tie(PositiveZero));
      else palette[ctx][lane].push_back(random_value());
    end
  endfunction

  function automatic void start_job(int ctx);
    bit big;
    big = big_jobs[ctx] < big_per_ctx && $urandom_range(3, 0) == 0;
    if (jobs_done[ctx] == jobs_per_ctx - 1 && big_jobs[ctx] < big_per_ctx) big = 1'b1;
    if (big) big_jobs[ctx]++;
    vocabulary[ctx] = big ? BigVocabulary : $urandom_range(1500, 1);
    ranked[ctx] = !big && (all_ranked || $urandom_range(1, 0) == 0);
    channel_order(ctx);
    squashed[ctx] = 1'b0;
    result_seen[ctx] = 1'b0;
    last_sent[ctx] = -2;
    for (int lane = 0; lane < TokenLanes; lane++) begin
      case ($urandom_range(
          9, 0
      ))
        0: wanted[ctx][lane] = 0;
        1: wanted[ctx][lane] = vocabulary[ctx] - 1;
        default: wanted[ctx][lane] = $urandom_range(vocabulary[ctx] - 1, 0);
      endcase
      peak[ctx][lane] = random_peak();
      all_nan[ctx][lane] = $urandom_range(15, 0) == 0;
      if (ranked[ctx]) fill_palette(ctx, lane);
      top_clear(model[ctx][lane]);
    end
    phase[ctx] = JobBeats;
  endfunction

  function automatic bit beats_left(int ctx);
    return channels[ctx].size() != 0;
  endfunction

  function automatic argmax_upd_t next_beat(int ctx);
    argmax_upd_t beat;
    int channel;
    int previous;
    channel = channels[ctx].pop_front();
    previous = last_sent[ctx] == cycle - 1 ? last_channel[ctx] : -1;
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx];
    beat.channel = size_t'(channel);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      if (all_nan[ctx][lane]) begin
        beat.logits[lane] = random_nan();
      end else if (ranked[ctx] && lane > 0 && $urandom_range(3, 0) == 0) begin
        beat.logits[lane] = beat.logits[lane-1];
      end else if (ranked[ctx]) begin
        beat.logits[lane] = palette[ctx][lane][$urandom_range(palette[ctx][lane].size()-1, 0)];
      end else begin
        beat.logits[lane] = logit_for(peak[ctx][lane], wanted[ctx][lane], channel, 3);
      end
      model[ctx][lane] = top_fold(model[ctx][lane], beat.logits[lane], channel, previous);
    end
    last_channel[ctx] = channel;
    last_sent[ctx] = cycle;
    return beat;
  endfunction

  // A beat of an old epoch that would win every lane if it were taken
  function automatic argmax_upd_t stale_beat(int ctx);
    argmax_upd_t beat;
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx] - epoch_t'(1 + $urandom_range(3, 0));
    beat.channel = size_t'($urandom_range(vocabulary[ctx] - 1, 0));
    for (int lane = 0; lane < TokenLanes; lane++) beat.logits[lane] = PositiveInf;
    return beat;
  endfunction

  function automatic void check_results(int ctx);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      int expected;
      expected = model[ctx][lane].count == 0 ? 0 : model[ctx][lane].channel[0];
      if (!ranked[ctx] && !all_nan[ctx][lane] && expected != wanted[ctx][lane]) begin
        $fatal(1, "generator: lane %0d wants %0d, reference gives %0d", lane, wanted[ctx][lane],
               expected);
      end
      if (int'(result_tokens[lane]) != expected) begin
        fail($sformatf(
             "ctx %0d lane %0d: argmax %0d, expected %0d (vocabulary %0d)",
             ctx,
             lane,
             result_tokens[lane],
             expected,
             vocabulary[ctx]
             ));
      end
      if (result_ranks[lane][0] != result_tokens[lane]) begin
        fail($sformatf("ctx %0d lane %0d: rank 0 differs from the token", ctx, lane));
      end
      for (int rank = 0; rank < model[ctx][lane].count; rank++) begin
        ranks_checked++;
        if (int'(result_ranks[lane][rank]) != model[ctx][lane].channel[rank]) begin
          fail($sformatf(
               "ctx %0d lane %0d: rank %0d is channel %0d, expected %0d (vocabulary %0d)",
               ctx,
               lane,
               rank,
               result_ranks[lane][rank],
               model[ctx][lane].channel[rank],
               vocabulary[ctx]
               ));
        end
      end
    end
    results_checked++;
    if (ranked[ctx]) ranked_checked++;
    if (vocabulary[ctx] == BigVocabulary) big_checked++;
  endfunction

  // Stimulus and checks, one clock at a time
  int beat_ctx;
  int sent_ctx;
  argmax_upd_t beat;
  int cmd_owner;
  bit handed_off;
  bit finished;

  initial begin
    if (!$value$plusargs("jobs=%d", jobs_per_ctx)) jobs_per_ctx = 60;
    if (!$value$plusargs("big=%d", big_per_ctx)) big_per_ctx = 1;
    all_ranked = $test$plusargs("ranked");
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      phase[ctx] = JobIdle;
      jobs_done[ctx] = 0;
      big_jobs[ctx] = 0;
      stale_beats[ctx] = 0;
      rest[ctx] = 0;
      last_sent[ctx] = -2;
      last_channel[ctx] = -1;
    end
    epoch = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) epoch[ctx] = epoch_t'($urandom);
    clear = '0;
    launch_tokens = '0;
    launch_region = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) cleared_at[ctx] = -1;
    sent_side[0].valid = 1'b0;
    sent_side[1].valid = 1'b0;
    argmax_valid = 1'b0;
    argmax = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    cmd_owner = 0;
    finished = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_fn_spec_argmax: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (rst_n && !finished) begin
      // Observe
      if (result_valid) begin
        int ctx;
        ctx = int'(result_ctx);
        if (phase[ctx] != JobWait || squashed[ctx]) begin
          fail($sformatf("results for ctx %0d that were not due", ctx));
        end else begin
          result_seen[ctx] = 1'b1;
          check_results(ctx);
        end
      end
      if (cpl_valid) begin
        int ctx;
        ctx = int'(cpl.ctx);
        if (phase[ctx] != JobWait) fail($sformatf("completion for ctx %0d without a HANDOFF", ctx));
        else if (cpl.epoch != handoff_epoch[ctx]) fail("completion carries the wrong epoch");
        else if (!squashed[ctx] && !result_seen[ctx] && !(result_valid && result_ctx == cpl.ctx))
          fail("completion before the results");
        if (phase[ctx] == JobWait) begin
          phase[ctx] = JobRest;
          rest[ctx]  = $urandom_range(4, 3);
          jobs_done[ctx]++;
        end
      end
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        phase[cmd_owner] = JobWait;
      end

      // The region side shows two cycles after its beat was driven
      if (sent_side[1].valid) begin
        sides_checked++;
        if (race_entry != sent_side[1].entry) begin
          fail($sformatf("race entry %0d, expected %0d", race_entry, sent_side[1].entry));
        end
        if (race_lanes != sent_side[1].lanes) begin
          fail($sformatf("race lanes %b, expected %b", race_lanes, sent_side[1].lanes));
        end
        if (race_offsets != sent_side[1].offsets) begin
          fail($sformatf("race lane offsets %h, expected %h", race_offsets, sent_side[1].offsets));
        end
      end
      sent_side[1] = sent_side[0];
      sent_side[0].valid = 1'b0;

      // A new region every cycle, which only a clear may take
      next_region = '0;
      next_region.base = pos_t'($urandom);
      for (int lane = 0; lane < TokenLanes; lane++) begin
        next_region.lane_offset[lane] = LaneOffsetW'($urandom);
      end
      next_tokens = $urandom_range(TokenLanes, 1);
      launch_region <= next_region;
      launch_tokens <= 4'(next_tokens);
      next_side.valid   = 1'b1;
      next_side.entry   = next_region.base + pos_t'(1);
      next_side.offsets = next_region.lane_offset;
      for (int lane = 0; lane < TokenLanes; lane++) next_side.lanes[lane] = lane < next_tokens;

      // Drive
      clear <= '0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        case (phase[ctx])
          JobIdle: begin
            if (jobs_done[ctx] < jobs_per_ctx) begin
              start_job(ctx);
              clear[ctx] <= 1'b1;
              ctx_side[ctx]   = next_side;
              cleared_at[ctx] = cycle;
            end
          end
          JobRest: begin
            if (--rest[ctx] == 0) phase[ctx] = JobIdle;
          end
          JobBeats: begin
            // An abort of the context: the epoch moves on and the job is dropped
            if (!squashed[ctx] && vocabulary[ctx] < BigVocabulary && $urandom_range(
                    7999, 0
                ) == 0) begin
              epoch[ctx] <= epoch[ctx] + epoch_t'(1);
              squashed[ctx] = 1'b1;
              stale_beats[ctx] = $urandom_range(6, 1);
              squashes++;
            end
          end
          default: ;
        endcase
      end

      // Beats of both contexts, in random order and with gaps. A ranked job streams in runs, so
      // that beats of one context often follow each other.
      argmax_valid <= 1'b0;
      sent_ctx = -1;
      beat_ctx = $urandom_range(1, 0);
      if (ranked[1-beat_ctx] && last_sent[1-beat_ctx] == cycle - 1 && $urandom_range(3, 0) != 0)
        beat_ctx = 1 - beat_ctx;
      if (phase[beat_ctx] != JobBeats || (!beats_left(beat_ctx) && stale_beats[beat_ctx] == 0))
        beat_ctx = 1 - beat_ctx;
      if ($urandom_range(7, 0) != 0 && phase[beat_ctx] == JobBeats) begin
        if (squashed[beat_ctx] && stale_beats[beat_ctx] > 0) begin
          argmax_valid <= 1'b1;
          beat = stale_beat(beat_ctx);
          argmax <= beat;
          sent_side[0] = ctx_side[beat_ctx];
          stale_beats[beat_ctx]--;
          stale_sent++;
        end else if (!squashed[beat_ctx] && beats_left(beat_ctx)) begin
          argmax_valid <= 1'b1;
          beat = next_beat(beat_ctx);
          argmax <= beat;
          sent_ctx = beat_ctx;
          // A beat driven with its context's clear meets the old region, because the argmax
          // takes both at the same edge
          sent_side[0] = ctx_side[beat_ctx];
          sent_side[0].valid = cleared_at[beat_ctx] != cycle;
        end
      end

      // HANDOFF once the beats are out, sometimes in the cycle of the last beat
      // cmd_valid changes only at the end of the time step, so a second context in the same
      // cycle is held back by its own flag.
      if (!cmd_valid) begin
        handed_off = 1'b0;
        for (int step = 0; step < NumCtx; step++) begin
          int ctx;
          ctx = (step + $urandom_range(1, 0)) % NumCtx;
          if (!cmd_valid && phase[ctx] == JobBeats
              && ((squashed[ctx] && stale_beats[ctx] == 0) || (!squashed[ctx] && !beats_left(
                  ctx
              ))) && $urandom_range(
                  3, 0
              ) == 0 && !handed_off) begin
            handed_off = 1'b1;
            if (sent_ctx == ctx) handoff_same_cycle++;
            cmd_valid <= 1'b1;
            cmd <= '0;
            cmd.ctx <= ctx_t'(ctx);
            cmd.opcode <= OpHandoff;
            // A squashed job still hands off, with its old epoch, as an engine may have taken it
            cmd.epoch <= squashed[ctx] ? epoch[ctx] - epoch_t'(1) : epoch[ctx];
            handoff_epoch[ctx] = squashed[ctx] ? epoch[ctx] - epoch_t'(1) : epoch[ctx];
            cmd_owner = ctx;
            phase[ctx] = JobHandoff;
          end
        end
      end

      if (jobs_done[0] == jobs_per_ctx && jobs_done[1] == jobs_per_ctx
          && phase[0] == JobIdle && phase[1] == JobIdle) begin
        finished = 1'b1;
        if (results_checked == 0 || squashes == 0 || big_checked < NumCtx * big_per_ctx
            || ranked_checked == 0 || adjacent_ties == 0 || zero_ties == 0
            || lower_after_higher == 0 || handoff_same_cycle == 0 || sides_checked == 0) begin
          fail($sformatf(
               "coverage: %0d results, %0d ranked, %0d squashes, %0d big results, %0d ties next to each other, %0d zero ties, %0d lower channels after higher, %0d HANDOFFs with the last beat, %0d region sides",
               results_checked,
               ranked_checked,
               squashes,
               big_checked,
               adjacent_ties,
               zero_ties,
               lower_after_higher,
               handoff_same_cycle,
               sides_checked
               ));
        end
        $display(
            "tb_fn_spec_argmax: %0d results (%0d ranked), %0d ranks, %0d ties at the ranks (%0d with the beat just before, %0d of +0 and -0 or subnormals, %0d lower channel after a higher), %0d squashes, %0d stale beats, %0d HANDOFFs with the last beat, %0d region sides",
            results_checked, ranked_checked, ranks_checked, tie_ranks, adjacent_ties, zero_ties,
            lower_after_higher, squashes, stale_sent, handoff_same_cycle, sides_checked);
        if (errors == 0) $display("PASS tb_fn_spec_argmax");
        else $display("FAIL tb_fn_spec_argmax: %0d mismatches", errors);
        $finish;
      end
    end
  end

endmodule
