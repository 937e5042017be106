Speculation controller
======================

The speculation controller (``fn_spec``) decides every step that runs on the
chip. It keeps a running argmax per context, takes the eight results at each
HANDOFF, plans the next step of each context from the committed state,
launches it to the scheduler and, when a target step retires, writes the new
tokens to the token history and commits them once the write is answered OKAY.
All three modes are built: target-only, sequential and adaptive parallel
drafting.

Each context has a small planner. Whenever the context is idle, healthy and
the run is active, the planner computes the next step from registers alone,
reads its input tokens from the history if it needs them, and offers the
launch. A relaunch after a fault or a squash is therefore just the next plan.
The draft's work is kept as a chain of drafted tokens above Lt, and a commit
either keeps the chain or rolls it back to the new Lt.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_spec_pkg.sv``
     - types shared by the parts below
   * - ``fn_spec.sv``
     - run control, launch port, history arbitration, target retirement and
       commit
   * - ``fn_spec_draft.sv``
     - draft chain and rounds, program switch and window floor, rollback and
       clamps of the draft's valid length
   * - ``fn_spec_plan.sv``
     - next step of both contexts, with its registered gaps and window floor
   * - ``fn_spec_ctx.sv``
     - planned and running step of one context, squash, fault abort and park
   * - ``fn_spec_argmax.sv``
     - streaming argmax of both contexts and the HANDOFF engine
   * - ``fn_spec_commit.sv``
     - prefix match, MAX_TOKENS and EOS cut, new lengths (three stages)
   * - ``fn_spec_hist.sv``
     - token-history client, split at the ring end
   * - ``fn_spec_window.sv``
     - history window read ahead for the catch-up of a pending program switch

Argmax
------

Beats arrive from the tensor drain at up to one per cycle, each with one
output channel for the eight token lanes and the context and epoch of its
matmul. There is no back-pressure, so the path takes a beat every cycle. It
has three stages:

#. The beat is registered if its epoch is the current epoch of its context.
#. The eight logits become order keys, as the FP32 compare unit forms them. A
   subnormal reads as zero, both zeros get the key 0x80000000, a positive
   value gets its sign bit set and a negative value is inverted. NaN is
   flagged. The epoch is checked again, so a beat caught by an epoch change
   between the stages is dropped too.
#. Each lane of the beat's context compares its key with the running key and
   its channel with the running channel side by side. The beat replaces the
   running maximum if it is not NaN and the lane is empty, the key is greater,
   or the keys are equal and the channel is lower.

Storing keys instead of values keeps the conversion out of the update loop,
so the stage holds one 32-bit magnitude compare, an 18-bit compare of the
channels beside it and a select. Because ties are settled by the channel
index, the result does not depend on the order in which the tiles drain. The state is two contexts
of eight lanes, each an empty flag, a 32-bit key and an 18-bit channel.

HANDOFF arrives on the controller's CMP engine port. We take one at a time.
After accepting it we wait until neither of the first two stages holds a beat
of that context, then copy the eight channel indices, clear the state and
post the completion in the next cycle, together with the results. A lane that
saw only NaN logits has no maximum and hands over channel 0. A HANDOFF whose
epoch is no longer current completes without handing anything over, so its
completion is dropped by the scheduler. The state of a context is also cleared
when its launch is accepted.

Run control
-----------

START is taken only when no run is active and the active program bank of the
target is valid, and that of the draft too unless the mode is target-only.
At START the committed length Lt is set to KV_SEED_LEN of the target, but at
most PROMPT_LEN - 1, so at least the last prompt token is run and yields the
first token. The draft's valid length starts at its own KV_SEED_LEN. STOP
stops new plans. A step already planned is still launched and retired, and
the run ends when no plan, step, commit or abort is left.

.. list-table:: Status outputs
   :header-rows: 1

   * - Output
     - Meaning
   * - ``run_active_o``
     - from the cycle after START until the run ends
   * - ``run_done_o``
     - one-cycle pulse at the end of the run
   * - ``committed_o``
     - Lt, also ``kv_len_o[0]``
   * - ``generated_o``
     - tokens committed in this run
   * - ``kv_len_o[1]``
     - the draft's valid length register, which moves in the cycle after the
       END, commit, abort, switch or START that changes it
   * - ``token_commit_o``
     - one-cycle pulse at each commit, with the new Lt already on
       ``committed_o``
   * - ``accepted_o``, ``rejected_o``
     - a and k - a of a verify, in the cycle of its commit, zero otherwise
   * - ``squash_req_o[1]``, ``squash_event_o``
     - one-cycle pulse per squash request of the draft, in the cycle of the
       commit that causes it (``squash_req_o[0]`` is always low)
   * - ``parked_o``
     - one-cycle pulse per context when it is parked
   * - ``ctx_state_o``
     - parked, faulted (fault abort until squash done), squashing (squash
       request until squash done or END), running or idle

The run also ends, with ``run_done_o``, when MAX_TOKENS or an EOS is
committed. A parked target leaves the run active until the host writes STOP.

Steps
-----

The target plans a prompt step while the first token is not yet committed.
It reads up to eight entries from Lt and launches them at position Lt. When
the step retires, Lt moves to the end of the step, or, for the last prompt
step, lane n - 1 of the results goes to the commit path as the first token.

After that, each target step starts from c, the last committed token. In
target-only mode the step is [c] at Lt and b = T1. In the two drafting modes
the target waits until the draft has drafted the k tokens of the round based
at Lt and then verifies [c, d1 .. dk]. In sequential mode it also waits for
the draft to go idle. If the draft is parked, faulted or has no valid bank,
the target runs target-only steps, so tokens keep coming. A draft that is
waiting for a squash counts as healthy, so the target waits for its fresh
drafts instead.

The draft chain
~~~~~~~~~~~~~~~

The draft keeps its valid length V, its window floor F and sixteen token
slots, one per history entry modulo 16, all held in ``fn_spec_draft``. With the limit equal to PROMPT_LEN
before the first token and Lt after it, the draft plans as follows:

#. If a program switch is pending, the catch-up step from the new floor (see
   `Program switch`_).
#. If V is below the limit, a catch-up step of up to eight tokens read from
   entry V, at position V.
#. Otherwise, once the first token is committed, the one-token chain step at
   position V. Its input is c when V = Lt and otherwise the slot of entry V,
   which holds the draft's own token for that entry.

A retired catch-up step raises V to the end of its inputs. A retired chain
step raises V to its position plus one and writes lane 0 of its results into
the slot of entry V + 1. Once V is at or above Lt, the drafts above Lt are
entries Lt + 1 to V, and their count A = V - Lt needs only five bits.

Rounds
~~~~~~

Each verify takes the drafts of one round. The front round starts with the
chain step at Lt and reads its depth k from RUN_CFG when that step is planned.
It is complete when A reaches k. In sequential mode the chain stops there, and
a round starts only while the target is idle, so it drafts from a settled
commit.

In adaptive parallel mode the draft carries on while the target verifies. The
step at Lt + k drafts the guess for the bonus, and the step at Lt + k + 1
starts the next round, which reads its own depth k'. The chain stops when A
reaches k + 1 + k', so the draft is never more than 15 entries above Lt and
the slots never wrap onto a live entry. For example, with k = 3 and the
target slow, the draft runs at Lt + 3 (the guess), then Lt + 4 to Lt + 6 (the
next round) and then waits.

Verification and commit
~~~~~~~~~~~~~~~~~~~~~~~

When a target step retires, ``fn_spec_commit`` takes the step's token ids and
results. Draft i, in lane i, is accepted while it equals the result of lane
i - 1, which gives a, and the candidates are T1 .. Ta+1. The number m of
tokens committed is the smallest of a + 1, the room left below MAX_TOKENS
(none when MAX_TOKENS is 0) and the position of the first EOS among the
candidates plus one, when EOS is enabled. If m is 0 nothing is written and
the run stops. Otherwise the m tokens are written to entries Lt + 1 onwards
and, on the OKAY, Lt grows by m, GENERATED by m, c becomes the last of them,
and the run stops if the limit or an EOS was reached.

What the commit does to the draft depends on the verify. A verify launched in
adaptive parallel mode keeps the chain when a = k, the commit was not cut,
the front round is the one verified, and either the guess slot (entry
Lt + k + 1, the new Lt) equals b or the guess is not drafted yet (V <= Lt + k).
The next round then becomes the front round, and V and the slots stay as they
are. In the second case the guess step is still to come or in flight, and its
input dk is committed, so it stays valid whatever it drafts. The chain then
continues from b at the new Lt.

Otherwise every chain step at or above the new Lt was drafted from a rejected
token or from a guess that differs from b. Both rounds end, V is clamped to
the new Lt and the draft step in flight, which is at V, is squashed (see
`Squash`_). A planned step that is not launched is withdrawn instead. A step
that retires in the same cycle needs neither, because the clamp takes its
finish back to the new Lt. For example, a verify of [c, d1, d2, d3] at Lt =
100 that rejects d1 commits b at 101 and clamps V from 104 to 101, and the
draft step at 104 is squashed. The restarted draft step is [b] at 101 with b
taken from the commit, so the relaunch needs no history read.

The commit of a target-only step or of a sequential verify clamps V to the
new Lt and ends both rounds. A draft step running at that moment was drafted
from an old c and is marked stale, so its retirement changes nothing, and a
planned one is withdrawn. In sequential mode this is exactly the rejection
rule, because the draft never runs past its own last token. After an
all-accept, V is Lt + k against the new Lt + k + 1, so the draft catches up on
dk before it drafts again. Catch-up steps read committed entries only and are
never stale.

Program switch
~~~~~~~~~~~~~~

The controller follows the draft's program loads with ``draft_load_start_i``,
``draft_load_done_i`` and ``draft_load_error_i``. A load that completes
without error makes a switch pending, a new load cancels it, and the next
launch of the draft switches banks in the scheduler and clears it. START
clears it too, because a program loaded before the run is the run's own.

While a switch is pending the draft plans a catch-up from the floor F =
max(0, Lt - W), with W = 2^KV_CAP_LOG2 - 16. When that step is launched, the
floor register takes F, V is set to F and both rounds end, and every later
draft step carries F. The draft then catches up from F to Lt through the
history, up to eight tokens a step, before it drafts again.

The first of these catch-up steps does not read the history itself. From the
cycle the load completes, whatever the draft is doing, ``fn_spec_window``
reads the committed entries from F onwards into sixteen slots, one per entry
modulo 16, up to eight entries a read, until it holds the entries below
min(F + 16, limit). The catch-up is launched from the slots once they hold
its entries. A commit moves F by at most eight, so the slots still hold the
catch-up's entries after the commit that squashes the draft, and the window
reads on in the background to stay sixteen entries ahead. For example, with
a capacity of 64 (W = 48) and Lt = 60 the window holds entries 12 to 27. A
commit of three tokens moves F to 15, and the catch-up takes entries 15 to 22
from the slots at once. The window is emptied at START and kept from one
switch to the next, because committed entries do not change during a run.

KV_CAP_LOG2 here is the capacity the switch launch will run with. The top
level connects ``draft_cap_log2_i`` to the register port's ``kv_cap_next_o``,
the draft's shadow KV_CAP_LOG2, which equals the armed value while the program
arm is pending (shadow writes are refused then), so a KV_CAP_LOG2 armed
together with the program is used.

A load can complete while a non-switch plan of the draft waits for the launch
port. The launch then switches banks with the old floor, so the step is marked
stale and the floor is moved as above as soon as the draft is idle again.

Squash
~~~~~~

A squash request is a one-cycle pulse on ``squash_req_o[1]``, registered after
the commit that decides it, so it always follows the launch of the step it is
meant for. The step is forgotten at once and the context waits in the
squashing state. The scheduler takes the request if the step is still
running, and answers with ``squash_done_i``. If the step's END had already
retired, the scheduler drops the request and the END that arrives answers it
instead, as the squash protocol models require. The controller sends no epoch
of its own. It raises a request only for a step that is running in the
current epoch, because every abort of the context reaches the controller in
the cycle the scheduler takes it, so the top level gives the scheduler the
current epoch with the request.

A fault abort that arrives in the cycle of the decision takes the step itself
and no request is sent. One that arrives while the context is squashing is
merged into the squash. The context then waits for the squash done, not for an
END, and the squash done is handled as the fault's (relaunch or park by
``retry_allowed_i``). A squash done without a merged fault always relaunches,
because ``retry_allowed_i`` only refers to faults.

History client
~~~~~~~~~~~~~~

The commit write goes first, then the target's reads, then the draft's, and
the window's last. One request is outstanding at a time. The entry index is masked to the ring, and
an access that would run past the end is split into two requests, the second
from entry 0, whose data is merged back into lane order. A read that comes
back with an error is dropped and the step is planned again. A write that
comes back with an error leaves the commit undone, so the target plans the
same step again from the previous commit.

Faults and relaunch
-------------------

``fault_abort_i[c]`` forgets the step of context c that is running, withdraws
a launch that is still offered and drops a history read of c when it returns.
An END of c in the same cycle is ignored, and a launch of c accepted in that
cycle is taken as dropped by the squash. A draft abort also ends the draft
round and clamps V to the limit. A commit that is already writing carries on,
because its step retired with every write answered.

When ``squash_done_i[c]`` follows, the context plans again at once if
``retry_allowed_i[c]`` is set, and is parked otherwise. A parked context is
released only by the next START. From the squash done to ``launch_valid_o``
of a relaunch that needs no history read takes two cycles, which is one cycle
to clear the abort and one to register the plan. The same holds after a
squash, whose relaunch is a chain step from registers. With the scheduler's
ten cycles from launch to first issue, the restarted draft step issues about
twelve cycles after the squash done. In sequential mode a restarted round
waits for the target to go idle, which is slower by design. A pending program
switch makes the restart the switch's catch-up, which is launched from the
history window and so waits only for the squash done, like any other restart.
It waits for the history too only when the load completed so shortly before
the restart that the window has not been read yet, which takes one LPDDR read
latency (about 150 cycles) from the load's completion.

Launch port
-----------

Both planners offer into one port. The target has priority when neither is
waiting, and a launch that is waiting holds the port and its payload until it
is accepted, its context is aborted, or a commit squashes or withdraws it. The
scheduler is ready for a draft launch whenever the draft has no abort pending,
so in practice only an aborted launch is ever taken back.

Timing
------

The argmax update is the tightest loop, with one compare per stage as above.
Planning needs a 33-bit subtraction (the gap to the prompt end or to the
draft's limit) followed by a compare against eight, which together with the
plan select takes more than a cycle. The planner therefore registers the gaps
to the prompt end, to Lt and to PROMPT_LEN, the step ends at the start plus
eight, V + 1 and the draft count A (five bits of V - Lt), together with the
lengths they were formed from (PROMPT_LEN, Lt and V). A plan that needs them
waits while any of those lengths differs from its registered copy, so a
context plans one cycle later after every commit, prompt step, draft
retirement and START. A target-only decode step needs none of them and is
planned at once. The floor of a program switch takes two more stages, one for
Lt - W and one for the gaps from F to Lt and to PROMPT_LEN, and is checked
against the Lt, KV_CAP_LOG2 and PROMPT_LEN it was formed from in the same way.
KV_CAP_LOG2 is registered at the input, because the subtraction does not fit
behind the port's input delay. The history window forms its next read from
the floor in three more stages and registers its cover of the catch-up, and
after every read it waits three cycles before it trusts either again.

In adaptive parallel mode the draft plans while a commit is on its way, but
not in the cycle the commit lands, so no plan is formed from a chain that the
commit rolls back. The token slots are read through 16-to-1 multiplexers,
seven for the verify's lanes (indexed by Lt + i) and one for the chain step's
input (indexed by V).

PROMPT_LEN, HIST_BASE and HIST_SIZE_LOG2 are registered at the input, which is
safe because the register port lets them change only while no run is active,
and START itself reads the port. MAX_TOKENS is registered as well, so a write
of it reaches the commit path one cycle later. The commit path spends three
stages on the match, the cut and the new lengths. The history address is one
40-bit add in a stage of its own, and the split at the ring end is worked out
in the same stage from the registered offset. The address of a failed commit
write is summed from a ring offset registered the cycle before.

The clamps of V at a commit and at a draft abort compare the committed length
and the limit with both the old V and the finish of a retiring draft step.
These compares are kept as separate nets (the ``keep`` attribute), because
synthesis would otherwise share one compare behind the select by END and the
fault abort, which arrive late. The decision to keep the chain adds one more
kept compare (V below the new Lt) beside a slot read and a 17-bit compare with
b, all from registers, and the squash request is registered after it.

Synthesis of the controller alone at the slow corner, with the top level's
clock and port constraints (inputs arriving at 30 % of the period), gives a
worst slack of +63 ps before placement, on the floor subtraction. It has
22,000 cells and 5,181 registers.

Not built
---------

* Target-only steps of the target while the draft catches up. The target
  waits for the draft's k tokens instead, which is slower after a long
  catch-up but gives the same tokens.

Verification
------------

``tb_fn_spec_argmax`` drives both contexts' beats interleaved with gaps,
vocabularies from 1 to 1,500 channels and one of 131,072 per context, tiles in
shuffled order, NaNs of both signs, signed zeros, subnormals, infinities and
ties placed above the wanted channel. It issues HANDOFF in the cycle of the
last beat or later, moves epochs while beats are in flight, sends old-epoch
beats that would win every lane, and hands off with old epochs. Every lane is
checked against a reference that follows the specified rule on decoded values.

``tb_fn_spec`` runs 20 random runs per seed against models of the scheduler,
the tensor drain and the history client. The target's next token is a hash of
the position and the input token, and the draft agrees with it at a random
rate, so the committed stream must be the target-only stream in every mode.
The model checks every launch (context, n, P, F and token ids), every history
access and write, every commit (COMMITTED, GENERATED, the target KV length,
accepted and rejected), parks, the draft's valid length and the run end, and
at the end reads the history back. Runs mix the three modes, depths 1 to 7,
seeds, rings of 64 entries crossed by long prompts, MAX_TOKENS, EOS, STOP,
ignored STARTs, history errors, fault aborts with and without retry, and
random back-pressure. ``tb_fn_spec_big_vocab`` runs one sequential run with a
vocabulary of 131,072.

One history read in eight gets a fault abort on a context picked at random
while the read is out, so about half of them hit the context that waits for
the read, which must then drop the answer. At a draft END the testbench checks
that ``kv_len_o[1]`` has not moved yet, unless a commit, abort, START or launch
came within the three cycles before.

The model also keeps the input token that every draft position was last
written with. At each draft launch, every position below the step's own must
hold the committed token (at or below Lt) or the current round's draft (above
it), and the step must not start past the draft's valid length.

Since adaptive parallel mode has its own testbench, ``tb_fn_spec`` runs only
target-only and sequential mode. Both testbenches include one harness
(``spec_tb_harness.svh``) with the DUT, the beats and HANDOFFs of the
scheduler model, the history ring and the checks of every commit. The
including testbench provides ``target_next``, ``draft_result``,
``model_retire``, ``hist_accept``, ``configure_run``, ``model_start`` and
``check_run_end``.

``tb_fn_spec_mode_change`` writes RUN_CFG during sequential runs at k = 7, in
three runs per seed:

* The design review's case. After a 100-token prompt the draft drafts at 100
  to 106 and the verify rejects d1, so Lt becomes 101. The host selects
  target-only mode at the verify's launch and returns to sequential once Lt
  reaches 110. The valid length must read 107 before the verify and 101 from
  the commit until the return, and the draft must then catch up from 101 with
  the committed tokens before it drafts at Lt.
* Target-only mode selected at the launch of the third draft step of a round,
  with that step's END held back until the target-only step has committed.
  The step's retirement must change nothing, the valid length stays at the
  new Lt, and the return to sequential is checked as above.
* The depth changed from 7 to 2 at the fourth draft step of a round and from 2
  to 6 at the second step of the next one. Each round keeps the depth read at
  its first step, so the verifies carry 8, 3 and 7 tokens.

Two variants of ``tb_fn_spec`` aim at cases that the random runs rarely meet:

* ``tb_fn_spec_zero_commit`` (``+zero_commit=1``) sets MAX_TOKENS to GENERATED
  at the launch of a target decode step in each run, so the commit of that
  step has no room and m = 0. The model then expects no history write, no
  commit pulse and the run's end. The test fails if no commit of zero tokens
  is seen.
* ``tb_fn_spec_planned_read_abort`` (``+planned_read_faults=1``) runs
  sequential runs with prompts of 20 to 60 tokens and aborts a context whose
  next plan reads the history, up to six times a run: while its read is shown
  on the port and not taken, while the port serves another request, in the
  cycle its read is answered, and two to eight cycles after START. Every
  later launch is checked as in the random runs, and the test fails if no
  abort met a shown read.

``tb_fn_spec_parallel`` runs twelve runs per seed in adaptive parallel mode
with the same kind of models, a draft whose agreement with the target also
depends on its window floor, and step latencies that keep the draft well ahead
of the target, well behind it, or either by turns. Its checks are:

* Every target launch against the run model of the reference model
  (``dv/model/fn_spec.py``), ported into the testbench, and the run's ACCEPTED
  and REJECTED totals against the model's. The squash requests before the
  last commit may not exceed the model's squash count.
* At every draft launch, its floor, and every position of its window
  [max(F, P - W + 1), P) and every input token against the committed tokens
  (at or below Lt) and the draft's own chain above Lt. Positions written by a
  stopped step count as unknown.
* At every commit, COMMITTED, GENERATED, accepted, rejected and the draft's
  valid length, in the cycle after the commit lands.
* A squash request exactly in the cycle after every commit of a parallel verify
  that finds a chain step in flight at or above the new Lt drafted from a token
  that the commit contradicts (or cut by MAX_TOKENS or EOS), and no other.
  The scheduler model drops requests for a step whose END went out and answers
  the others with a squash done 3 to 20 cycles later, whose
  ``retry_allowed_i`` is random, which a pure squash must ignore.
* The history writes against the target-only stream, and the relaunch offered
  two cycles after the squash done.

Three further scenarios run with ``+scenario=``:

* ``faults``: fault aborts of both contexts at random, a draft fault in the
  commit cycle (no squash may follow), in the cycle of the squash request
  (merged, one squash done) and during the squash's drain (merged), with
  retries and parks.
* ``switch``: program loads of the draft completing at random once the draft
  has verified since the last switch, with KV capacities of 64 to 256. The
  first draft launch after a load must be the catch-up from F = max(0, Lt -
  W) for the Lt at its plan, unless it raced the load, and every later launch
  carries F.
* ``changes``: mode (mostly the two drafting modes) and depth written at
  random while a draft step runs or the draft is idle in target-only mode, so
  the value the next plan reads is known. Every verify must carry the depth
  read at the launch of the chain step that started its round at Lt.

Every test runs in ``make test``. ``tb_fn_spec_zero_commit`` fails when no
commit of zero tokens is seen, and ``tb_fn_spec_planned_read_abort`` when no
abort met a shown read. The argmax input stage and the key stage both check
the epoch, so a fault in one of them alone is masked by the other.
