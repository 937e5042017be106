// Harness of the speculation controller testbenches, included in the body of each

localparam int Target = 0;
localparam int Draft = 1;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

// DUT
run_cfg_t run_cfg;
logic run_start, run_stop;
logic [NumCtx-1:0][31:0] kv_seed_len;
logic [NumCtx-1:0] bank_valid;
logic load_start, load_done, load_error;
logic [3:0] cap_log2;

// The run settings, seed lengths, bank flags and capacity are set with blocking writes, also at
// the rising edge, because the model reads them at once. The controller gets copies taken at the
// falling edge, so it sees every write from the next rising edge on in every simulator.
run_cfg_t run_cfg_in;
logic [NumCtx-1:0][31:0] kv_seed_len_in;
logic [NumCtx-1:0] bank_valid_in;
logic [3:0] cap_log2_in;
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
logic [NumCtx-1:0] bank_hold;

fn_spec dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .run_cfg_i              (run_cfg_in),
    .run_start_i            (run_start),
    .run_stop_i             (run_stop),
    .kv_seed_len_i          (kv_seed_len_in),
    .bank_valid_i           (bank_valid_in),
    .draft_load_start_i     (load_start),
    .draft_load_done_i      (load_done),
    .draft_load_error_i     (load_error),
    .draft_cap_log2_i       (cap_log2_in),
    .bank_hold_o            (bank_hold),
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

// Run settings
int runs;
int vocabulary;
int unsigned salt;
int accept_percent;
int prompt_len;
int ring_log2;
int fault_rate;
int run_cycles;

// The host's RUN_CFG writes land between clock edges, so the controller and the model both see
// them from the next edge on
bit cfg_pending = 1'b0;
spec_mode_e cfg_mode;
logic [2:0] cfg_depth;

always @(negedge clk) begin
  if (cfg_pending) begin
    run_cfg.mode  = cfg_mode;
    run_cfg.depth = cfg_depth;
    cfg_pending   = 1'b0;
  end
  run_cfg_in <= run_cfg;
  kv_seed_len_in <= kv_seed_len;
  bank_valid_in <= bank_valid;
  cap_log2_in <= cap_log2;
end

// Token oracle hash and the target-only token stream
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

token_t stream[$];

function automatic token_t stream_at(int index);
  while (stream.size() <= index) begin
    stream.push_back(target_next(stream.size() - 1, stream[stream.size()-1]));
  end
  return stream[index];
endfunction

// History ring of the DMA model
logic [31:0] memory[int];
bit h_busy;
int h_timer;
hist_rsp_t h_rsp;
bit h_commit_part;
int h_part_count;

function automatic int ring_mask();
  return (1 << ring_log2) - 1;
endfunction

// KV length a context starts the run from: its KV_SEED_LEN, at most PROMPT_LEN - 1
function automatic int seed_length(int ctx);
  return kv_seed_len[ctx] < 32'(prompt_len) ? int'(kv_seed_len[ctx]) : prompt_len - 1;
endfunction

// Random ring contents under a new random prompt
function automatic void seed_history();
  stream.delete();
  memory.delete();
  for (int index = 0; index <= ring_mask(); index++) memory[index] = $urandom;
  for (int index = 0; index < prompt_len; index++) begin
    token_t token;
    token = token_t'($urandom_range(vocabulary - 1, 0));
    stream.push_back(token);
    memory[index&ring_mask()] = 32'(token);
  end
endfunction

// Commit in flight, and the outputs expected when it lands
bit pc_valid;
int pc_entry;
int pc_count;
int pc_written;
int pc_in_flight;
int pc_lt;
int pc_gen;
token_t pc_c;
bit pc_stop;
int pc_accepted;
int pc_depth;
int e_lt, e_gen, e_accepted, e_rejected;

// Commit of a retired target step as the specification sizes it: the accepted drafts and the
// bonus, or the first token after the prompt, cut at MAX_TOKENS and after EOS. The record is set
// up unless nothing is left to commit, and the count is returned.
function automatic int size_commit(step_t step, bit prompt, int generated_before,
                                   output int offered);
  token_t results[TokenLanes];
  token_t candidates[TokenLanes];
  int room, count, first_eos;
  for (int lane = 0; lane < int'(step.tokens); lane++) begin
    results[lane] = target_next(step.position + lane, step.token_ids[lane]);
  end
  pc_accepted = 0;
  pc_depth = 0;
  if (prompt) begin
    candidates[0] = results[step.tokens-1];
    offered = 1;
    pc_entry = step.position + step.tokens;
  end else begin
    pc_depth = step.tokens - 1;
    while (pc_accepted < pc_depth && step.token_ids[pc_accepted+1] == results[pc_accepted])
    pc_accepted++;
    for (int lane = 0; lane <= pc_accepted; lane++) candidates[lane] = results[lane];
    offered  = pc_accepted + 1;
    pc_entry = step.position + 1;
  end
  if (run_cfg.max_tokens == 0) room = 8;
  else if (longint'(run_cfg.max_tokens) <= longint'(generated_before)) room = 0;
  else room = run_cfg.max_tokens - generated_before < 8 ? run_cfg.max_tokens - generated_before : 8;
  first_eos = TokenLanes + 1;
  for (int lane = offered - 1; lane >= 0; lane--) begin
    if (run_cfg.eos_enable && candidates[lane] == run_cfg.eos_id) first_eos = lane + 1;
  end
  count = offered;
  if (room < count) count = room;
  if (first_eos < count) count = first_eos;

  for (int lane = 0; lane < count; lane++) begin
    if (candidates[lane] != stream_at(pc_entry + lane))
      fail($sformatf(
           "model: candidate %0d is %0d, the token stream has %0d",
           lane,
           candidates[lane],
           stream_at(
               pc_entry + lane
           )
           ));
  end
  if (count == 0) return 0;
  pc_valid = 1'b1;
  pc_count = count;
  pc_written = 0;
  pc_in_flight = 0;
  pc_lt = pc_entry + count - 1;
  pc_gen = generated_before + count;
  pc_c = candidates[count-1];
  pc_stop = (run_cfg.max_tokens != 0 && pc_gen >= int'(run_cfg.max_tokens))
      || (run_cfg.eos_enable && first_eos <= count);
  return count;
endfunction

// Tokens of a commit write, against the target-only stream
function automatic void take_commit_write(hist_req_t request, int first, int count);
  for (int lane = 0; lane < count && lane < 8; lane++) begin
    if (request.data[lane] != 32'(stream_at(first + lane)))
      fail($sformatf(
           "history write entry %0d holds %0h, expected %0h",
           first + lane,
           request.data[lane],
           stream_at(
               first + lane
           )
           ));
  end
  pc_in_flight += count;
  h_commit_part = 1'b1;
  h_part_count  = count;
endfunction

function automatic void check_commit_outputs();
  if (committed != 32'(e_lt)) fail($sformatf("COMMITTED %0d, expected %0d", committed, e_lt));
  if (generated != 32'(e_gen)) fail($sformatf("GENERATED %0d, expected %0d", generated, e_gen));
  if (kv_len[Target] != 32'(e_lt)) fail("target KV length differs from COMMITTED");
  if (accepted != 4'(e_accepted) || rejected != 4'(e_rejected))
    fail($sformatf(
         "accepted %0d rejected %0d, expected %0d and %0d",
         accepted,
         rejected,
         e_accepted,
         e_rejected
         ));
endfunction

// Scheduler model: runs each launched step as beats, a HANDOFF and an END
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
token_t s_wanted[NumCtx][TokenLanes];
fp32_bits_t s_peak[NumCtx][TokenLanes];
lane_max_t s_model[NumCtx][TokenLanes];
int s_stale_beats[NumCtx];
epoch_t s_stale_epoch[NumCtx];
int s_cmd_owner;
int expect_parked[NumCtx];

function automatic void sched_start(int ctx, step_t step, int most_delay);
  s_step[ctx]  = step;
  s_phase[ctx] = SchedDelay;
  s_delay[ctx] = $urandom_range(most_delay, 0);
  tile_order(vocabulary, $urandom_range(1, 0), s_tiles[ctx]);
  s_tile_index[ctx]  = 0;
  s_tile_offset[ctx] = 0;
  for (int lane = 0; lane < TokenLanes; lane++) begin
    if (lane >= int'(step.tokens))
      s_wanted[ctx][lane] = token_t'($urandom_range(vocabulary - 1, 0));
    else if (ctx == Target)
      s_wanted[ctx][lane] = target_next(
          step.region.base + step.region.lane_offset[lane], step.token_ids[lane]
      );
    else s_wanted[ctx][lane] = draft_result(step, lane);
    s_peak[ctx][lane] = random_peak();
    lane_clear(s_model[ctx][lane]);
  end
endfunction

function automatic argmax_upd_t sched_beat(int ctx);
  argmax_upd_t beat;
  int channel;
  channel = s_tiles[ctx][s_tile_index[ctx]] * TileChannels + s_tile_offset[ctx];
  beat.ctx = ctx_t'(ctx);
  beat.epoch = epoch[ctx];
  beat.channel = size_t'(channel);
  for (int lane = 0; lane < TokenLanes; lane++) begin
    beat.logits[lane] = logit_for(s_peak[ctx][lane], s_wanted[ctx][lane], channel, 2);
    lane_fold(s_model[ctx][lane], beat.logits[lane], channel);
  end
  s_tile_offset[ctx]++;
  if (s_tile_offset[ctx] == TileChannels || channel + 1 == vocabulary) begin
    s_tile_offset[ctx] = 0;
    s_tile_index[ctx]++;
  end
  return beat;
endfunction

// Run sequencing
bit m_active;
int cycle = 0;
int run_index = 0;
int idle_cycles = 0;
bit finished = 1'b0;

// Inputs idle and models empty, ahead of reset
function automatic void drive_idle(int ring);
  run_cfg = '0;
  run_cfg.depth = 3'd1;
  run_cfg.prompt_len = 1;
  run_cfg.hist_size_log2 = 5'(ring);
  vocabulary = 16;
  prompt_len = 1;
  ring_log2 = ring;
  run_start = 1'b0;
  run_stop = 1'b0;
  kv_seed_len = '0;
  bank_valid = '0;
  load_start = 1'b0;
  load_done = 1'b0;
  load_error = 1'b0;
  cap_log2 = 4'd6;
  launch_ready = 1'b0;
  end_valid = 1'b0;
  end_ctx = '0;
  squash_done = '0;
  fault_abort = '0;
  retry_allowed = '0;
  cmd_valid = 1'b0;
  cmd = '0;
  epoch = '0;
  argmax_valid = 1'b0;
  argmax = '0;
  hist_req_ready = 1'b0;
  hist_rsp_valid = 1'b0;
  hist_rsp = '0;
  pc_valid = 1'b0;
  h_busy = 1'b0;
  for (int ctx = 0; ctx < NumCtx; ctx++) begin
    s_phase[ctx] = SchedIdle;
    s_stale_beats[ctx] = 0;
    expect_parked[ctx] = 0;
    epoch[ctx] = epoch_t'($urandom);
  end
endfunction

// Completion of a HANDOFF, against the generator's own argmax, and the END delay that follows
function automatic void check_completion(int most_end_delay[NumCtx]);
  int ctx;
  ctx = int'(cpl.ctx);
  if (s_phase[ctx] == SchedWaitCpl && cpl.epoch == epoch[ctx]) begin
    for (int lane = 0; lane < int'(s_step[ctx].tokens); lane++) begin
      if (lane_result(s_model[ctx][lane]) != int'(s_wanted[ctx][lane]))
        $fatal(
            1,
            "generator: lane %0d reference %0d, wanted %0d",
            lane,
            lane_result(
                s_model[ctx][lane]
            ),
            s_wanted[ctx][lane]
        );
    end
    s_phase[ctx] = SchedEnd;
    s_delay[ctx] = $urandom_range(most_end_delay[ctx], 0);
  end else if (cpl.epoch == epoch[ctx]) begin
    fail($sformatf("completion for ctx %0d without a HANDOFF", ctx));
  end
endfunction

function automatic void check_parks();
  for (int ctx = 0; ctx < NumCtx; ctx++) begin
    if (parked[ctx]) begin
      if (expect_parked[ctx] == 0) fail($sformatf("unexpected park of ctx %0d", ctx));
      expect_parked[ctx] = 0;
    end else if (expect_parked[ctx] != 0) begin
      if (--expect_parked[ctx] == 0) fail($sformatf("ctx %0d was not parked", ctx));
    end
  end
endfunction

// Handshakes of the cycle that just ended
task automatic take_handshakes();
  if (cmd_valid && cmd_ready) begin
    cmd_valid <= 1'b0;
    if (s_phase[s_cmd_owner] == SchedHandoff) s_phase[s_cmd_owner] = SchedWaitCpl;
  end
  if (hist_req_valid && hist_req_ready) hist_accept(hist_req);
endtask

function automatic void check_run_done();
  if (run_done) begin
    if (!m_active) fail("run done outside a run");
    else check_run_end();
  end
endfunction

task automatic end_pulses();
  run_start <= 1'b0;
  run_stop <= 1'b0;
  end_valid <= 1'b0;
  fault_abort <= '0;
  squash_done <= '0;
  hist_rsp_valid <= 1'b0;
  argmax_valid <= 1'b0;
  load_start <= 1'b0;
  load_done <= 1'b0;
endtask

// Scheduler, one END a cycle
task automatic issue_end(input bit hold_draft, output int retired);
  retired = -1;
  for (int ctx = 0; ctx < NumCtx; ctx++) begin
    case (s_phase[ctx])
      SchedDelay: if (s_delay[ctx]-- == 0) s_phase[ctx] = SchedBeats;
      SchedEnd: begin
        if (s_delay[ctx] > 0) begin
          s_delay[ctx]--;
        end else if (retired < 0 && !(ctx == Draft && hold_draft)) begin
          end_valid <= 1'b1;
          end_ctx   <= ctx_t'(ctx);
          s_phase[ctx] = SchedIdle;
          model_retire(ctx);
          retired = ctx;
        end
      end
      default: ;
    endcase
  end
endtask

// Beats of both contexts, with gaps, and a few of old epochs after an abort
task automatic issue_beat(int first_ctx, bit fault_now[NumCtx]);
  bit beat_issued;
  beat_issued = 1'b0;
  for (int attempt = 0; attempt < NumCtx; attempt++) begin
    int ctx;
    ctx = (first_ctx + attempt) % NumCtx;
    if (!beat_issued && $urandom_range(7, 0) != 0) begin
      if (s_stale_beats[ctx] > 0 && !fault_now[ctx]) begin
        argmax_valid <= 1'b1;
        argmax <= '0;
        argmax.ctx <= ctx_t'(ctx);
        argmax.epoch <= s_stale_epoch[ctx];
        argmax.channel <= size_t'($urandom_range(vocabulary - 1, 0));
        argmax.logits <= {TokenLanes{PositiveInf}};
        s_stale_beats[ctx]--;
        beat_issued = 1'b1;
      end else if (s_phase[ctx] == SchedBeats && !fault_now[ctx]) begin
        argmax_valid <= 1'b1;
        argmax <= sched_beat(ctx);
        beat_issued = 1'b1;
        if (s_tile_index[ctx] == s_tiles[ctx].size()) begin
          s_phase[ctx] = SchedHandoff;
          s_delay[ctx] = $urandom_range(3, 0);
        end
      end
    end
  end
endtask

// HANDOFF commands, one at a time on the port
task automatic issue_handoff(bit port_busy, bit fault_now[NumCtx]);
  bit handoff_issued;
  handoff_issued = port_busy;
  for (int ctx = 0; ctx < NumCtx; ctx++) begin
    if (s_phase[ctx] == SchedHandoff && !fault_now[ctx]
        && !(cmd_valid && !cmd_ready && s_cmd_owner == ctx)) begin
      if (s_delay[ctx] > 0) begin
        s_delay[ctx]--;
      end else if (!handoff_issued) begin
        cmd_valid <= 1'b1;
        cmd <= '0;
        cmd.ctx <= ctx_t'(ctx);
        cmd.epoch <= epoch[ctx];
        cmd.opcode <= OpHandoff;
        s_cmd_owner = ctx;
        handoff_issued = 1'b1;
      end
    end
  end
endtask

task automatic drive_ready();
  launch_ready   <= $urandom_range(9, 0) < 7;
  hist_req_ready <= $urandom_range(9, 0) < 6;
endtask

// The next run, set up in the model and started at the controller
task automatic start_run();
  configure_run();
  run_start <= 1'b1;
  model_start();
  run_index++;
endtask

// Verdict line of the test, which ends it
task automatic finish_test(string top);
  if (errors == 0) $display("PASS %s", top);
  else $display("FAIL %s: %0d mismatches", top, errors);
  $finish;
endtask
