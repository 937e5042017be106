// Argmax and HANDOFF of the speculation controller, both contexts interleaved

module tb_fn_spec_argmax;

  import fn_pkg::*;
  import spec_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned BigVocabulary = 131072;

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

  fn_spec_argmax dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .epoch_i        (epoch),
      .clear_i        (clear),
      .argmax_valid_i (argmax_valid),
      .argmax_i       (argmax),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .result_valid_o (result_valid),
      .result_ctx_o   (result_ctx),
      .result_tokens_o(result_tokens)
  );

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
  int tiles[NumCtx][$];
  int tile_index[NumCtx];
  int tile_offset[NumCtx];
  int wanted[NumCtx][TokenLanes];
  fp32_bits_t peak[NumCtx][TokenLanes];
  bit all_nan[NumCtx][TokenLanes];
  lane_max_t model[NumCtx][TokenLanes];
  epoch_t handoff_epoch[NumCtx];
  bit squashed[NumCtx];
  int stale_beats[NumCtx];
  int rest[NumCtx];
  bit result_seen[NumCtx];
  int jobs_done[NumCtx];
  int big_jobs[NumCtx];

  int jobs_per_ctx;
  int big_per_ctx;
  int errors = 0;
  int results_checked = 0;
  int big_checked = 0;
  int squashes = 0;
  int stale_sent = 0;
  int handoff_same_cycle = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void start_job(int ctx);
    bit big;
    big = big_jobs[ctx] < big_per_ctx && $urandom_range(3, 0) == 0;
    if (jobs_done[ctx] == jobs_per_ctx - 1 && big_jobs[ctx] < big_per_ctx) big = 1'b1;
    if (big) big_jobs[ctx]++;
    vocabulary[ctx] = big ? BigVocabulary : $urandom_range(1500, 1);
    tile_order(vocabulary[ctx], $urandom_range(1, 0), tiles[ctx]);
    tile_index[ctx] = 0;
    tile_offset[ctx] = 0;
    squashed[ctx] = 1'b0;
    result_seen[ctx] = 1'b0;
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
      lane_clear(model[ctx][lane]);
    end
    phase[ctx] = JobBeats;
  endfunction

  function automatic bit beats_left(int ctx);
    return tile_index[ctx] < tiles[ctx].size();
  endfunction

  function automatic argmax_upd_t next_beat(int ctx);
    argmax_upd_t beat;
    int channel;
    channel = tiles[ctx][tile_index[ctx]] * TileChannels + tile_offset[ctx];
    beat.ctx = ctx_t'(ctx);
    beat.epoch = epoch[ctx];
    beat.channel = size_t'(channel);
    for (int lane = 0; lane < TokenLanes; lane++) begin
      beat.logits[lane] = all_nan[ctx][lane] ? random_nan() :
          logit_for(peak[ctx][lane], wanted[ctx][lane], channel, 3);
      lane_fold(model[ctx][lane], beat.logits[lane], channel);
    end
    tile_offset[ctx]++;
    if (tile_offset[ctx] == TileChannels || tiles[ctx][tile_index[ctx]] * TileChannels + tile_offset[ctx]
        == vocabulary[ctx]) begin
      tile_offset[ctx] = 0;
      tile_index[ctx]++;
    end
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

  // Stimulus and checks, one clock at a time
  int watchdog = 0;
  int beat_ctx;
  int sent_ctx;
  argmax_upd_t beat;
  int cmd_owner;
  bit handed_off;
  bit finished;

  initial begin
    if (!$value$plusargs("jobs=%d", jobs_per_ctx)) jobs_per_ctx = 40;
    if (!$value$plusargs("big=%d", big_per_ctx)) big_per_ctx = 1;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      phase[ctx] = JobIdle;
      jobs_done[ctx] = 0;
      big_jobs[ctx] = 0;
      stale_beats[ctx] = 0;
      rest[ctx] = 0;
    end
    epoch = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) epoch[ctx] = epoch_t'($urandom);
    clear = '0;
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
    watchdog++;
    if (watchdog > WatchdogCycles) begin
      $display("FAIL tb_fn_spec_argmax: watchdog after %0d cycles", watchdog);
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
          for (int lane = 0; lane < TokenLanes; lane++) begin
            int expected;
            expected = lane_result(model[ctx][lane]);
            if (!all_nan[ctx][lane] && expected != wanted[ctx][lane]) begin
              $fatal(1, "generator: lane %0d wants %0d, reference gives %0d", lane,
                     wanted[ctx][lane], expected);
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
          end
          results_checked++;
          if (vocabulary[ctx] == BigVocabulary) big_checked++;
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

      // Drive
      clear <= '0;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        case (phase[ctx])
          JobIdle: begin
            if (jobs_done[ctx] < jobs_per_ctx) begin
              start_job(ctx);
              clear[ctx] <= 1'b1;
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

      // Beats of both contexts, in random order and with gaps
      argmax_valid <= 1'b0;
      sent_ctx = -1;
      beat_ctx = $urandom_range(1, 0);
      if (phase[beat_ctx] != JobBeats || (!beats_left(beat_ctx) && stale_beats[beat_ctx] == 0))
        beat_ctx = 1 - beat_ctx;
      if ($urandom_range(7, 0) != 0 && phase[beat_ctx] == JobBeats) begin
        if (squashed[beat_ctx] && stale_beats[beat_ctx] > 0) begin
          argmax_valid <= 1'b1;
          beat = stale_beat(beat_ctx);
          argmax <= beat;
          stale_beats[beat_ctx]--;
          stale_sent++;
        end else if (!squashed[beat_ctx] && beats_left(beat_ctx)) begin
          argmax_valid <= 1'b1;
          beat = next_beat(beat_ctx);
          argmax <= beat;
          sent_ctx = beat_ctx;
        end
      end

      // HANDOFF once the beats are out, sometimes in the cycle of the last beat
      // cmd_valid changes only at the end of the time step, so a second context in the same
      // cycle is held back by its own flag. The draws stay the same so the seeds keep their runs.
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
        if (results_checked == 0 || squashes == 0 || big_checked < NumCtx * big_per_ctx) begin
          fail($sformatf(
               "coverage: %0d results, %0d squashes, %0d big results",
               results_checked,
               squashes,
               big_checked
               ));
        end
        $display(
            "tb_fn_spec_argmax: %0d results, %0d squashes, %0d stale beats, %0d HANDOFFs with the last beat",
            results_checked, squashes, stale_sent, handoff_same_cycle);
        if (errors == 0) $display("PASS tb_fn_spec_argmax");
        else $display("FAIL tb_fn_spec_argmax: %0d mismatches", errors);
        $finish;
      end
    end
  end

endmodule
