Speculation controller
======================

The speculation controller (``fn_spec``) decides every step that runs on the
chip. It keeps a running argmax per context, takes the eight results at each
HANDOFF, plans the next step of each context from the committed state,
launches it to the scheduler and, when a target step retires, writes the new
tokens to the token history and commits them once the write is answered OKAY.
Target-only and sequential drafting are built. Adaptive parallel mode is not
built yet and runs as target-only (see `Not built`_).

Each context has a small planner. Whenever the context is idle, healthy and
the run is active, the planner computes the next step from registers alone,
reads its input tokens from the history if it needs them, and offers the
launch. A relaunch after a fault is therefore just the next plan, and nothing
has to be rolled back.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_spec_pkg.sv``
     - types shared by the parts below
   * - ``fn_spec.sv``
     - run control, draft round, launch port, retirement, commit
   * - ``fn_spec_plan.sv``
     - next step of both contexts, with its registered gaps
   * - ``fn_spec_ctx.sv``
     - planned and running step of one context, fault abort and park
   * - ``fn_spec_argmax.sv``
     - streaming argmax of both contexts and the HANDOFF engine
   * - ``fn_spec_commit.sv``
     - prefix match, MAX_TOKENS and EOS cut, new lengths (three stages)
   * - ``fn_spec_hist.sv``
     - token-history client, split at the ring end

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
so the stage holds one 32-bit magnitude compare, a 17-bit compare beside it
and a select. Because ties are settled by the channel index, the result does
not depend on the order in which the tiles drain. The state is two contexts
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
     - the draft's valid length register
   * - ``token_commit_o``
     - one-cycle pulse at each commit, with the new Lt already on
       ``committed_o``
   * - ``accepted_o``, ``rejected_o``
     - a and k - a of a verify, in the cycle of its commit, zero otherwise
   * - ``parked_o``
     - one-cycle pulse per context when it is parked

The run also ends, with ``run_done_o``, when MAX_TOKENS or an EOS is
committed. A parked target leaves the run active until the host writes STOP.

Steps
-----

The target plans a prompt step while the first token is not yet committed.
It reads up to eight entries from Lt and launches them at position Lt. When
the step retires, Lt moves to the end of the step, or, for the last prompt
step, lane n - 1 of the results goes to the commit path as the first token.

After that, each target step starts from c, the last committed token. In
target-only mode the step is [c] at Lt and b = T1. In sequential mode the
target waits until the draft has produced k tokens for the current Lt and then
verifies [c, d1 .. dk]. If the draft is parked, aborting or has no valid bank,
the target runs target-only steps, so tokens keep coming.

The draft runs only in sequential mode. With V its valid length register and
the limit equal to PROMPT_LEN before the first token and Lt after it, it plans
as follows:

#. If V is below the limit, a catch-up step of up to eight tokens read from
   entry V, at position V.
#. Otherwise, once the first token is committed and the target is idle, the
   one-token steps [c], [d1], ... at positions Lt, Lt + 1, ... until k tokens
   are drafted. The depth k is read from RUN_CFG at the first of them.

A retired catch-up step raises V to the end of its inputs. A retired one-token
step raises V to its position plus one and stores lane 0 of its results as
the next draft token.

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

The same commit clamps V to the new Lt and ends the draft round. In
sequential mode this is exactly the rejection rule, because the draft never
runs past its own last token. After an all-accept, V is Lt + k against the new
Lt + k + 1, so the draft catches up on dk before it drafts again.

A one-token draft step that is planned or running when a commit lands was
drafted from an old c and is marked stale. Its retirement then changes
nothing. Catch-up steps read committed entries only and are never stale.

History client
~~~~~~~~~~~~~~

The commit write goes first, then the target's reads, then the draft's. One
request is outstanding at a time. The entry index is masked to the ring, and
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
to clear the abort and one to register the plan.

Launch port
-----------

Both planners offer into one port. The target has priority when neither is
waiting, and a launch that is waiting holds the port and its payload until it
is accepted or its context is aborted.

Timing
------

The argmax update is the tightest loop, with one compare per stage as above.
Planning needs a 33-bit subtraction (the gap to the prompt end or to the
draft's limit) followed by a compare against eight, which together with the
plan select takes more than a cycle. The planner therefore registers the gaps
to the prompt end, to Lt and to PROMPT_LEN, the step ends at the start plus
eight and the position of the next draft step, together with the lengths they
were formed from (PROMPT_LEN, Lt, V and the draft count). A plan that needs
them waits while any of those lengths differs from its registered copy, so a
context plans one cycle later after every commit, prompt step, draft
retirement and START. A decode step of the target needs none of them and is
planned at once.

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
fault abort, which arrive late.

Not built
---------

* Adaptive parallel mode. A launch in that mode behaves as target-only and
  the draft stays idle. ``squash_req_o`` and ``squash_event_o`` are tied low.
  When it is built, squash requests must travel in order with launches and be
  answered by END or squash done as the squash model requires.
* The window floor F. Every launch carries F = 0. Setting F = Lt - W and V = F
  at a switch of draft program needs the bank switch ahead of the launch and
  the draft's KV capacity, which are not ports of the controller.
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

The model also keeps the input token that every draft position was last
written with. At each draft launch, every position below the step's own must
hold the committed token (at or below Lt) or the current round's draft (above
it), and the step must not start past the draft's valid length.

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

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Seeds
     - Result
   * - ``tb_fn_spec_argmax``
     - 1, 2, 3
     - pass, also from a random start state and in Verilator
   * - ``tb_fn_spec``
     - 1, 2, 3
     - pass, also from a random start state and in Verilator, fastest
       relaunch two cycles
   * - ``tb_fn_spec_big_vocab``
     - 1
     - pass
   * - ``tb_fn_spec_mode_change``
     - 1, 2, 3
     - pass

Faults planted in scratch copies of the RTL were found, with one exception.
Removing the epoch check of the argmax input stage passes, because the key
stage checks the epoch again. Removing the stale marking of a draft step, or
the clamp of the valid length at a commit, fails ``tb_fn_spec_mode_change``.
