Verification
============

The block is checked against one transaction-level reference model in Python
and against testbenches that drive real ports, at the unit level and at the
top level. Both are written from :doc:`interface` and :doc:`numerics` alone.
Where the RTL and the specification disagree, the specification decides which
one is fixed. Proofs cover the small blocks and the squash rules, coverage and
mutants measure the tests themselves, and equivalence checks and gate-level
runs tie the netlists to the RTL.

===================================================  =======================================  =====
Check                                                Make target                              CI
===================================================  =======================================  =====
Lint of every build (Verilator ``-Wall`` and slang)  ``make lint``                            yes
Reference model tests                                ``make model-test``                      yes
Simulation of ``dv/tests.list``                      ``make test``, ``make test-one T=NAME``  yes
Logic checks for latches, loops and drivers          ``make elab``                            yes
Proofs of ``formal/sby``                             ``make formal``                          yes
Mutants of the units in ``dv/mutants_units.list``    ``make mutants-ci``                      yes
Coverage of ``dv/coverage_ci.list``                  ``make coverage-ci``                     yes
Runs too long for CI (``dv/tests_long.list``)        ``make test-long``                       no
Coverage of the whole test list                      ``make coverage``                        no
Equivalence of the netlists with the RTL             ``make eq``                              no
Gate-level simulation                                ``make gatesim``, ``make gatesim-top``   no
Murphi models of the squash protocol                 ``make model``                           no
===================================================  =======================================  =====

``make ci`` runs the CI steps in this order and carries on after a step has
failed, so one run reports every failure.

Reference model
---------------

The model lives in ``dv/model`` and uses NumPy and ml-dtypes. It executes a
step program in program order, which gives the defined result of every
well-formed program, and it is bit-exact for the integer, tensor, vector and
rotation paths.

==================  ======================================================================
File                Contents
==================  ======================================================================
``fn_fp.py``        FP32 add, multiply and compare with the flush and NaN rules, the
                    conversions, and the table functions
``fn_isa.py``       instruction encoding from the ``fn_pkg`` operand structs, program
                    images and a counter balance check
``fn_machine.py``   the memories, TB, base registers, loops, size operands, windows and
                    every queued operation, with every decode rule
``fn_regs.py``      the register map, reset values and CTX_STATUS fields, and the reset
                    list that ``tb_fn_npu_reset_state`` reads
``fn_vector.py``    every vector function with its reductions
``fn_spec.py``      the run-level speculation controller in all three modes, with commits
                    cut by MAX_TOKENS and EOS and the draft's valid length
``fn_decoder.py``   the test decoders, their memory images and step programs, a float64
                    decoder used as an independent check, and the race of stochastic mode
``gen_*case.py``    write a decoding, rate or rotation case into a test's build folder
==================  ======================================================================

The test target has hidden size 512, 4 layers, 8 heads of 64, FFN 1,792 and a
vocabulary of 1,024. Its INT4 weights are built from 256-entry codebooks of
four weights, so the VQ draft can be an exact copy of the target, or a copy
with a fraction of its codebook entries redrawn. A second random decoder of
the same shape gives the low-acceptance draft. The down projection reads a
rotated input (m = 28 from a Paley Hadamard matrix, k = 6) and its weights are
stored rotated, so the decoder computes the same function. KV scales are
static and calibrated on a float64 run. The step program has 420
instructions. ``gen_case.py --no-rotate`` builds the target without rotation.

Model checks
~~~~~~~~~~~~

``make model-test`` runs ``pytest`` on ``dv/model/tests``. Besides the FP rules
on known IEEE cases, it runs the following.

``test_table_functions.py`` checks exp, rcp and rsqrt against the C model of the
vector testbench (``dv/vec/model.c``), which implements the same fixed-point
steps with its own table generation and rounding, bit for bit, and against the
accuracy table of the vector numerics in float64. The inputs are every
exponent field with 64 mantissas, the specials, every mantissa at the exponents
where rcp and rsqrt repeat, every pattern near the overflow and flush
thresholds, and 16 blocks of 2^18 random inputs. rcp depends only on the
mantissa and rsqrt on the mantissa and the exponent's parity, so the sweeps
give their worst error over every normal result, and the worst exp input over
every FP32 pattern below 89 in magnitude is among the specials.

.. table:: Table functions against float64 (``make model-test``)

   ========  =================  =======================  ===========
   Function  Worst error (ulp)  At                       Bound (ulp)
   ========  =================  =======================  ===========
   exp       0.6300             8.994505 (0x410FE97E)    0.630
   rcp       0.5655             1.0235788 (0x3F8304A1)   0.566
   rsqrt     0.5765             1.0470476 (0x3F8605A8)   0.577
   ========  =================  =======================  ===========

``test_rotation.py`` checks the rotation. A scalar reading of the rotation
numerics in Python integers must give the model's FP32 rows bit for bit, and
against a float64 rotation the model must stay 70 dB above the error. The
cases cover every block shape with m in {1, 2, 12, 20, 28, 32} and k from 1 to
6 that fits n = 64, 512, 1,792, 4,096, 14,336 and 16,384, overlaps of 0, 2,
62, 64, 66 and n, and eight kinds of token (normal, heavy-tailed, zero,
subnormal, maximum, maximum mixed with subnormals, a single value, half zero).
A zero token must come out as +0 with scale 0. Decode must fault a ROTATE
whose length differs from ROT_N, whose n is not a multiple of 64 or whose
passes do not cover n, with cause 3.

``test_regs_header.py`` runs ``sw/gen_regs_header.py --check`` and compares the
header and ``fn_regs.py`` with the register tables of :doc:`interface`, which
it reads from the text. ``test_model.py`` places each operand of every VECTOR
function so that its rows end at TB_WIN_LIMIT, which must run, and one word
further, which must fault with cause 4.

Testbench
---------

The top-level testbenches (``tb_fn_npu``, ``tb_fn_npu_abort``,
``tb_fn_npu_gates``, ``tb_fn_npu_perf``, ``tb_fn_npu_rot`` and
``tb_fn_npu_spec``) include one harness, ``dv/top/npu_tb_harness.svh``. It
holds the clock and reset, ``fn_npu`` with the memory models and the port
monitor, the host, the watchdog, the set-up before the first test step
(``start_host``) and the verdict (``end_test``). The including testbench
imports ``fn_axi_pkg`` and ``fn_host_pkg`` and defines ``TbName`` (its module
name), ``DefaultWatchdog`` (cycles) and ``run_label()`` ahead of the include,
and one without the port monitor defines ``FN_NPU_TB_NO_MONITOR``. Their file
lists start with ``dv/top/npu_tb_harness.f``, which also puts ``dv/top`` on the
include path. A run picks its test with ``+test=NAME`` or ``+scenario=NAME``
and ends with a ``PASS`` or ``FAIL`` line.

The register map of :doc:`interface` is written once, in
``dv/top/npu_tb_regs.svh``, which every top-level testbench includes. It holds
the register offsets, the fixed and reset values, the IRQ bits, context
states, fault causes and modes, and the wait and signal mask bits of the
queues. The testbenches that run generated cases also
include ``npu_tb_case.svh``, which calls a case generator, loads its images and
applies its ``host.txt``. The two that assemble their own programs
(``tb_fn_npu_abort`` and ``tb_fn_npu_spec``) include ``npu_tb_program.svh``
for the instruction word and the program image in LPDDR.

==============================  ===============================================================
Component                       Role
==============================  ===============================================================
``fn_lpddr_model``              two read ports and one write port, latency of 154 cycles spread
                                by 40, write responses after 60, refresh windows, 10% random
                                backpressure, errors by address range or probability,
                                reordered and interleaved responses, held bursts
``fn_nms_model``                the same for the 512-bit NMS, latency 32 to 256 cycles
``fn_host_pkg``                 register accesses with response checks and backpressure,
                                interrupt service and the drain reads (`Invariant monitors`_)
``fn_sched_drain_events.sv``    bound into ``fn_sched``, posts each END and squash done
``fn_regs_dpi.c``               offsets from the software header, to check the header
==============================  ===============================================================

The memory models check every burst: INCR, AxSIZE of the bus width, at most
16 beats, aligned, within 4 KB, AxCACHE 4'b0011, AxPROT 0, no ID reused while
outstanding, at most 16 bursts outstanding, WLAST on the last beat only, a
stable payload while valid waits, and every valid and ready low in reset.

Invariant monitors
~~~~~~~~~~~~~~~~~~

``dv/top/fn_npu_monitor.sv`` watches the ports of ``fn_npu`` in every
top-level testbench, and nothing inside the block. A decoding case tells it
the expected token stream and, for each model, the addresses of its tables
and KV rings. A step begins when its context first reads its model's gamma
table, its positions are the rows of its rope GATHER, and every append beat
gives the ring slots it writes the position and step that wrote them. For
example, a verify of [c, d1, d2] at Lt = 40 that commits 42 (d1 accepted, d2
rejected) rejects the target's entry at 42, and a draft step at 42 whose token
is d2 rejects the draft's entries from 42 on, until a step that starts at or
below them writes them again.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Monitor
   * - The speculative token stream equals target-only decoding.
     - Every token-history write is compared with the target-only stream.
       Prompt entries are never written, and no history write starts while a
       target data write has no response.
   * - No rejected KV entry is read.
     - Every window position that a ring read holds must lie in
       [max(F, P - W + 1), P + n). Below P it must not have been rejected
       before the step began, and from P on it must be the step's own
       append, with its write answered. A K beat must hold a window position
       or lie within the window's tile rows. A V row must be a window
       position. A step that runs another draft model's tables must start at
       F = max(0, Lt - W). Tree steps follow their launch's region
       (see `Tree runs`_).
   * - A squash never lets a write of discarded work land after the restart.
     - Every data write of a step has its response before the same context's
       next step asks for data.
   * - Every well-formed program returns all counters to zero.
     - The host reads CTX_STATUS after every END and squash done and fails
       unless bits 18 to 22 are set, except when the next step has already
       written a queue (see "Drain status" in :doc:`interface`). The
       scheduler asserts the same, and the monitor fails on a FAULT_INFO read
       with cause 7 or 8.

Tests
-----

``dv/tests.list`` has one test a line: its name, its file list, the top
module, the seeds, any C sources and the plusargs. ``random-init=MODULE``
starts every flop of that module from a value drawn from the seed, as silicon
does. ``make test`` runs every line with its fixed seeds, ``make test-one
T=NAME`` one of them, and ``make test-long`` the lines of
``dv/tests_long.list``. A test that fails, or a cover point that no test
reaches yet, is listed with its reason in ``dv/known_issues.list``, and the
reports count it as known.

The unit testbenches are described under "Verification" (or "Testbench") on
each unit's page.

=================  ========================================================================
Testbench          Checks
=================  ========================================================================
``tb_fn_fp32``     the FP32 adder, multiplier and compare unit against a C reference, and
                   in ``tb_fn_fp_cvt`` the format conversions
``tb_fn_fifo``     the FIFO and skid buffer against queue models, and in ``tb_fn_arb_rr``
                   the arbiter and the reset synchronizer
``tb_fn_ram``      the RAM wrappers in flops and in tiled macros
``tb_fn_regs``     access rules, arming classes, program-set activation, the counters and
                   the restart meter (``_tree``: every TREE_SHAPE refusal and read-back
                   against a model of the rules)
``tb_fn_sched``    random programs against a reference interpreter, squashes and aborts
                   in every cycle after a launch, the program banks, fault causes 1 to 8,
                   the TB window of every VECTOR function (``_squash_fault``: a fault
                   that meets a squash)
``tb_fn_dma``      moves, history, KV windows and appends, aborts, errors, reset and the
                   weight stream with the scratchpad and the LPDDR model (``_s1``: a full
                   ring, ``_abort_queued``: words queued for the scratchpad at an abort)
``tb_fn_spad``     the lane protocol, write-to-read order and bank arbitration (below), and
                   in ``tb_fn_spad_xbar`` every lane against every bank it reaches, at the
                   ports only, with the grants rebuilt from the answers and reports
``tb_fn_tensor``   every weight source, format, group and scale mode against a C model,
                   aborts and a reset in mid-work (``_long``: K = 14,336, ``_limits``:
                   V rows, held scale reads and held WB streams)
``tb_fn_vec``      directed table function sweeps, then 160 random commands a seed
                   against a C model
``tb_fn_rot``      ROTATE bit for bit and 70 dB against float64 (``_abort``, ``_long``
                   for n of 14,336 and 16,384, ``_held_writes``)
``tb_fn_vqdec``    model-decoded draft matrices, copies, errors, aborts and one read of
                   every codebook and index beat (``_rate``, ``_sweep``)
``tb_fn_spec``     target-only and sequential runs against models of the scheduler, drain
                   and history client (``_big_vocab``, ``_mode_change``, ``_zero_commit``,
                   ``_planned_read_abort``, ``_planned_read_park``: a context parked while
                   its planned read waits behind another access, which then reads nothing)
``tb_fn_spec_*``   ``_parallel``: adaptive parallel runs against the run model, squash
                   requests, faults, switches and changes (``_window_park``: a draft parked
                   after its window's third failed read or with a window read waiting for
                   the port, which reads and faults nothing more until START, and
                   ``_window_park_race``: a window read failing in the cycle of the park),
                   ``_argmax``: argmax and HANDOFF,
                   ``_tree``: tree runs against a model of the tree rules with mode
                   changes, parks, switches, faults and a level-0 read withdrawn by a
                   commit (``_withdraw``), where every run that MAX_TOKENS or an EOS of
                   its stream can end must end by itself within a deadline sized from
                   its tokens, with the token count they allow
``tb_fn_fault``    random events from every source against a cycle model of the unit
=================  ========================================================================

Most have a ``_random_init`` run, which starts the unit from a random state.
``tb_fn_spad`` offers random requests on all 21 lanes into a small window of
each region, so the banks are contended. Its model keeps, per word, the value
of the last write whose ``wr_done_o`` pulse has come and every write taken and
not yet reported. A read taken in cycle a may return the value committed at a,
a value committed since, or a write to that word still open when the answer
comes, and anything else fails, so a read taken in or after the pulse of a
write sees it or a later write. Writes open at a reset stay allowed until
their word is written again. ``dv/spad/fn_spad_arb_check.sv`` computes each
bank's winner from the stage heads and compares it with the grant.

The top-level tests of ``make test`` are described by testbench below.
``tb_fn_npu`` runs the register, reset and decoding tests (`Decoding
checks`_ to `Reset from a random state`_), ``tb_fn_npu_perf`` the rate runs
(`MAC busy`_, `Decompression rate`_), ``tb_fn_npu_rot`` the rotation runs,
``tb_fn_npu_abort`` the squash and abort cases and ``tb_fn_npu_spec`` the
speculative runs. ``tb_fn_npu_regs`` checks the header offsets, reset values,
every global RW register, SLVERR for unmapped, read-only, partial-strobe and
out-of-range writes, a read and a write in one cycle, and arming while idle.
``tb_fn_npu_reset`` applies four resets in mid-traffic and checks every output
low in reset and a read taken on the third edge after release.
``tb_fn_npu_decode`` and ``tb_fn_npu_decode_kv64`` decode target-only, the
second with a 64-token prompt at KV_CAP_LOG2 6 whose last step wraps the
ring, and ``tb_fn_npu_decode_seq_vq`` and ``tb_fn_npu_decode_seq_random``
decode in sequential mode at depth 3. ``tb_fn_npu_decode_seq_draft_seed``
decodes a three-token prompt in sequential mode at depth 2 with KV_SEED_LEN 0
for the target and 10 for the draft (``gen_case.py --draft-kv-seed``), which
the draft must take as 2. It checks both KV_LEN values right after START, the
draft's first step (one token at position 2) and STEPS against the run model.

``make test-long`` runs ``tb_fn_npu_decode_long`` (40 tokens),
``tb_fn_npu_decode_long_kv64`` (40 tokens after a 30-token prompt at
KV_CAP_LOG2 6, so the windows slide and the ring wraps), the limit sizes
(`Limit sizes`_) and ``tb_fn_npu_random_changes_more`` (seeds 4 to 13). The
top-level cases are generated at the start of each run from fixed seeds, with
the options of ``+case_args`` (commas standing for spaces), into the test's
build folder.

Decoding checks
~~~~~~~~~~~~~~~

Besides the token stream, a decoding run is compared with the model inside the
block. The testbench follows the TB through every write that the scratchpad
accepts, and at the END of each target step it compares every tensor of the
step (``x``, ``qkv``, ``k8``, ``v8``, ``scores``, ``p8``, ``attn``, ``aq``,
``o``, ``gu``, ``h``, ``hq``, ``d``, ``xq``, and ``h16`` and ``work`` when
rotated) in the token lanes below n with the model's TB, scale words
included. Score and probability rows are compared over the window only. At
done every ring slot of the last C committed positions is compared byte for
byte, and COMMITTED, GENERATED and STATUS are read. Every token commit must
follow an END of the target and the OKAY of its history write. ACCEPTED,
REJECTED, SQUASHES and STEPS are compared with the run model in target-only
and sequential runs, and printed in adaptive parallel runs, where they depend
on timing. The decoding tests start ``fn_npu`` from a random state, because
unused token lanes read TB words that were never written (see `Gate-level
simulation`_).

Draft read errors
~~~~~~~~~~~~~~~~~

``+test=nms_error`` runs a decoding case with the VQ copy and puts SLVERR or
DECERR (``+error_resp``) on the first draft NMS burst after 300 accepted while
a target step is in flight, before the first commit (``+error_phase=prompt``)
or after it (``verify``, in adaptive parallel mode). ``+retry_budget`` sets
RETRY_BUDGET of context 1. The checks are the token stream, the draft's
FAULT_INFO, FAULT_ADDR and epoch against the failing burst, the target's
unchanged, IRQ bit 2 and never 1 or 3, and either the draft's reads after its
relaunch or, when parked, STATUS, CTX_STATUS, IRQ bit 4, no draft read
afterwards and one token in every later commit.

VECTOR rows and the TB window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``+test=vector_window`` runs sequential decoding whose draft program has a
VECTOR SCALE of the 512 hidden rows with ``dest`` eight words below the
draft's TB_WIN_LIMIT (``gen_case.py --bad-vector``). With RETRY_BUDGET 1 the
draft must fault at decode with cause 4, in epoch 0 and again in epoch 1, and
be parked, while the target decodes as in target-only decoding.
``tb_fn_npu_window_unused_operand`` checks the other side of the rule: a COPY
whose unused ``src_b`` lies below TB_WIN_BASE must run.

Reset from a random state
~~~~~~~~~~~~~~~~~~~~~~~~~

``+test=reset_state`` starts every flop of ``fn_npu`` at random and checks
every valid, ready and interrupt output while reset is held. After the release
the host waits 64 cycles and reads the 230 registers of the reset list of
``fn_regs.py``, which must all read their reset values, while no valid and no
interrupt may rise. The run then decodes two tokens with the checks of
``tb_fn_npu_decode``.

``tb_fn_npu_reset_short_random_init`` runs ``+test=reset`` with a first reset
of four cycles (``+reset_cycles=4``) from a random start state. Its seeds
include start states in which the register port's last access address, which
has no reset, holds a value outside the counters' address map until the first
register access. Every assertion is on, so a check that judges that address
in a cycle without an access fails the run.

MAC busy
~~~~~~~~

``tb_fn_npu_perf`` runs the verify layer of the MAC busy requirement through
the top level. ``gen_layer_case.py`` draws INT8 activations for eight tokens
and a 1,024 x 4,096 INT4 matrix with FP16 group-128 scales, and the program
loads the activations, streams the 67,584-word weight stream, runs one MATMUL
and stores the 1,024 FP32 rows, as one prompt step. The memory runs at its
default latency of 154 cycles with 10% backpressure and no refresh. The rows
must equal the model and MAC_BUSY must be 32,768. ``MEASURE
mac_busy_verify_layer`` divides MAC_BUSY by the cycles from the first weight
burst to the first output-store burst, and the test fails below 0.85.
``mac_busy_run`` divides it by CYCLES.

Rotation runs
~~~~~~~~~~~~~

``tb_fn_npu_rot`` runs the cases of ``gen_rotate_case.py`` through the ports.
Each program stores its ROTATE output and work rows, and the j-th write of
each word is compared with the model's j-th step of its context. The work rows
of every token must also be 70 dB above the error of a float64 rotation
(``MEASURE rotation_db_worst``). ``tb_fn_npu_rotate_overlap`` runs n = 1,792
with an upper pass of 11 blocks of 2^3 x 12 and a lower pass of 2 blocks of
2^5 x 20, whose overlap cuts a block of each, and ``_overlap_m5`` a random
order-5 matrix. ``_full`` runs n = 16,384 written as ROT_N = 0. ``_busy`` runs
m = 2 while a LOAD2D writes the same TB banks, and the unit's writes must be
held back at least once. ``_arm`` arms new settings while the draft is held
and between two ROTATEs of one target step, and ``_fault`` runs six ROTATEs
that decode must refuse with cause 3.

Vector unit table functions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vector unit has no command that runs exp, rcp or rsqrt alone, so
``tb_fn_vec`` reaches them through the functions that use them, before its
random commands, each checked bit for bit against the C model:

=====================  ===============================  ====================================
Commands               Reaches                          Stimulus
=====================  ===============================  ====================================
24 SWIGLU, 64 rows     exp of -g, rcp of 1 + exp(-g)    specials, every pattern within 64
                       up to +inf                       ulp of ±89, 88.72 and -87.34, random
8 SOFTMAX, 112 rows    exp from -0 to -inf              the same made negative, 0 as maximum
64 QUANTIZE, 4 rows    rcp of the FP16 scale            maxima giving every kind of scale
320 RMSNORM, 2 rows    rsqrt of x0^2 / 2 + epsilon      15 special epsilons, every exponent
=====================  ===============================  ====================================

The C model counts the kinds of input each function saw and fails the test
when a kind that the unit can deliver never came. Inputs the unit never
delivers (a negative or subnormal rcp input, say) are checked in the model
test alone.

Decompression rate
~~~~~~~~~~~~~~~~~~

With ``--draft``, ``gen_layer_case.py`` draws a 1,024 x 1,024 draft matrix
with G = 32 and a span of 2^7 (or 2^10). Context 1 runs a prompt step of eight
tokens and a draft step of one in sequential mode, so one run measures both.
The rate is the 1,048,576 weights over the cycles from the first NMS burst to
the first burst of the output store, and the test fails below 115.2 (90% of
128). Every codebook and index word must be read exactly once per step, and
at done WEIGHTS must be 2,097,152 and CB_READS one per block and step.

Squash and abort
~~~~~~~~~~~~~~~~

``tb_fn_npu_abort`` runs the squash, abort, fault and ordering cases through
real runs. Each context gets a short program (LOAD2D, VECTOR COPY, HANDOFF,
STORE2D and END, with an extra store and a load that waits on it for the
ordering cases). These programs cannot make a draft that differs from the
target, so the cases of the squash models are driven with CTX_ABORT here, and
the controller's squashes are checked in ``tb_fn_spec_parallel`` and
``tb_fn_npu_spec``. Each context and each set of base registers has its own
areas, so the monitors tell an aborted step's traffic from the restarted
step's by address. They check each store beat against its sources, that a
read never overlaps an unanswered write, that no older write is unanswered
when a context reads a newer generation, and that each history entry is
written once and never while a target store is unanswered.

=========================================  ==================================================
Test                                       Case
=========================================  ==================================================
``tb_fn_npu_abort_host_draft``             CTX_ABORT of the draft, cause 13, the target
                                           unchanged, LAST_RESTART at most 100
``tb_fn_npu_abort_host_target``            the same with the target aborted
``tb_fn_npu_axi_slverr_draft``             SLVERR faults the draft, which relaunches
``tb_fn_npu_axi_decerr_target``            DECERR faults the target, which relaunches
``tb_fn_npu_retry_park``                   an error with RETRY_BUDGET 0 parks the draft
``tb_fn_npu_sq01_epoch_alias``             a read held over 255 aborts until the epoch wraps
``tb_fn_npu_sq02_write_drain``             a store's B held 200 cycles after the abort
``tb_fn_npu_sq03_stale_error``             an old-epoch SLVERR records nothing and counts
                                           once in SQUASH_FAULTS
``tb_fn_npu_sq03_merge``                   an SLVERR 0 to 7 cycles after an abort
``tb_fn_npu_sq04_prog_load``               a program load across an abort, and ``_error``
``tb_fn_npu_sq05_store_load``              a load waiting on a store reads the new data
``tb_fn_npu_sq05_store_slverr``            a store error reruns the step before it commits
``tb_fn_npu_sq06_abort_after_launch``      a second abort 0 to 23 cycles after the relaunch
``tb_fn_npu_sq07_old_completions``         old load data released during the restart
``tb_fn_npu_sq08_store_outstanding``       a held store that signals a later load
``tb_fn_npu_sq09_issue_sweep``             aborts across the CMP and ST issue
``tb_fn_npu_sq10_abort_at_end``            aborts across the last store's B
``tb_fn_npu_wdog_wait_counter``            cause 9 at WDOG_LIMIT 400, and ``_no_complete``
``tb_fn_npu_abort_reg_access``             register accesses through twelve aborts
``tb_fn_npu_drain_after_abort``            every counter zero at the drain read
``tb_fn_npu_fault_at_abort``               a decode fault swept across the start of an abort
``tb_fn_npu_history_read_decerr_park``     every history read DECERR at WDOG_LIMIT 100: cause
                                           11 at the third error, then parked with the run
                                           active, and ``_retry`` with RETRY_BUDGET 2
``tb_fn_npu_history_read_recover``         two history errors and an OKAY fault nothing, then
                                           three fault once and the relaunch finishes the run
``tb_fn_npu_abort_budget0_target``         CTX_ABORT in a 300-instruction step relaunches at
                                           RETRY_BUDGET 0, and ``_draft`` and ``_idle``
``tb_fn_npu_abort_first_launch``           CTX_ABORT 6 to 16 cycles after START while the
                                           first launch waits, memory latency 1
``tb_fn_npu_history_write_slverr``         the second history write SLVERR gives cause 12 and
                                           reruns its step
``tb_fn_npu_history_window_slverr_park``   adaptive parallel, history SLVERR from entry 8 on
                                           and a draft program armed at GENERATED 60: the
                                           window's errors park the draft, which then reads
                                           and faults nothing for 3,000 cycles with IRQ bit 2
                                           and irq_o clear, until the next START
``tb_fn_npu_history_window_park_other``    a data SLVERR parks the draft while its program
                                           load is held, and no history read follows the park
                                           over 24 more tokens
=========================================  ==================================================

Speculative runs
~~~~~~~~~~~~~~~~

``tb_fn_npu_spec`` runs decoding cases of ``gen_case.py`` in adaptive parallel
mode, one scenario per ``+scenario=NAME``. The expected token stream is always
target-only decoding, because the steps of adaptive parallel mode depend on
timing and the stream does not. Four case options serve these runs:
``--draft-expect`` gives each draft model's greedy tokens and ring bytes over
the target-only stream, so every append of a history-fed draft step is checked
(``MEASURE draft_kv``), ``--kv-seed=S`` fills the rings up to position S and
sets KV_SEED_LEN, ``--second-draft`` adds a draft of the other kind with the
register writes that switch to it, and ``regions.txt`` lists the areas that
the scenarios hold or fail.

Both contexts have RETRY_BUDGET 255, and a fault fails the run unless the
scenario injected an SLVERR, which must give cause 10. After every squash
LAST_RESTART must be at most 100 and equal the testbench's own count, which
starts at the draft's abort, starts again at each data write response of the
draft up to squash done, and ends at the first issue of the restarted step.

==================================  ===========================================================
Test                                Scenario
==================================  ===========================================================
``tb_fn_npu_parallel_vq``           the VQ copy at depth 3, every draft accepted
``tb_fn_npu_parallel_random``       the random draft at depth 2, rejections and squashes
``tb_fn_npu_parallel_wrap_kv64``    all-accept runs that wrap a 64-slot ring from position 57
``tb_fn_npu_reject0_inflight``      a rejection at position 0 with draft reads and writes
                                    outstanding (below)
``tb_fn_npu_squash_fault``          the same, with SLVERR on the draft reads held at each
                                    squash request (below)
``tb_fn_npu_restart_target``        the draft's appends of head 0 held until it squashes
``tb_fn_npu_axi_error_*``           SLVERR on one context while the other verifies or drafts
``tb_fn_npu_random_changes``        mode, depth and draft model changed at random from START
                                    on, with SLVERR on both contexts
``tb_fn_npu_switch_first_launch``   a draft switch armed around the draft's first launch,
                                    which must run the old program
``tb_fn_npu_reg_write_layer``       LSIZE0, KV_BASE and ROT_N armed during a step and taken at
                                    the next layer marker or step start
``tb_fn_npu_depth_zero``            RUN_CFG writes of depth 0 during the run get SLVERR
``tb_fn_npu_switch_verify``         the other draft model armed during verifies, with the
                                    running model's value appends held, so a squash meets the
                                    pending switch and restarts as its catch-up (below)
``tb_fn_npu_load_restart``          a draft program load completing 0, half and one LPDDR
                                    read latency before a rejection squash (below)
==================================  ===========================================================

``tb_fn_npu_reject0_inflight`` (seeds 1 to 3) holds, at each verify, the
responses of the draft's last value append and the NMS data of its later
matrices, so the squash request finds an NMS burst and an LPDDR write of the
draft outstanding. The verify must keep no draft token, the restarted step
must start at its position + 1 with the model's appends, no write of the
squashed step may follow its first issue, and the step must ask for data
within 100 cycles of the last write response.

``tb_fn_npu_squash_fault`` (seeds 1 to 3) runs the same holds, and in the
cycle of each squash request of the draft turns every held NMS burst of the
draft that has sent no beat into an SLVERR. These errors come back after the
squash with the old epoch, so the run must end with no fault recorded,
SQUASH_FAULTS of the draft must equal the number of bursts turned, that of the
target must read 0, and both must read 0 after PERF_CTRL bit 0.

``tb_fn_npu_switch_verify`` (seeds 1 to 3, depth 3, hidden 64, one layer)
arms the other draft model in every verify until a squash has met a pending
switch, and holds the write responses of the running model's first value ring
from each arm until the squash, or 5,000 cycles past the verify's commit. At
least one squash must meet the pending switch, so its restart is the switch's
catch-up from the window floor, fed from the history window read ahead, and
LAST_RESTART of every squash must be at most 100. Each seed sees two such
squashes, restarted 14 to 16 cycles after the released write response.

``tb_fn_npu_load_restart`` (seeds 1 to 3, depth 2, hidden 64, one layer)
places the completion of a draft program load just before a rejection squash.
The random draft runs, and at a verify the testbench holds the running
model's first value ring (so its step is still running at the commit), the
read data of the VQ copy's program and the write response of the verify's
history write, and then arms the VQ copy, which starts the load. Once the
history write is out, the program is let go, and the history write is let go
so that the squash request follows the load's completion by 0, 77 and 154
cycles (0, half and one mean read latency) in three placements, each within
8 cycles. The draft's held appends are let go up to 40 cycles after the squash
request, and the random draft is armed again before the next placement. The
memory timing is fixed during a placement. In each placement the switch must
be pending at the squash request, the restarted step must run the VQ copy,
LAST_RESTART must equal the testbench's own count, and both must be at most
100. The token stream, the counts and the appends of the history-fed draft
steps are checked as in every run of the table.

Each seed places all three loads in its first three attempts, the load
completing 5, 77 and 154 cycles before the squash request and 37 to 185
cycles before the last write response. Every restart is 14 cycles by
LAST_RESTART and by the testbench's count, and the restarted step asks for
its first data 20 cycles after the last write response. A copy of the
controller that starts the window's reads only at the load's completion, and
ends the window at Lt instead of Lt + 1, fails the test: it restarts 308 to
312 cycles after the last write response with the load 5 cycles before the
squash, 136 to 170 cycles with the load 77 cycles before, and 14 cycles with
the load 154 cycles before (seeds 1 to 3).

Stochastic sampling
~~~~~~~~~~~~~~~~~~~

The model's ``fn_sampling.py`` follows "Sampling" of :doc:`numerics` bit for
bit: Threefry-2x32-20, the counter of entry q and channel v, the integer noise
with its own copy of table NOISE built from the formulas, the rounding to FP32,
and the race with the FP32 multiply and add of ``fn_fp.py``. On top of that it
gives target-only sampling over a logit matrix (``sample_stream``), the results
of a step's lanes (``sample_step``) and the exact acceptance of two races that
share their noise, which for target and draft distributions p and q is the sum
over v of 1 / (sum over u of max(p(u) / p(v), q(u) / q(v))).

``test_sampling.py`` checks the generator against the three known answers of
Random123 and the worked example of the counter layout, the table against the
check values and against the generated RTL package row by row, and the four
noise examples of the numerics. The race rules are checked on small cases (ties
to the lower channel, both zeros equal, NaN keys skipped, subnormal products
flushed, infinite logits), and so is the mapping of lane j of a step at P to
entry P + j + 1. The model's own race must pass a chi-square test at 0.001
against softmax(x / T) at 1/T = 0.5, 1 and 2 with 200,000 draws each, and two
races of different logits on shared noise must agree as often as the formula
says, within four standard deviations. The formula itself is held to a
float64 Monte Carlo of the coupling (400,000 draws, four standard deviations)
on four small vocabularies, one of them with zero probabilities, and to the
closed forms of equal, disjoint and two-token distributions. The chi-square
critical values come from bisection of the regularized upper incomplete gamma
function and agree with printed tables to three decimals.

The noise is checked over all 2^32 words. The C file ``dv/model/noise_scan.c``
is a second implementation of the noise with its own table in double. The test
compiles it and requires it to give the model's integer and FP32 noise bit for
bit on 2,097,152 random words and on every edge word (both ends of each half,
every power of two and its neighbours, and the ends of every segment of the
first table evaluation at every exponent). The C code then scans every word in
as many threads as the machine offers, against -ln(-ln u) in float64. The
worst FP32 error is 9.442 x 10^-7 at 0xFFFFFF87 and the worst error of the
integer noise 3.339 x 10^-8 at 0xAF0038C0, both where the numerics place them
and within its 2^-20 and 3.34 x 10^-8, and every result is a normal number or
+0. The test fails above 2^-20 and 3.35 x 10^-8. The scan costs about 125
instructions a word, a fifth of them in the vectorized logarithms, and it is
most of the time of ``test_sampling.py``.

The margin of the table's scaled values from a rounding tie is checked against
the 2.9 x 10^-5 that the numerics state (C2 of row 196 comes closest).

``dv/spec/tb_fn_spec_stoch.sv`` drives the speculation controller alone in
stochastic mode, with its own models of the scheduler (beats, HANDOFF and END
of each launched step) and of the history ring. ``dv/model/gen_stoch_case.py``
writes the runs of each seed and, for the checked runs, the model's sample of
each context for every input token at every position of the run, so the
testbench predicts every token without running the model. A lane's logits are
a hash of its context, position and input token and of the channel, computed
the same way in the testbench and in the model. Most are normal, and the hash
also gives shared values that tie, -inf, +inf, NaNs, subnormals and zeros.
In the checked runs every launch is checked: prompt and catch-up steps carry
the history, a draft step above Lt carries the draft's own sample of the entry
below, and a verify carries c and the draft's chain of samples from it. Every
history write must hold the target-only stream, every commit the accepted
count and the number of tokens that the model gives, and the ring is read back
at the end of each run.

.. list-table:: Stochastic sampling tests
   :header-rows: 1

   * - Test
     - Seeds
     - What it does
   * - ``tb_fn_spec_stoch_known``
     - 1
     - Known answers of the generator through the first token of one-token
       runs. Each run races one channel of a chosen word against one other
       channel, whose logit is one FP32 step below or above the point where
       the two keys meet, so a word other than the model's flips one of the
       pair. The words are Random123's all-zero answer (entry 1 of channel 0
       under seed 0), the numerics' example (entries 101 and 102 of channel 7)
       and, under the all-ones seed and Random123's third key, even and odd
       entries up to 2^32 - 1 and channels up to 2^17 - 1. Five runs have no
       finite winner: only NaNs (channel 0), a NaN against -inf, only -inf,
       and equal +inf keys, one of them from products that overflow at the
       largest 1/T. Four whole checked runs under the same seeds follow, and
       two target-only runs of 1,500 tokens in which every token is such a
       pair of channels at a 1/T from 0.5 to 2, with the logit set per
       position, so each token checks the design's noise of two words to one
       FP32 step of the key.
   * - ``tb_fn_spec_stoch_exact``
     - 1, 2, 3
     - 16 checked runs per seed in all three modes, depths 1 to 7,
       vocabularies of 2 to 199 tokens (across a tile boundary, in shuffled
       tile order), positions up to 2^32 - 2^16, random seeds and 1/T from
       the smallest to the largest normal number. Beats of both contexts
       interleave. Steps are aborted in mid-drain, followed by stale beats of
       +inf logits in the old epoch and a relaunch, and one run per seed parks
       the target in mid-drain and stops, after which the next run must be
       exact again. Two runs per seed are greedy, with the enable clear
       between stochastic runs, and must give the argmax of the logits
       whatever the seed and 1/T. Some HANDOFFs come with the last beat.
   * - ``tb_fn_spec_stoch_chi_half``, ``_chi_one``, ``_chi_two``
     - 1
     - 200,000 target-only tokens of eight fixed logits (-1.5, 0, 0.75, 1.25,
       -0.25, 2, 0.5, -2.5) at 1/T = 0.5, 1 and 2, against softmax(x / T) by
       chi-square at 0.001 (critical value 24.322 for seven degrees of
       freedom, written in the testbench).
   * - ``tb_fn_spec_stoch_accept``
     - 1
     - A sequential run of 40,000 tokens at depth 3 with different fixed
       target and draft logits at 1/T = 1. The measured acceptance, accepted
       drafts over accepted drafts and first rejections, must lie within
       three standard deviations of the coupling's exact acceptance from the
       model.

``make noise-bias`` (``scripts/noise_bias_check``, a CI step) is a deliberate
test bug. It adds 2^28 to C0 of every H row of the noise table in a copy of
the tree, which lowers G by 0.25 for every word with u above 1/2, and passes
only if each chi-square test passes on a clean copy and fails on the biased
one. It runs the three tests side by side, in 78 seconds and 215 seconds of
CPU time.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Result
   * - ``tb_fn_spec_stoch_known``
     - pass, also in Verilator. 23 one-token runs, 4 checked runs and 3,000
       probe tokens
   * - ``tb_fn_spec_stoch_exact``
     - pass, also in Verilator. 540, 548 and 498 tokens, 2,155, 2,420 and
       1,823 launches, 280, 350 and 176 verifies, and 279, 238 and 178
       aborts in mid-drain
   * - ``tb_fn_spec_stoch_chi_half``
     - pass, chi-square 11.738
   * - ``tb_fn_spec_stoch_chi_one``
     - pass, chi-square 10.113
   * - ``tb_fn_spec_stoch_chi_two``
     - pass, chi-square 6.277
   * - ``tb_fn_spec_stoch_accept``
     - pass, 0.71539 over 34,349 trials against 0.71685 (sigma 0.00243)
   * - ``make noise-bias``
     - the biased copy fails all three, with chi-square 217.0, 788.8 and
       1,220.6

The sampling rows of the mutant table (M105 to M113) were also run against
these tests in place of their own: ``tb_fn_spec_stoch_exact`` killed eight,
and the noise probes of ``tb_fn_spec_stoch_known`` the ninth (M108, a shift
of the second product of a segment evaluation, which moves G too little to
change a free race often).

On one core of the shared machine each chi-square run takes 20 to 60
seconds, the acceptance run 14 to 34, and the known and exact runs 11 to 22
per seed. The register port's refusal of writes to the settings during a run
is outside the controller and is not tested here, and no run crosses entry
2^32, where Lt itself would wrap.

Stochastic runs
~~~~~~~~~~~~~~~

In stochastic mode the expected stream is target-only sampling of the case
with its seed and 1/T. ``gen_case.py --stochastic`` gives the model's machine
the race of ``sampling_race`` in ``fn_decoder.py``, so every OUT_ARGMAX matmul
of either context races its logits as "Sampling" in :doc:`numerics` defines,
and the run model needs no change, because a draft is accepted when it equals
the target's sample. ``--sample-seed`` sets the 64-bit seed
(0x5EED000000000001 by default) and ``--inv-temp`` 1/T (1.0 by default).
``host.txt`` writes SAMPLE_CTRL, SAMPLE_SEED_LO, SAMPLE_SEED_HI and
SAMPLE_INV_TEMP before START, and ``settings.txt`` lists them with a second
legal value each for the testbench's writes during the run.

Where the case has a draft, the generator runs the target-only stream on past
MAX_TOKENS by the depth and the draft over it, and takes at each position p
the coupling's exact value c(p) from softmax(x / T) of both models' logits.
Draft i of a verify at Lt is accepted with the chance c(Lt) ... c(Lt + i - 1),
so a sequential run has an expected count of accepted drafts and a variance.
``expect.txt`` gives the mean of c over the generated positions
(``coupling``) and, for sequential runs, the expected count, its standard
deviation and the drafts (``coupling_run``). ``tb_fn_npu`` prints the measured
acceptance beside them and fails when the count lies more than four standard
deviations and one draft away. The count must also equal the run model's.

``test_stochastic_decode.py`` runs a one-layer decoder (hidden 64, vocabulary
512) through the run model: sequential runs at depths 1 and 3 and adaptive
parallel runs at depths 2 and 3, with the VQ copy and the random draft, must
give the stream of target-only sampling, the VQ copy no rejection, every lane
of every step ``sample_step`` of its logits, and another seed or 1/T another
stream.

The top-level runs use hidden 64, one layer and an FFN of 448, except the LM
head run, and every stream is checked against the model as each history entry
is written and at done.

=========================================  ====================================================
Test                                       Checks
=========================================  ====================================================
``tb_fn_npu_stoch_target``                 target-only sampling, with every step's tensors and
                                           the KV rings
``tb_fn_npu_stoch_seq_vq``                 sequential, depth 3, the VQ copy at T = 1, the run
                                           counters and the acceptance against the coupling
``tb_fn_npu_stoch_seq_random``             the same with the random draft at depth 2
``tb_fn_npu_stoch_parallel_vq``            adaptive parallel with the VQ copy, every draft
                                           accepted
``tb_fn_npu_stoch_parallel_random``        adaptive parallel with the random draft, squashes
``tb_fn_npu_stoch_random_changes``         the random scenario at 1/T = 2, changes every 4,000
                                           to 15,000 cycles
``tb_fn_npu_stoch_switch_verify``          the switch scenario at 1/T = 0.5: the other draft
                                           model armed during verifies until a squash meets
                                           the pending switch
``tb_fn_npu_stoch_axi_error_draft_write``  SLVERR on a draft KV append while the target
                                           verifies, a fault of the draft alone
``tb_fn_npu_stoch_retry``                  SLVERR on a target weight read during a verify, the
                                           target's step retried
``tb_fn_npu_stoch_settings``               a setting written every 6,000 cycles of the run,
                                           mostly during verifies, each refused with SLVERR
                                           and read back unchanged, then each written, read
                                           and restored once stopped
``tb_fn_npu_stoch_restart``                the held appends of ``tb_fn_npu_restart_target``
``tb_fn_npu_stoch_lm_head``                one case greedy, then stochastic from reset, both
                                           target-only with fixed memory timing, and the LM
                                           head timed at the ports in each
``tb_fn_npu_stoch_new_settings``           a sequential run with the random draft at depth 2,
                                           then a new seed and 1/T = 0.5 written once it has
                                           stopped and a second run without reset, each with
                                           the stream and counts of its own settings
``tb_fn_npu_stoch_then_greedy``            a sequential stochastic run with the VQ copy at
                                           depth 3, then only the enable cleared and a second
                                           run, which must give greedy target-only decoding
                                           with every draft accepted
``tb_fn_npu_stoch_reset_run``              reset of an adaptive parallel run with the random
                                           draft while the target verifies, the draft has a
                                           step under way and LPDDR and NMS reads are in
                                           flight, the reset state and a read in the first
                                           cycle after it, then the case written again and run
                                           from the start
``tb_fn_npu_stoch_sample_registers``       the four settings alone, with their reset values,
                                           every seed bit both ways, SAMPLE_CTRL bits 31:1 read
                                           as zero, 1/T taken at its limits and refused for
                                           zero, subnormal, infinite, NaN and negative values,
                                           then two resets from written values with a read and
                                           a write in the first cycle after each
=========================================  ====================================================

The LM head run uses the vocabulary of 4,096 and hidden 512 of the test target
with one layer, and times the LM head from the first request of its weight
stream in a step to that step's token-history write. Because the memory timing
is fixed, the two runs differ only in the race.

The second run of ``tb_fn_npu_stoch_new_settings`` and
``tb_fn_npu_stoch_then_greedy`` starts from the memory that the first run left,
and between the runs the host writes only the settings, so a setting that the
design takes once, or keeps from the run before, shows in the second stream.
Their counts are taken as differences across each run, because only reset and
PERF_CTRL clear the counters.

Every run of the table passes on seed 1 (seed 2 for the restart run) and takes
one to two minutes on a lightly loaded machine, and every stream equals
target-only sampling. The three figures of stochastic mode are printed by
their runs and checked against the requirements:

=========================  ============================================  ==============
Figure                     Measured                                      Requirement
=========================  ============================================  ==============
Restart after a rejection  20 cycles after the last write response at    at most 100
                           the ports, in each of the 3 held squashes of
                           ``tb_fn_npu_stoch_restart``, and at most 42
                           by LAST_RESTART after every squash of the
                           stochastic runs
LM head against greedy     74,779 against 74,698 cycles over three       at most 1.01
                           target steps, 1.0011, or 27 cycles a step
                           beside the race pipeline's 29
Acceptance at T = 1        VQ copy 9 of 9, coupling 1.0000. Random       the coupling's
                           draft 4 of 14 (0.286) in sequential mode,     expectation
                           against 3.90 with a standard deviation of
                           1.98 (0.278), and 2 of 10 in adaptive
                           parallel mode, beside 0.405 a token
=========================  ============================================  ==============

``tb_fn_npu_stoch_settings`` made 24 refused writes, 23 of them during a
verify. ``tb_fn_npu_stoch_switch_verify`` armed a switch during six verifies,
all six reached the ports during a verify, and the squash that met a pending
switch restarted in 14 cycles. ``tb_fn_npu_stoch_random_changes`` made 25 and
20 configuration changes with 4 and 6 draft model switches and two SLVERR
faults of each context.

Three longer runs are in ``dv/tests_long.list``:
``tb_fn_npu_stoch_random_changes_more`` (seeds 3 to 8),
``tb_fn_npu_stoch_parallel_random_full`` (the random draft with the full test
target, hidden 512 and 4 layers) and ``tb_fn_npu_stoch_seq_random_long`` (40
tokens at depth 1, where the expected acceptance is the coupling's mean over
the verified positions). All three pass. The random changes run 223,000 to
427,000 cycles a seed, the full target accepted 2 of 15 drafts in 4,974,188
cycles (598 s) with LAST_RESTART at most 30, and the 40-token run accepted 11
of 28 drafts (0.393) against 11.21 with a standard deviation of 2.59 (0.400)
from the coupling.

Tree runs
~~~~~~~~~

``tb_fn_npu_tree`` runs tree-mode cases of ``gen_case.py --mode=3`` with the
memory timing, refresh and port monitor of the other speculative runs. Tree
runs are deterministic, so besides the token stream (target-only decoding or
sampling) every launch is compared with the model's ``launches.txt``: its
context, slot P, lane count, floor, region (base, lane offsets, the slot
offsets and visibility rows of the used region slots) and token ids. A
relaunch after a fault may repeat one of the last twelve launches of its
context, and at done each context must have reached the model's last launch.
ACCEPTED and REJECTED must equal the run model's counts exactly, and so must
SQUASHES and STEPS in runs without faults.

The testbench also derives the tree counts of ``expect.txt`` from the launches
and the token history, independently of the model, and each must equal the
model's:

================  ==========================================================================
Count             Taken at the ports as
================  ==========================================================================
``pending``       at each target step, the history index of its next input minus P
``verifies``      target steps with lanes past the next input
``trees``         such verifies whose tree started (its level-0 step, the last chain step of
                  the draft before them) while RUN_CFG held mode 3
``trimmed``       tree verifies whose TREE_SHAPE, latched at the tree's start, has more than
                  7 - r nodes
``offchain``      accepted path nodes off the main chain, walking each verify from the root
                  by the committed history, the parents taken from the visibility rows
``pending_end``   prompt + GENERATED - 1 - COMMITTED at done
================  ==========================================================================

At the same time every tree verify must carry min(n, 7 - r) nodes, the next
target step must start at root + 1 + m with a - m pending tokens (a path
nodes, m of them on the main chain), and, where no draft fault came between,
a tree of height h must have taken h draft steps (its level-0 step and one
level step per level after it). ``tb_fn_npu_tree_replay`` feeds the model's
launches and history through the same code without the design and checks
that the derived counts and the accepted and rejected totals come out as the
model's, so a count that differs in a design run points at the design.

The monitor learns the region of every step from the launch. A step whose
region is the chain region is judged as before. A tree step's GATHER must
read exactly its lanes' positions, its window is [max(F, p_min - W + 1),
P + n) in slots, a slot below the base must hold the committed entry at its
own position, a region slot below P must hold the entry that the same draft
tree appended there with the position of the region's slot offset, and a
slot from P on must be the step's own append with its lane's position. When
a tree verify commits, every slot past root + m of the verify is rejected,
and a chain step of the draft rejects every slot that the level steps before
it appended, because the draft never reuses its tree entries.

All runs use hidden 64, one layer and an FFN of 448.

=========================================  ====================================================
Test                                       Checks
=========================================  ====================================================
``tb_fn_npu_tree_shape_registers``         TREE_SHAPE reset value, four legal shapes read
                                           back (fields above n as written), seven refused
                                           writes each (n = 0, a parent at or above its
                                           index, five children) with the shape kept, and
                                           bits outside the fields dropped
``tb_fn_npu_tree_replay``, ``_side``,      the port-level counts against the model's on
``_stoch``                                 random shapes, the side shape and stochastic
                                           cases, without the design
``tb_fn_npu_tree_chain_equal``             the chain shape and sequential mode at depth 7 on
                                           one case with the coarse draft: streams, and the
                                           same ACCEPTED, REJECTED and verifies
``tb_fn_npu_tree_wide_vq``                 four children of the root, the VQ copy
``tb_fn_npu_tree_deep_coarse``             the deep shape with the coarse draft, with
                                           off-chain acceptances, pending tokens, a trimmed
                                           tree and the draft steps of every tree
``tb_fn_npu_tree_side_vq``                 side nodes with children, the VQ copy, with
                                           off-chain acceptances, pending tokens and trimmed
                                           trees
``tb_fn_npu_tree_side_random``             the side shape with the random draft
``tb_fn_npu_tree_random_shapes``           random legal shapes (seeds 1 to 3) with the
                                           coarse draft
``tb_fn_npu_tree_stoch_*``                 stochastic runs: deep with the VQ copy, side with
                                           the coarse draft at 1/T = 2, wide with the random
                                           draft
``tb_fn_npu_tree_leave_target``,           a host write to target-only, sequential at depth
``_seq7``, ``_parallel``                   7 and adaptive parallel mode at round 1, after a
                                           verify that left a token pending, which the next
                                           target step must lead with
``tb_fn_npu_tree_leave_switch``            a draft model switch at round 1 with a token
                                           pending
``tb_fn_npu_tree_leave_park``              RETRY_BUDGET 1 and NMS SLVERRs from the draft's
                                           first launch after a verify that left tokens
                                           pending: the draft parks, the next target step
                                           leads with them and no later target step carries
                                           drafts
``tb_fn_npu_tree_shape_mid_tree``,         TREE_SHAPE, a draft model switch, and RUN_CFG to
``_switch_mid_tree``,                      sequential at depth 7, each written between two
``_run_cfg_mid_tree``                      level steps of round 1's tree, which must match
                                           the model's change at round 2
``tb_fn_npu_tree_wrap_kv64``               KV_CAP_LOG2 6 from position 57, both rings past 64
``tb_fn_npu_tree_axi_error_level``         SLVERR on the draft's codebook reads in a level
                                           step: the abort comes in the level step, the draft
                                           relaunches with a chain step and trees are
                                           verified again. The target goes on target-only
                                           while the draft is faulted, so from the fault on
                                           the steps depend on timing and only the stream
                                           and the port-level rules are checked
``tb_fn_npu_tree_axi_error_verify``        SLVERR on a target weight read in a tree verify:
                                           the relaunch carries the same tree
``tb_fn_npu_tree_equal_siblings``,         a draft program of HANDOFF and END, so every
``_wide``                                  child carries token 0, and a target without layers
                                           whose token at the first root is 0: TREE_SHAPE
                                           0x00000002 (two children of the root) and the wide
                                           shape, PROMPT_LEN 2, MAX_TOKENS 6. One child is
                                           accepted, and tokens, ACCEPTED, REJECTED and
                                           launches equal the model's
``tb_fn_npu_tree_first_launch_tree``       a draft program armed before START in a run that
                                           starts target-only and writes mode 3 and TREE_SHAPE
                                           0x00210003 at the model's point for round 2, so the
                                           draft's first launch is a level-0 step: ARM and
                                           CTX_STATUS show bank 1 valid after it, with no
                                           fault, the model's stream and the counts of the
                                           ports (below)
``tb_fn_npu_tree_first_launch_switch``     scenario second_program: a sequential run with
                                           program A storing to br5, then program B storing to
                                           br6 armed while idle with its own BASE5 and BASE6,
                                           and a second run from target-only into tree mode at
                                           the model's point for round 2. B's first launch
                                           shows bank 0, the second run stores at B's BASE6
                                           and never at B's BASE5, and its counts are those
                                           of the ports (below)
``tb_fn_npu_tree_first_launch_slverr``     scenario history_error: tree mode from START,
                                           PROMPT_LEN 4, latency 60, the second history read
                                           (the draft's prompt read) answered SLVERR 1,000
                                           cycles late, so the target commits first and the
                                           draft's first launch is the level-0 step over the
                                           prompt and the root. Bank 1 valid after it, no
                                           fault, one error injected, and the model's stream,
                                           ACCEPTED and REJECTED
``tb_fn_npu_tree_random_changes``,         ``tb_fn_npu_spec`` scenario random with
``_stoch_random_changes``                  ``+tree``: tree mode among the random modes and a
                                           random legal TREE_SHAPE in every fourth
                                           configuration change. The stochastic run uses
                                           ``+tree_weighted``, which picks tree mode in half
                                           of the RUN_CFG writes, each with a new shape, and
                                           changes every 10,000 to 40,000 cycles, with
                                           tree mode entered at the second change
=========================================  ====================================================

Every run of the table passes on its seeds, except those in the known-issues list.

The two first-launch runs that change from target-only mode to tree mode do not
compare their counts with the model's. Their change is written once STEPS
reads the model's value for round 2, and STEPS holds that value from the
retirement of round 0's target step, while the history write of its commit
is still outstanding, until round 1's target step retires. RUN_CFG is read
at step launch, so the write is taken at round 1 or at round 2 depending on
the latencies of the register port and the memory, and the trees and counts
follow. In seed 1 of the two runs the write is taken 49 and 63 cycles before
the response to round 0's history write, so round 1 is already a tree verify
and the design runs one target-only step fewer than the model (STEPS 12
against 13, and in the second run 10 trees against 9 with REJECTED 30
against 27). With
``+counts_at_ports`` these runs check instead that every target step before
the RUN_CFG write carries no draft and every one after it verifies a tree,
that ACCEPTED equals the paths walked at the ports and ACCEPTED plus
REJECTED the nodes verified, that STEPS equals the launches and SQUASHES is
0, and that COMMITTED at done is root + 1 + min(m, t - 1) of the last verify.
The stream, the bank, the fault, the stores and the port rules are checked
as in the other runs.

In ``tb_fn_npu_tree_switch_mid_tree`` the draft model switch written after the
level-1 step of round 1's tree waits for that tree's verify, and the 38
launches, ACCEPTED and REJECTED equal the model's (16 tokens in 287,755
cycles). In seed 1 of ``tb_fn_npu_tree_random_changes`` a draft model switch
completes during the level-1 step of a tree, after a change from tree mode to
adaptive parallel mode, and the tree runs its level-2 step and its verify with
the old program before the switch is taken. The other runs decode
6 to 16 tokens in 71,023 to 746,192 cycles a run. ``tb_fn_npu_tree_side_vq``
sees 4 off-chain acceptances, 3 pending lanes and 3 trimmed trees,
``tb_fn_npu_tree_leave_park`` parks the draft with one token pending, and the
retried verify of ``tb_fn_npu_tree_axi_error_verify`` repeats its tree with
the model's counts.

=============================  =============================================  ==============
Figure                         Measured                                       Target
=============================  =============================================  ==============
Tree verify against a chain    7,680 against 7,691 cycles at position 5,      within 1%
                               0.9986 (``tb_fn_npu_tree_figure_verify``)
Draft steps of a tree          15 for 3 trees of height 5                     h a tree
                               (``tb_fn_npu_tree_figure_height``), and h in
                               every tree of the other runs
Accepted tokens a verify       0.700 (7 over 10) for the deep tree, 0.333 (4  tree above
                               over 12) for the chain, both as the model      chain
                               (``tb_fn_npu_tree_figure_accept``)
=============================  =============================================  ==============

Two longer runs are in ``dv/tests_long.list``:
``tb_fn_npu_tree_random_shapes_more`` (random shapes, seeds 4 to 8, 30 tokens)
and ``tb_fn_npu_tree_stoch_random_changes_more`` (the random changes with tree
mode, seeds 3 to 6, 30 tokens). Both pass. The random shapes decode 30 tokens
in 383,755 to 798,429 cycles with the model's counts, up to 7 off-chain
acceptances and 3 trimmed trees a seed, and the random changes run 5 to 13
target tree steps a seed.

Three figures are measured by their own tests, which fail when the target is
missed:

.. list-table::
   :header-rows: 1

   * - Test
     - Measured
     - Target
   * - ``tb_fn_npu_tree_figure_verify``
     - cycles from the launch of an 8-lane target step at the prompt's end to
       its history write, deep 7-node tree against sequential mode at depth 7,
       fixed memory timing
     - within 1%
   * - ``tb_fn_npu_tree_figure_height``
     - draft steps of every tree against its height, shape 0.1.2.3.4.1.0
       (height 5)
     - equal
   * - ``tb_fn_npu_tree_figure_accept``
     - accepted tokens per verify with the coarse draft, deep 7-node tree
       against the chain shape
     - the tree above the chain, both as the model

Limit sizes
~~~~~~~~~~~

Each limit-size run takes one size limit of the specification to its end and
keeps the other dimensions small, so it ends in minutes. ``gen_case.py``
shrinks the decoder with ``--hidden``, ``--layers`` and ``--ffn``, splits the
FFN with ``--ffn-slice``, moves the contexts' TB boundary with ``--tb-split``
and fills seeded rings at random with ``--kv-fill=random``. The speculative
limits use the VQ copy, whose argmax equals the target's, so every draft must
be accepted (``+expect_all_accept``).

=================================  =========================================================
Test (``make test-long``)          Limit and set-up
=================================  =========================================================
``tb_fn_npu_limit_depth7``         depth 7, hidden 128, two layers, verifies of eight
``tb_fn_npu_limit_argmax_131072``  a 131,072-token LM head at eight positions, hidden 128
``tb_fn_npu_limit_rotate_14336``   14,336 channels in two passes of 2^6 x 28 and 2^5 x 28
``tb_fn_npu_limit_kv8192``         KV_CAP_LOG2 13 from KV_SEED_LEN 8,188, hidden 64, a
                                   window of 8,183 across the wrap
``tb_fn_npu_limit_ffn_slices``     an FFN of 14,336 in four slices of 3,584, hidden 64
=================================  =========================================================

At C = 8,192 the model would take hours over 8,188 prompt positions, so the
generator writes random INT8 entries below the seed, in the LPDDR image and
in the model alike, and the float64 comparison is off. The FFN slices follow
"Scratchpad allocation for an 8B verify" in :doc:`microarchitecture`. A run
that stops making progress fails at the watchdog (``+cycles``), and
``+progress=N`` prints its counts every N cycles.

Cover points
~~~~~~~~~~~~

Each cover point of the test plan is a cover property named in
``dv/cover_points.list``. ``dv/top/fn_npu_cover.sv`` is bound into ``fn_npu``
in every top-level testbench, and ``fn_regs_ctx_cover.sv``,
``fn_rot_cover.sv`` and ``fn_fault_cover.sv`` (in ``dv/top``) into their units,
also in ``tb_fn_regs`` and ``tb_fn_rot``. ``make coverage`` fails when a point
is not hit (see `Coverage`_).

================================  ==================================  =============================
Property                          Point                               Reached by
================================  ==================================  =============================
``cp_reject_pos0_inflight``       squash request with draft NMS and   ``tb_fn_npu_reject0_inflight``
                                  LPDDR writes outstanding
``cp_arm_at_layer_marker``        a write taken at a layer marker     ``tb_fn_regs``, ``..._layer``
``cp_axi_error_other_running``    an error while the other runs       the abort testbench
``cp_all_accept_ring_wrap``       all-accept runs wrap the KV ring    ``..._parallel_wrap_kv64``
``cp_rotation_uneven_overlap``    uneven overlap of the passes        ``tb_fn_rot``
``cp_reg_read_write_same_cycle``  read and write in one cycle         ``tb_fn_npu_regs``
``cp_reset_in_flight``            reset with an access in flight      ``tb_fn_npu_reset``
``cp_read_interleaved``           interleaved read beats of two IDs   every top-level testbench
``cp_write_response_reordered``   a write answered before an older    every top-level testbench
``cp_fault_at_abort_start``       a fault with the epoch before the   ``tb_fn_npu_fault_at_abort``
                                  abort's bump
================================  ==================================  =============================

Refresh stalls are checked by ``tb_fn_lpddr_model`` and have no property.

Verilator runs
--------------

Every testbench also builds and runs in Verilator, which measures the
coverage. ``make test SIM=verilator`` builds each test with ``--cc --exe
--main --timing --assert``, compiles the C++ with the Makefile that Verilator
wrote (``VERILATOR_JOBS`` jobs) once Verilator has exited, so its memory is
free for the compile, and writes the logs to ``build/test-verilator``. Tests
with the same file list and build command share a build. Each run gets
``+verilator+seed+N`` and ``+verilator+rand+reset+2``, so every variable that
no reset sets starts from a value drawn from the seed.

Verilator has no X and orders some events differently from the simulator. We
keep to these rules so that a testbench checks the same thing in both:

* Two nonblocking writes to one bit in one time step can leave the first
  value. A valid shared by two processes is driven from one bit per process,
  and a ready that another task drops is raised again only in a later step.
* A variable declared with an initial value in a procedural block is static
  and takes its value once (IMPLICITSTATIC), so it is declared first and
  assigned in its own statement.
* A reset that starts low has no falling edge without X, so the top-level
  testbenches start reset high and drop it before the first edge. Checks of X
  (``$isunknown``) count only in the simulator.
* Verilator has no ``shortreal``, so the testbenches decode FP32 bits by hand.
* A ``fork`` with ``join_any`` and ``disable fork`` in an automatic task stops
  Verilator with "Null pointer dereferenced", so the testbenches wait in
  bounded loops instead.
* A check that compares a ready shortly after a valid flips counts only while
  reset stays high.
* An input written with a blocking assignment at the rising edge may reach the
  DUT at that edge or the next, depending on the order of processes. Where a
  model must read such an input at once, the DUT gets a copy taken at the
  falling edge, as the speculation controller's harness does for the run
  settings.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL in Verilator,
since the simulator counts neither. It builds every test of
``dv/tests.list`` with ``--coverage-line --coverage-user`` (no toggle
coverage), compiles the C++ at ``-O0`` (``COVERAGE_OPT``), runs every seed,
merges the runs into ``build/coverage/merged.dat`` and sums them per source
file and per unit (the folder under ``rtl/``) with
``scripts/coverage_report.py``. The testbenches and ``rtl/macros`` are not
counted. The report, ``build/coverage/report.txt``, lists every line and
branch that no run reached.

Every unit must reach 90% of its lines and 90% of its branches on its own
(``COVERAGE_MIN``), and every cover point must be hit. The target also fails
when a test fails, when a passing run left no coverage file, when a coverage
file holds a line the report cannot read, when a module with procedural code
has no data, and when an exclusion matches nothing or covers code that ran.
``COVERAGE_BUILD_JOBS`` (2) limits the builds at a time, because an
instrumented top-level build holds about 2 GB in Verilator and up to 2 GB per
compile job, and ``COVERAGE_TIMEOUT`` (3,600 s) limits each build and run.

We count as follows:

* A line counts once per source file and is covered when any instance ran it.
* The branches are the if and else arms, both arms of every conditional
  operator in procedural code, and every case item.
* Verilator never counts a branch or case item whose body is a ``return``,
  which hits ``fn_sched_decode``, ``fn_vec_ctrl``, ``fn_vqdec_gen``,
  ``fn_fp32_max`` and ``fn_spec_argmax``. They stay in the figures as missed.
  Functions in packages are not instrumented.
* Functions that only set localparams run at elaboration, so the mask function
  of ``fn_regs_ctx``, the adder tree depth of ``fn_fp32_mul`` and the row
  counts of the carry-save trees of ``fn_vec_exp`` count as missed.

Exclusions are kept in ``dv/coverage_waivers``, one a line with the file, the
lines, the kind and a reason. Only the default of a case that lists every
value may go there, never a case that is hard to reach. The three are the
defaults of the load state case of ``fn_regs_ctx`` and the state case of
``fn_spec_hist`` (each lists all four values of a two-bit enum) and of the
case on ``offset_i`` in ``fn_regs_ctx`` that lists the offsets that set
``direct_write``.

Coverage in CI
~~~~~~~~~~~~~~

``make coverage-ci`` measures the tests and seeds of ``dv/coverage_ci.list``
with the same checks, as the last step of ``make ci``. The list holds one seed
of every unit testbench test, except those of the controller's sampling
testbench and the LM head measurement, the register and reset tests of
``tb_fn_npu`` and every test of the abort testbench, 90 runs in all. The
decoding, tree, rotation, speculative and rate runs are left to ``make
coverage``, because an instrumented decoding run takes more than half an hour
at ``-O0`` and each of their testbenches adds a build of 10 to 17 minutes.
``cp_all_accept_ring_wrap`` and ``cp_reject_pos0_inflight`` are reached only by
the speculative testbench, so the CI run reports them as outside its tests
(``COVERAGE_CI_OUTSIDE``).

.. table:: Coverage per unit (``make coverage-ci``, 90 runs, commit 8a6cd4a)

   ======  ====================  ====================
   Unit    Lines                 Branches
   ======  ====================  ====================
   common  415/431 (96.3%)       127/130 (97.7%)
   dma     1,159/1,175 (98.6%)   336/345 (97.4%)
   fault   97/97 (100.0%)        20/20 (100.0%)
   regs    515/522 (98.7%)       236/238 (99.2%)
   rot     557/557 (100.0%)      223/224 (99.6%)
   sched   850/861 (98.7%)       247/255 (96.9%)
   spad    81/81 (100.0%)        24/24 (100.0%)
   spec    1,486/1,491 (99.7%)   455/458 (99.3%)
   tensor  729/729 (100.0%)      217/217 (100.0%)
   vec     1,066/1,089 (97.9%)   366/369 (99.2%)
   vqdec   601/607 (99.0%)       235/241 (97.5%)
   Total   7,556/7,640 (98.9%)   2,486/2,521 (98.6%)
   ======  ====================  ====================

What the subset leaves unreached falls into two groups:

* Code that runs but is not counted, the ``return`` items and the
  elaboration-only functions above.
* Code that no legal input can reach, such as the zero-length cases of
  ``fn_dma_rd_gen`` and ``fn_dma_wr_gen`` and a copy beat of ``fn_rot_track``
  outside both passes, which decode refuses.

The subset also leaves unreached the error handling of token-history bursts:
the error capture of ``fn_dma_hist``, the failure count of a step's history
read in ``fn_spec_ctx`` with its two cover properties ``read_fault_c`` and
``read_retry_ok_c``, and the choice of the faulting context in ``fn_spec``.
The tests aimed at them, ``tb_fn_spec_hist_read_fault``,
``tb_fn_spec_hist_read_retry`` and the ``tb_fn_npu_history_*`` runs of the
abort testbench, are outside the subset, and their coverage was not measured.

Four cases that no test used to reach are gone. The abort of a command while
the tensor issue stage waits for the first scale words of its WB stream is now
driven by ``tb_fn_tensor_limits``, which holds the stream back. The drain's
value delay is a single register, because the latencies of the conversion and
of the scale product leave one stage between them, and an elaboration check
stops the build if they change. The draft depth of zero in ``fn_spec_draft``,
which the register port refuses, is no longer handled, and an assertion checks
that it never arrives. A commit that withdraws the level-0 step of a tree
whose history read has not gone out (the withdrawal in ``fn_spec_ctx``) needs
a target-only step, run while the draft was down, to commit just as the
recovered draft starts its tree. ``tb_fn_spec_tree_withdraw`` holds the
target's launch and a history window read back to place it.

The tests aimed at hard cases count the situation they aim at from the ports
they drive and fail when the count is zero: ``tb_fn_npu_fault_at_abort`` and
``tb_fn_sched_squash_fault``, ``tb_fn_spec_zero_commit``,
``tb_fn_spec_planned_read_abort``, ``tb_fn_spec_planned_read_park`` (per
run), ``tb_fn_npu_depth_zero`` (the refusal of depth 0 during a run),
``tb_fn_tensor_limits``, ``tb_fn_rot_held_writes``,
``tb_fn_npu_rotate_busy``, ``tb_fn_sched_region`` (steps whose region moves
the window start) and ``tb_fn_vec_region`` (regions with four slots of one
position). ``tb_fn_spec_tree_withdraw`` counts its case inside the controller,
as the commits that find the draft's level-0 read still planned, and fails
when there was none or no tree started again from the new root after one.
``tb_fn_spec_parallel_window_park`` counts its parks inside the controller
too, as those that find the window's read still waiting for the port, and
fails when a run meant to place one has none.
``make coverage`` over the whole list has not been run to its end.

Formal proofs
-------------

``make formal`` runs every job file in ``formal/sby`` with SymbiYosys, every
task to its end. Yosys reads the RTL with ``read_slang`` and ``FORMAL``
defined, and the target fails unless every task ends in PASS, so an error, an
undecided result or a job past ``FORMAL_TIMEOUT`` (600 s) fails it.

The properties of a block live in a checker in ``formal/props`` that is bound
into the block. With ``FORMAL`` defined it holds the proof form of each
property, with reset held in the first cycle and the assumptions on the
block's inputs. Otherwise it holds the same properties as concurrent SVA,
which run in the simulator in the unit's testbench. The FIFO and the skid
buffer are compared with a reference queue, and the tracker checkers keep the
set of IDs between the address handshake and the last response. The blocks'
own assertions stay out of the proofs, because ``read_slang`` defines
``SYNTHESIS``. The program banks and the realigner's staging RAMs are
replaced by stubs in ``formal/stubs`` with free outputs, so the proofs hold
for every program and RAM content. Every proof runs at the size that is
built.

===========================  ==============================================  ================
Job                          Properties                                      SVA form in
===========================  ==============================================  ================
``fn_fifo``                  depth 2 and 4, against a reference queue        ``tb_fn_fifo``
``fn_skid``                  against a reference queue                       ``tb_fn_fifo``
``fn_arb_rr``                3, 4 and 5 requesters, one grant, fairness      ``tb_fn_arb_rr``
``fn_sched_counters``        the 4 x 4 counters, overflow and meets          ``tb_fn_sched``
``fn_dma_rd_port``           AXI IDs and trackers of a read manager          ``tb_fn_dma``
``fn_dma_wr``                AXI IDs and trackers of the write manager       ``tb_fn_dma``
``fn_sched_squash``          the scheduler's squash rules, both contexts     ``tb_fn_sched``
``fn_dma_wr_squash``         the write side's squash rules                   ``tb_fn_dma``
``fn_dma_rd_port_squash``    old-epoch beats of a read manager               ``tb_fn_dma``
``fn_dma_kv_align_squash``   aborted rows of the K realigner                 ``tb_fn_dma``
``fn_dma_rd_port_lanes``     words queued in the lane FIFOs at an abort      ``tb_fn_dma``
``fn_dma_kv_align_words``    words queued in the realigner at an abort       ``tb_fn_dma``
``fn_vqdec_rd_squash``       old-epoch NMS beats and copy words              ``tb_fn_vqdec``
===========================  ==============================================  ================

The 13 job files give 16 tasks, and every proof is unbounded. Most use the
``abc pdr`` engine. ``fn_dma_rd_port_lanes`` and ``fn_dma_kv_align_words`` are
proved by k-induction (``smtbmc`` with Yices, depth 8), with invariants that
make their properties inductive. Before the jobs were kept, faults planted one
at a time in a copy of the RTL (a read pointer that skips an entry, a priority
that no longer rotates, a tracker freed before its last beat, completions
taken without their epoch, and the like) were each found by a property of the
job. An overflow needs sixteen completions in a row, so ``overflow_recorded``
was shown to fail in ``tb_fn_sched`` instead.

Squash rules
~~~~~~~~~~~~

The squash sequence of :doc:`interface` ("Squash and abort") is split over the
units that hold each part of it, and each part is a property of its unit. A
squash and an abort take the same path, so every property holds for both.
Read data, errors and completions are *old* when they belong to another epoch
than the context's current one, or to a burst started before its context was
aborted, which also covers an epoch value that has wrapped.

.. list-table::
   :header-rows: 1

   * - Rule
     - Properties (job)
   * - An old-epoch read response never writes a buffer and raises no fault.
     - ``old_beat_not_written``, ``current_beat_written``
       (``fn_dma_rd_port_squash``), ``aborted_row_not_written``
       (``fn_dma_kv_align_squash``), ``old_beat_no_fifo_write``,
       ``dropped_beat_no_fifo_place``, ``old_beat_no_copy``,
       ``copy_word_current`` (``fn_vqdec_rd_squash``),
       ``queued_old_not_written``, ``queued_current_written`` (the two queue
       jobs), ``old_beat_no_fault`` (all three), ``old_response_no_fault``
       (``fn_dma_wr_squash``)
   * - An old-epoch completion never writes a counter.
     - ``completion_current``, ``no_completion_while_squashing``
       (``fn_sched_squash``)
   * - A squashed context issues nothing up to squash done.
     - ``squash_starts_at_once``, ``no_issue_while_squashing``,
       ``no_launch_while_squashing`` (``fn_sched_squash``)
   * - Squash done only with no write outstanding and no engine busy for the
       context.
     - ``done_when_drained``, ``done_only_when_squashing``,
       ``done_counters_clear`` (``fn_sched_squash``),
       ``busy_while_outstanding``, ``no_start_in_abort``
       (``fn_dma_wr_squash``), ``queued_beat_busy``, ``waiting_word_busy``
       (queue jobs), ``shown_word_busy`` (``fn_vqdec_rd_squash``),
       ``held_row_busy`` (``fn_dma_kv_align_squash``)
   * - A counter never goes below zero or past 15 without the overflow fault.
     - ``no_underflow``, ``overflow_recorded`` (``fn_sched_squash``),
       ``wrap_holds``, ``overflow_flagged`` (``fn_sched_counters``)

A tracker holds the epoch of its burst from the
cycle after the issue, and ``fn_dma_rd_port`` and ``fn_dma_wr`` show that a
tracker in use is never issued again, so a beat is judged by its own burst.
The proofs cover the busy outputs of the decompressor's copy lanes and the K
realigner, not those of the tensor, vector and rotation engines.

The two queue jobs keep a shadow of each queue
(``formal/props/fn_squash_queue_shadow.sv``) with the context and write flag
of each word and whether it has become old. Their properties hold while the
scheduler keeps to its side of the protocol: a context's epoch changes exactly
when ``abort_i`` pulses, and a context is not aborted again while an old word
of it waits. The checker watches that contract, which holds in ``fn_npu``
because the read side's busy is part of ``engine_busy_i`` and a new abort
needs a new step. The induction lemmas say that the shadow equals the FIFO,
that a word's epoch is current exactly when it is not old, that the context
counts equal the shadow's, that the FIFO respects its depth and the
realigner's credit of 4, and that no word waits right after reset.
``tb_fn_dma_abort_queued`` shows the same rules on the whole DMA with real
traffic, holding the write lanes while a load's words wait at an abort.

Equivalence
-----------

``make eq`` proves with the equivalence checker that each unit's synthesized
netlist (``make synth-UNIT``) does what its RTL does, and then does the same
for the routed netlist of ``make pnr-UNIT``. The RTL is read as a word-level
reference in which the RAM macros are black boxes compared at their pins.
Registers may be merged, copied or moved, and every power-up state of the
netlist must act as some power-up state of the RTL once both have seen the
same inputs. The stages of synthesis guide the search but are not trusted. An
x in the RTL, such as a read past the end of a non-power-of-two array in
``fn_spec_hist``, may be any value in the netlist. Only a proof counts: a
difference, a refused input, no answer within ``EQ_BUDGET`` (1,800 s) or a
missing netlist fails the target. ``make eq-routed-UNIT PNR_OUT=DIR`` checks a
layout made elsewhere.

``EQ_UNITS``, ``EQ_PARTS_UNITS`` and ``EQ_ROUTED_UNITS`` in the Makefile name
the units that ``make eq`` proves whole, part by part and routed.

.. list-table:: Equivalence results, on this tree's RTL unless the entry says otherwise
   :header-rows: 1

   * - Unit
     - Whole (``eq-UNIT``)
     - Parts (``eq-parts-UNIT``)
     - Routed (``eq-routed-UNIT``)
   * - ``fn_fault``
     - proved
     - not listed
     - proved
   * - ``fn_spec``
     - proved
     - not listed
     - proved
   * - ``fn_regs``
     - proved
     - not listed
     - proved, on an earlier layout
   * - ``fn_sched``
     - proved
     - not listed
     - proved, on an earlier layout
   * - ``fn_vqdec``
     - proved
     - 6 of 6 proved
     - proved
   * - ``fn_dma``
     - proved
     - 4 of 4 proved
     - proved, on an earlier layout
   * - ``fn_spad``
     - proved before the crossbar change; the reduced top
       ``fn_spad_reduced`` proved
     - not listed
     - not listed, no layout passes
   * - ``fn_rot``
     - not listed
     - 75 of 75 proved before the reciprocal's radix-4 change, not run since
     - proved on a layout before the reciprocal's radix-4 change
   * - ``fn_vec``
     - not listed
     - 51 of 53 proved without hints; 53 of 53 with the reciprocal's hints
       before exp's stage 9 change
     - not listed, not run on the current layout
   * - ``fn_tensor``
     - not listed; proved with the packed stages as hints
     - 48 of 49 proved on an earlier run
     - not listed, not run on the current layout

The synthesized rotation, vector and tensor units (230,000 to 520,000 cells)
are proved part by part in ``make eq``, with ``EQ_BUDGET=600``. The routed
``fn_rot`` of a layout before the reciprocal change is proved whole in
4 minutes 50 s. The routed ``fn_vec`` had no answer within 3,000 s and the
routed ``fn_tensor`` none within 1,800 s on earlier layouts, when the checker
could read none of the packed synthesis stages as hints. The proof setup now
reads them (Team tools), and with them the whole synthesized ``fn_tensor`` is
proved in 447 s (``make eq-fn_tensor``). The routed proofs were not run
again. The reciprocal's copies in the rotation and vector units prove with
the stages of the reciprocal synthesized alone as hints (``EQ_HINTS_fn_vec``,
``EQ_HINTS_fn_rot``).

Synthesis, layout, the equivalence targets and gate-level simulation read the
ASAP7 platform of the layout flow (cell libraries, RAM macro libraries and
cell models). Each of them first runs ``make platform-check``, which looks for
the platform under ``FLOW_HOME`` or, when that variable is not set, at the
flow's install path on our machines (``/opt/orfs/flow``). When neither holds
the platform, or a file is missing, the target stops at once and names what
it did not find.

Part by part
~~~~~~~~~~~~

``make eq-parts-UNIT`` synthesizes the unit again with the submodules of
``EQ_PARTS_UNIT`` kept apart. Each module of that netlist is proved against
its own RTL module with the other listed submodules as boxes, and last the
unit's top, in which every listed submodule is a box. Every copy that
synthesis writes of a kept module (``fn_vqdec_gen$1``, say) is proved against
the one RTL module. Only modules without parameters are kept apart, so the
FIFOs, skid buffers, arbiters and RAM wrappers stay inside their parts. The
kept run writes its stages flat, so these proofs have no hints, except that a
part named in ``EQ_HINTS_UNIT`` (``fn_dma_wr`` and ``fn_tensor_wfetch``) is also synthesized alone
and its stages guide the proof of its copies. Note that this proves the
netlist with the hierarchy kept, not the flat one that layout takes. Both come
from the same RTL and script and differ only in the boundaries that synthesis
may optimize across.

The MAC array of ``fn_tensor`` is proved as one MAC cell (``fn_tensor_mac``,
1 s) and the array's wiring with the 1,024 cells as boxes (3 s). One part
has no answer within 600 s, so ``make eq`` fails: ``fn_tensor_wfetch`` ends
without finding a relation between the registers of the two sides, also with
the stages of its own synthesis as hints (``EQ_HINTS_fn_tensor``). The netlist
of that synthesis alone proves against the same RTL in 26 s with those stages,
and it proved in 61 s before the lane pointers lost their constant low bits, so
the search fails on the copy that the kept-hierarchy run writes, not on the
registers that synthesis drops.

Gate-level simulation
---------------------

``make gatesim`` runs the testbenches of the five control units on their
synthesized netlists, seed 1 each. The simulator reads the netlist with the
PDK's RVT cell models, with timing paths and checks off, so every register
starts unknown and only reset can clear it. ``scripts/gatesim.py`` writes each
file list from the unit's packages, the netlist, the testbench without the
unit's RTL, the shared checker ``fn_known_check`` and the unit's file from
``dv/gatesim``, and defines ``FN_GATE_LEVEL``, which leaves out checks that
force RTL registers. The checker samples the unit's control outputs (valid,
ready, busy, abort, fault and state flags) on every edge from the first one
after reset and fails on any unknown bit, or if reset never came. Data outputs
are not checked, because data registers have no reset.

============================  ==========================
Test (``make gatesim``)       Cycles checked after reset
============================  ==========================
``tb_fn_sched_gates``         64,736
``tb_fn_spec_gates``          212,179
``tb_fn_fault_gates``         60,000
``tb_fn_regs_gates``          11,099
``tb_fn_vqdec_gates``         118,667
============================  ==========================

Every row was measured by one run of ``make gatesim`` on commit 8a6cd4a,
which passes 5 of 5. The routed netlists are not simulated.

Whole design
~~~~~~~~~~~~

``make gatesim-top`` runs one short decode (``dv/gatesim/tests_top.list``) on
the netlist of ``make synth``: a one-layer rotated target of hidden 64, a
one-token prompt, two tokens and no draft. ``tb_fn_npu_gates`` judges the run
at the ports only, with the port monitor, the registers at the end and the
token history. ``dv/gatesim/fn_npu_known.sv`` fails the run if a handshake
output or ``irq_o`` is unknown in any cycle after reset.

Unknown start in RTL simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_fn_npu_decode_unknown_start`` runs the same decode through ``tb_fn_npu``
without a random start state, so every register and RAM of ``fn_npu`` starts
unknown. Every assertion of the design and of the binds is on, and a single
firing fails the run. It is part of ``make test``.

The FP32 and conversion units of the common library check operands and
results for unknown bits only where the instantiating unit sets ``used_i``.
A token lane at or above the step's token count is exempt, because it carries
TB words that the step never wrote and no kept result reads it. The tensor
engine takes the count from the step of each slot's context, and the vector
and rotation units from the step of the running command's context. The flag
travels beside valid to the result check, and valid, the flag and the adder's
subtract input are checked in every cycle. The unit testbenches set eight
tokens, so every lane is checked there. With the lane bound set one token too
wide in a copy of the tree, the same run fails with 12,030 firings, all in
token lane 1, so the checks stay live at the edge of the lanes in use.

Mutants
-------

Mutants are deliberate test bugs. Each is a one-line fault in the RTL that a
named test has to catch, and each is applied only to a copy of the tree under
the build folder, never to ``rtl/``. ``dv/mutants.tsv`` holds one row per
mutant with its id, unit, file, line, anchor, the old and new text, the test
and a note, 114 rows in all. The anchor (such as ``1:7413efb2``) is a hash of
the line with the fewest non-blank lines on each side that set it apart from
every other line of the same text. ``scripts/mutants_draw`` writes it, and
``scripts/mutants_anchor.py FILE LINE`` prints it for a row set by hand.

``scripts/mutants_draw UNIT COUNT TEST`` draws the lines. It takes every line
of the unit that an operator can change (not declarations, ports, comments or
assertions), picks half in control logic (a line with an if, a case, a
conditional or a name such as valid, ready, state, count or abort) and half in
data logic, with ``shuf`` from a fixed random source (``--seed``), and gives
each line one operator at random among those that change it: swap a
comparison or logic operator for its partner, swap an add and a subtract, add
one to a constant, flip a bit, invert an if, drop a not, swap a ``_d`` and a
``_q``, or drop a reset. ``--files``, ``--exclude``, ``--skip-reset``, ``--match`` and ``--since``
(only the lines added or changed since a commit) narrow the lines, and the
commit that draws rows gives its options. The draw leaves out the continuation
lines of an assertion and the declarations of named types, and it swaps a
``_d`` and a ``_q`` only where the file has both. The table is committed before
any run.

The rules that settle a row:

* It is killed when a seed of its test fails, the cycle watchdog included.
  ``scripts/mutants_run`` runs the seeds one at a time up to the first that
  fails, and each simulation ends at its first error. A build error or a
  wall-clock time-out does not kill.
* A proof that cannot run (a missing tool, platform or input, or a crash)
  ends as ``not-run``, and one without an answer as ``undecided``. Both fail
  the run and count neither as survived nor as proved. For the rows proved by
  ``make eq-mutant-UNIT``, ``scripts/mutants_run`` runs ``make
  platform-check`` before the clean runs and prints its message, and those
  proofs are then not started.
* A row that survives needs a new check in its test, a proof of equivalence
  (the note ``equivalent: FILE``), or, for at most two rows, a waiver with its
  reason (``waived: REASON``).
* A row leaves the table only when its mutant does not build or its line is
  gone, and its replacement is drawn with a new seed and the same kind of line
  (``--seed``, ``--kind``) under a new id. The old text is kept
  exactly. A row is applied only on the line whose text and anchor both
  match, so the line number is just a hint and a twin line of the same text
  is never taken. When no line matches, the row ends as ``line-moved``, and
  when more than one does, as ``line-not-unique``. Either fails the run until
  the row is set again.

An ``.eqy`` proof in ``formal/mutants`` compares the clean and the mutated
tree with eqy. An ``.sby`` proof shows with SymbiYosys that the signal the
mutant changes equals what the clean line computes in every cycle where it is
read, which is how a register kept through reset is settled. The note
``equivalent: make eq-mutant-UNIT`` synthesizes the unit in the mutated copy
and proves that netlist equal to the clean RTL with the equivalence checker,
for a unit too large for eqy.

.. table:: Mutants per unit (``dv/mutants.tsv``)

   ======  =====  ==========  ======  ===================================================
   Unit    Rows   Equivalent  Waived  Tests
   ======  =====  ==========  ======  ===================================================
   common  8      1           0       ``tb_fn_fifo``, ``tb_fn_fp32``, ``tb_fn_arb_rr``,
                                      ``tb_fn_ram``, ``tb_fn_fp_cvt``
   regs    8      0           1       ``tb_fn_regs``, ``tb_fn_regs_sample``
   sched   12     3           0       ``tb_fn_sched``, ``tb_fn_sched_region``
   dma     14     1           1       ``tb_fn_dma``, ``tb_fn_dma_region``
   spad    5      1           0       ``tb_fn_spad``
   tensor  11     3           0       ``tb_fn_tensor``
   vec     11     2           0       ``tb_fn_vec``, ``tb_fn_vec_region``
   spec    27     3           0       ``tb_fn_spec``, ``tb_fn_spec_parallel``,
                                      ``tb_fn_spec_argmax``, ``tb_fn_spec_noise``,
                                      ``tb_fn_spec_race``, ``tb_fn_spec_tree``,
                                      ``tb_fn_spec_walk``, ``tb_fn_spec_argmax_ranked``,
                                      ``tb_fn_spec_race_tree``
   fault   3      0           0       ``tb_fn_fault``
   rot     8      1           0       ``tb_fn_rot``
   vqdec   7      1           0       ``tb_fn_vqdec``
   Total   114    16          2
   ======  =====  ==========  ======  ===================================================

Every other row, 96 in all, must be killed. M002, M021, M054 and M128 are
proved with eqy, and M018, M026, M037, M038, M046, M060, M068, M089, M092,
M096 and M118 with SymbiYosys, most of them on the clean tree, because a mutated register
that loads itself asynchronously reads as a logic loop to the proof flow. M117
is proved on the synthesized scratchpad (``make eq-mutant-fn_spad``). It runs
the loop over a bank's requests one lane past the last, whose reads of bit 21
of 21-bit vectors are x in the RTL, and synthesis builds the same netlist as
for the clean loop. An eqy proof of the whole scratchpad did not serve here,
because one lane's partition alone took 17 GB. As a check of the method, the
same proof run once on M015, which does change the scratchpad, ended in a
difference.

M118 to M128 are the rows of tree mode. They were drawn with ``--since``
from the last commit before tree mode, one draw per file, over the
controller's tree, walk, plan and commit logic, the argmax and the race, and
the region logic of the scheduler's decode, the DMA read generator and the
vector unit. M118 registers the lane offsets of a level step from ``level_d``
instead of ``level_q``. The two differ only in a cycle with a begin or a fill,
and both load the settle count, which keeps the level step from being offered
in the next cycle. The proof shows this on ``fn_spec_tree`` alone with free
inputs. M128 runs the loop over the two softmax partial indices one index too
far, and the extra pass writes an entry that does not exist. Its eqy proof
reads the parts of the vector unit as boxes, because only the top module
changes. M120 is caught because the walk testbench drives noise on the walk's
inputs in every cycle but the start, and M123 because the argmax testbench
checks the region side that each beat carries to the race.

M052 and M083 are waived. Each replaces ``x_d = x_q`` by ``x_d = x_d`` as the
default of a combinational block, which keeps the value registered at the last
edge, so no simulation can tell the two apart, and synthesis reads it as a
logic loop.

The table was not always kept by these rules, and the following rows were set
by hand. When the request stage and the prefix arbiter replaced the
scratchpad's bank arbitration, the faults of M015 and M030 lost their lines,
and new faults were written on the new lines under the same ids. M015 lets
every lane that reaches a bank steer its row, and M030 lets the arbiter take a
shared lane only while a fixed lane requests. In the same change M104 (answer
bank + 32) and M105 (loop one lane too far), both waived, left the table
although their lines remained. Their ids were used again, M104 for a fault
written by hand that keeps a read answer valid and M105 for a drawn sampling
row. The two faults came back as M116 and M117 on their old lines, and both
were proved. When the crossbar came to gate each bank's read word with a
one-hot select, M116's line (a weight lane's answer bank) was gone, and its
id was used again for a fault written by hand on the bank's answer register,
which drops the mask of read lanes, so that a lane granted a write also
takes the bank's read word as an answer.
``tb_fn_spad`` kills it. M129 and M130 were written for the lines of the
rotation unit's timing change: M129 forms a stage's phase flag from the
current count instead of the next, and M130 drops the registered carry
between the two halves of an order-m sum. M053 and M087 were moved by hand to the lines that took over
their jobs (a DMA beat counts as landed on its write report, a decompressor
tracker takes its stale bit from the abort of its own cycle), and M033 was
first drawn on a rotation line that did not build and then reused for a new
draw. Every other row that left the table did not build (M006, M011, M016,
M023, M028, M040, M043, M048, M049, M071, M073, M075, M077, M084, M085, M090)
and was replaced by a new draw.

``make mutants UNITS="sched dma"`` runs the rows of the named units
(``IDS=M036-M096`` picks rows), and ``make mutants-ci`` those of the units in
``dv/mutants_units.list``, which lists every unit. A unit is listed once all
its rows are killed, proved or waived.

Protocol models
---------------

``make model`` checks the two Murphi models of the squash protocol in
``formal/murphi`` with rumur, each within ``MODEL_TIMEOUT`` (300 s). They and
the rules taken from them are described in :doc:`uarch/squash_model`.

Open points
-----------

The following are read from the specification as stated here, and the tests
follow these readings:

* What a shadow register read returns while its value is dirty is not
  checked.
* ROTATE results are compared for the token lanes below the step's token
  count, because the specification does not say that ROTATE computes the
  other lanes the way VECTOR does.
* A context with KV_SEED_LEN S runs its prompt steps from position S on.
  Results do not depend on the step shape, so the model fills the seeded rings
  with prompt steps from position 0.
* A draft model switch shows at the ports as a draft step that reads another
  model's gamma table, so every draft model of a case has its own tables.
* The restart budget of 100 cycles after a squash holds also when the
  restarted step needs a token-history read. The only such restart is the catch-up of a pending
  draft model switch, which takes its tokens from the history window read
  ahead from the load's start ("Program switch" in the speculation
  controller's page). ``tb_fn_npu_load_restart`` places the load's completion
  up to one read latency before the squash. It does not place a load whose
  start finds the history port busy for longer than the load takes beyond one
  read latency, which can still leave the restart waiting for the window.
* HANDOFF with no MATMUL in the step hands over channel 0 in every lane.
* No top-level test makes a controller squash meet a fault at a chosen cycle,
  because that needs a draft that differs from the target at a chosen cycle.
  ``tb_fn_sched_squash_fault`` shows such a fault leaving the scheduler with
  the squashed epoch, and ``tb_fn_npu_fault_at_abort`` the same meeting with
  a host abort.
