Verification
============

The block is checked against one transaction-level reference model in Python
and a top-level SystemVerilog testbench that drives the real ports. Both are
written from :doc:`interface` and :doc:`numerics` alone. Where the RTL and the
specification disagree, the specification decides which one is fixed.

Reference model
---------------

The model lives in ``dv/model`` and uses NumPy and ml-dtypes. It executes a
step program in program order, which gives the defined result of every
well-formed program, and it is bit-exact for the integer, tensor, vector and
rotation paths.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_fp.py``
     - FP32 add and multiply with the flush and NaN rules, the compare unit,
       the total-order max, the conversions, and the reciprocal, reciprocal
       square root and exponential with their tables
   * - ``fn_isa.py``
     - 128-bit instruction encoding and decoding from the ``fn_pkg`` operand
       structs, program images and a counter balance check
   * - ``fn_machine.py``
     - LPDDR and NMS as sparse byte memories, the TB, base registers, loops,
       size operands, windows, every queued operation, the weight stream and
       draft decompression layouts, the tensor drain order, the argmax, and
       the rotation in exact integers and in float64. Decode rules: masks,
       loops, reserved bits, the VECTOR function and element type, the
       rotation settings, the TB window of every range an instruction reads
       or writes (cause 4, the rows of each VECTOR function included), and the
       counter matrix of the step in program order, which must be zero at END
       (cause 8)
   * - ``fn_regs.py``
     - the register map of the specification: offsets, which registers read
       back, every reset value and the CTX_STATUS fields, and as a script the
       reset state that the reset test reads
   * - ``fn_vector.py``
     - every vector function with its reductions
   * - ``fn_spec.py``
     - the run-level speculation controller: prompt steps, target-only,
       sequential and adaptive parallel verification, commits cut by
       MAX_TOKENS and EOS, and the draft's valid length
   * - ``fn_decoder.py``
     - the test decoders, their memory images and step programs, a float64
       NumPy decoder used as an independent check, and the race that takes
       the argmax's place in stochastic mode
   * - ``gen_case.py``
     - writes a decoding case for the testbench into a build folder

The test target has hidden size 512, 4 layers, 8 heads of 64, FFN 1,792 and a
vocabulary of 1,024 for fast runs (4,096 is supported). Its INT4 weights are
built from blocks of 256-entry codebooks of four weights, so the VQ draft can
be an exact copy of the target, or a copy with a fraction of its codebook
entries redrawn, and acceptance can be set from high to low. A second random
decoder of the same shape gives the low-acceptance draft. The down projection
reads a rotated input (m = 28 from a Paley Hadamard matrix, k = 6), and its
weights are stored rotated so the decoder computes the same function. KV
scales are static and calibrated on a float64 run.

The step program is 420 instructions. Its counters balance for every queue
pair: the last table load signals CMP once, each head's value transpose
signals ST for its key append, and each value append signals LD for the key
window load of the same head, so the append is ordered before the read.

``gen_case.py --no-rotate`` builds the target without rotation. QUANTIZE of
the SwiGLU output takes the place of TOFP16 and ROTATE ahead of the down
projection, whose weights are then stored unrotated, and the program has 416
instructions. The decoding tests ran on it until the rotation unit was built.
They now use the rotated target, which is the default.

Model checks
~~~~~~~~~~~~

``python3 -m pytest dv/model/tests`` (``make model-test``) checks the FP rules
on known IEEE cases (ties to even, flush on the exact value, zero signs,
canonical NaN, overflow, conversion edges).

``test_table_functions.py`` checks exp, rcp and rsqrt. The C model of the
vector testbench (``dv/vec/model.c``) is a second implementation of the same
fixed-point steps, written apart from ``fn_fp.py`` with its own table
generation in double and its own rounding code. The test compiles it into a
shared library and feeds both models the same inputs, which must give the same
bits. Every result is then held to the accuracy table of the vector numerics
against NumPy in float64: the ulp bound where the exact result is normal,
2^-23 relative on top of it, the exact results of the special inputs, and a
zero or 2^-126 of the right sign below the normal range. The inputs of each
function are:

* every exponent field with both signs and 64 mantissas (the ends, the table
  index edges and random ones), and a list of specials (zeros, subnormals,
  2^-126, the largest finite values, infinities, NaNs with both signs and
  several payloads, ±89 and their neighbours),
* for rcp every mantissa at exponent fields 127 and 253, for rsqrt every
  mantissa at fields 127 and 128, and for both every pattern within 2^16 of
  2^126 and within 2^12 of 2^-126 and 2^127 (both signs),
* for exp every pattern within 2^16 of the overflow threshold 88.72, the flush
  threshold -87.34, 89, 1 and 2^-24 (both signs), and every 97th pattern of
  (-89, 89) from a random start,
* 16 blocks of 2^18 random inputs, half of them random bit patterns and half
  with magnitudes spread evenly in log scale over 2^30 below 90 (exp) or
  2^127 (rcp, rsqrt).

The result of rcp depends only on the mantissa, and that of rsqrt on the
mantissa and the exponent's parity, up to a power of two. The mantissa sweeps
therefore give the worst error over every input whose result is normal, and
the figures below for rcp and rsqrt are exact. For exp we ran the C model once
over every FP32 pattern below 89 in magnitude (2,237,923,328 inputs, with a
small driver that is not kept in the repository). Its worst error was 0.629996
ulp at 8.994505 (0x410FE97E), within the bound, and every result below the
normal range or above it was as the accuracy table gives. That input is among
the specials of the sweep, so the test reaches the worst case of every
function. The same kind of run for rcp over every normal input (4,261,412,864)
gave 0.565521 ulp at the mantissa of the sweep's worst case, and a zero or
2^-126 of the right sign for every input above 2^126. For rsqrt over every
positive normal input (2,130,706,432) it gave 0.576484 ulp, again at the
mantissa of the sweep's worst case.

.. list-table:: Table functions against float64 (``make model-test``, ``test_table_functions.py``)
   :header-rows: 1

   * - Function
     - Inputs
     - Normal results
     - Worst error (ulp)
     - At
     - Bound (ulp)
   * - exp
     - 28,609,213
     - 26,910,067
     - 0.6300
     - 8.994505 (0x410FE97E)
     - 0.630
   * - rcp
     - 21,299,241
     - 12,701,866
     - 0.5655
     - 1.0235788 (0x3F8304A1)
     - 0.566
   * - rsqrt
     - 21,299,241
     - 19,024,524
     - 0.5765
     - 1.0470476 (0x3F8605A8)
     - 0.577

Python and C agreed on every input. The test also checks the tables and
constants of both models against the check values of the specification and
against the output of the table generator, ``rtl/vec/fn_vec_table_gen.py``,
which it runs into a temporary folder. ``FN_TABLE_SWEEP=quick`` takes one
pattern in 997 of the exp range and four random blocks, for quick runs.

``test_rotation.py`` checks the rotation. A scalar reading of the rotation
numerics in plain Python integers, with butterflies for the FWHT and one sum
per row of Hm, must give the model's FP32 rows bit for bit on seven settings,
among them odd orders m with random ±1 matrices. Against a float64 rotation of
the same FP16 input the model must stay 70 dB above the error:

* for every block shape with m in {1, 2, 12, 20, 28, 32} and k from 1 to 6
  that fits n = 64, 512, 1,792, 4,096, 14,336 and 16,384 in at most 255
  blocks,
* for overlaps of 0, 2, 62, 64, 66 and n at each size, three pairs of
  settings each, preferring pairs whose block sizes differ,
* for tokens of FP16 subnormals only, of ±65,504 only, and of both mixed.

Every case draws eight tokens: normal, heavy-tailed with outliers, zero,
subnormal, maximum values, maximum values mixed with subnormals, a single
value, and one whose first half is zero. Hm is a Hadamard matrix (Sylvester,
Paley I for 12 and 20, Paley II for 28) with random row and column signs. A
zero token must come out as +0 everywhere and quantize to zeros with scale 0.
The lowest figure of all cases is 90.4 dB, at n = 16,384 with an overlap of 2.
Every block size m x 2^k is even because k is at least 1, so an overlap is
always even, and 2, 62 and 66 take the place of odd overlaps next to 0, 64 and
the full one. The tests also run ROTATE through a step program, with its work
rows and scale word, and check that a length other than ROT_N, an n that is
not a multiple of 64, and passes that leave n or do not cover it fault with
cause 3 at the instruction's index. ``make model-test`` (93 tests passed,
and the overlaps of 64 and 66 skipped at n = 64) took 56 seconds of CPU time,
most of it in the table function sweeps, and six and a half minutes on a busy
machine.

``test_regs_header.py`` runs ``sw/gen_regs_header.py --check``, so the
software header must be what the generator makes of the register package, and
compares the header's offsets and CTX_STATUS field macros and the model's
``fn_regs.py`` with the register tables of :doc:`interface`, which it reads
from the text. ``test_model.py`` puts each operand of every VECTOR function so
that its rows end at TB_WIN_LIMIT, which must run, and one word further, which
must fault with cause 4 at the instruction's index, and checks the counter
matrix at END.

``gen_case.py`` runs the target-only and the speculative runs through the
model, checks that they give the same token stream, and reports the agreement
of the target-only tokens with the float64 decoder. With seed 1, a prompt of
five tokens and MAX_TOKENS 6, the six target-only tokens all agree with
float64. In sequential mode at depth 3 the exact VQ copy accepted 6 drafts and
rejected none, and the random draft accepted none and rejected 15, and both
speculative streams equal the target-only stream.

Testbench
---------

``dv/top/tb_fn_npu.sv`` instantiates ``fn_npu`` with the LPDDR and NMS models
and the host model. A run picks its test with ``+test=NAME``. Every run has a
cycle watchdog and ends with ``PASS tb_fn_npu`` or ``FAIL tb_fn_npu``.

The five top-level testbenches (``tb_fn_npu``, ``tb_fn_npu_abort``,
``tb_fn_npu_perf``, ``tb_fn_npu_rot`` and ``tb_fn_npu_spec``) share one
harness, ``dv/top/npu_tb_harness.svh``, included in the body of each: the clock
and reset, ``fn_npu`` with the memory models and the port monitor on its ports,
the host, the watchdog, the set-up before the first test step
(``start_host``) and the verdict (``end_test``). Their file lists start with
``dv/top/npu_tb_harness.f``, the design and the models. A change of a port or a
model is made there once.

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - ``fn_lpddr_model``
     - two read ports and one write port, sparse memory, latency of 154 cycles
       spread by 40, write responses after 60, refresh windows without
       responses, random backpressure on every channel (10%), SLVERR and
       DECERR by address range or probability, responses out of order across
       IDs with interleaved beats, writes applied at burst completion or, as
       an option, at the B handshake, bursts of an address range held without
       read data or write response until the range is released, and protocol
       checks
   * - ``fn_nms_model``
     - the same for the 512-bit read-only store, with latency drawn evenly
       from 32 to 256 cycles, errors on the next bursts accepted as well as by
       address range, the next bursts or an address range held without read
       data until released, and a per-word count of beats read
   * - ``fn_mem_pkg``
     - the read-response queue (latency, holds, reordering and interleaving)
       and the error and hold rules, shared by both memory models, with a log
       of every burst that got an error response
   * - ``fn_host_pkg``
     - register reads and writes with response checks, random response
       backpressure, polling and interrupt service, one access at a time, and
       the CTX_STATUS read after every END and squash done (see `Invariant
       monitors`_)
   * - ``fn_sched_drain_events.sv``
     - bound into ``fn_sched`` in every top-level testbench: posts each END
       and squash done of a context to the host model and notes when the
       context's queues hold work
   * - ``fn_regs_dpi.c``
     - looks register offsets up in the software header, so the testbench
       checks the header against the specification

The memory models check every burst: INCR, AxSIZE of the bus width, at most
16 beats, aligned, within 4 KB, AxCACHE 4'b0011, AxPROT 0, no ID reused while
outstanding on its port, at most 16 bursts outstanding, WLAST on the last beat
only, stable payload while valid waits, and every valid and ready low during
reset.

Invariant monitors
~~~~~~~~~~~~~~~~~~

``dv/top/fn_npu_monitor.sv`` watches the ports of ``fn_npu`` and is
instantiated in every top-level testbench (``tb_fn_npu``, ``tb_fn_npu_abort``,
``tb_fn_npu_perf`` and ``tb_fn_npu_spec``). It sees the AXI ports and the
register reads that the testbench makes, and nothing inside the block. A
decoding case tells it the expected token stream and, for the target and each
draft model, the addresses of the gamma, rope and embedding tables and of the
KV rings (``monitor.txt`` in the case folder). Every violation is counted and
fails the test, and each kind is printed a few times.

The KV check follows each step at the ports. A step begins when its context
first asks for its model's gamma table. Its positions P to P + n - 1 are the
rows of its rope GATHER (one 256-byte row per position), and the token of a
one-token step is the row of its embedding GATHER. Every append W beat gives
the ring slots it writes the position and step that wrote them. For example, a
verify of [c, d1, d2] at Lt = 40 that commits 42 (d1 accepted, d2 rejected)
rejects the target's entry at 42, and a draft step at 42 whose token is d2
rejects the draft's entries from 42 on. An entry is rejected from the commit
that shows it wrong until it is written again by a step that starts at or below
it, so a step already running keeps reading what it wrote.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Monitor
   * - The speculative token stream equals target-only decoding.
     - Every token-history entry is compared with the model's target-only
       stream as its W beat passes. Prompt entries are never written, and no
       history write starts while a target data write has no response. At done
       the testbench compares the history region with the expected image.
   * - No rejected KV entry is read.
     - Every LPDDR read of a ring is checked against the reading step. A
       position must lie in the window [max(F, P - W + 1), P + n). A position
       below P must still hold that position and must not have been rejected
       before the step began. A position from P on must be the step's own
       append, and its write must have had its response. A K beat must hold
       at least one window position, and its other bytes are free. A V row
       must be a window position. A step that runs another draft model's
       tables is a model switch, which empties that model's rings and must
       start at F = max(0, Lt - W).
   * - A squash never lets a write of discarded work land after the restart.
     - Every data write of a step has its response before the same context's
       next step asks for its first data.
   * - Every well-formed program returns all counters to zero.
     - The host model reads CTX_STATUS of the context after every END and
       every squash done, ahead of any other register access, and fails when
       bits 18 to 22 are not all set, that is when a counter is non-zero or a
       queue holds work. The events come from ``fn_sched_drain_events``,
       bound into the scheduler, so every top-level testbench
       (``tb_fn_npu``, ``tb_fn_npu_abort``, ``tb_fn_npu_perf``,
       ``tb_fn_npu_rot`` and ``tb_fn_npu_spec``) makes the check, and each
       run prints how many reads were judged. A read is not judged when the
       context's next step had already written a queue, or the context had a
       newer event, by the cycle after the read was taken, because CTX_STATUS
       then shows the next step (see "Drain status" in :doc:`interface`).
       The scheduler asserts the same in the cycle of each END report and
       squash done. With the counter clear at squash done taken out of
       ``fn_sched_ctrl``, ``tb_fn_npu_drain_after_abort`` failed on the
       host's read after the squash done (CTX_STATUS 0x007B0101, drained 0,
       queues empty) and on that assertion, while
       ``tb_fn_npu_sq06_abort_after_launch``, ``tb_fn_npu_sq09_issue_sweep``
       and ``tb_fn_npu_nms_slverr_prompt`` still passed: their aborts never
       met a non-zero counter. A counter out of step at END also faults with
       cause 8, and one that overflows with cause 7, so the monitor reads
       every FAULT_INFO response on the register port and fails on those
       causes.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Runs
   * - ``tb_fn_lpddr_model``
     - the memory models themselves: random bursts on every port with
       backpressure, refresh and reordering against a shadow memory, SLVERR
       ranges, the minimum latency and write application at B, and on the
       NMS port errors on chosen bursts, a held burst passed by a later one
       and returned only after its release, and a held address range
     - yes
   * - ``tb_fn_npu_regs``
     - header offsets against the specification, reset values, read and
       write of every global RW register, SLVERR for unmapped addresses,
       read-only registers, partial strobes and out-of-range values with no
       change, write-only registers reading zero, a write and a read in one
       cycle, an arm taken at once while idle with its interrupt and RW1C
       clear, and SLVERR on shadow writes and ARM while a program arm is
       pending while direct registers and the other context stay writable
     - yes
   * - ``tb_fn_npu_reset``
     - four resets asserted between edges in mid-traffic, every valid, ready
       and interrupt output low during reset, a register read presented as
       reset is released and taken on the third rising edge, and reset values
       afterwards
     - yes
   * - ``tb_fn_npu_reset_state``
     - every flop of ``fn_npu`` started at a random value (``random-init``,
       seeds 1 to 3), every valid and ready output low while reset is held,
       no AXI request and no interrupt from the release until the decoding
       case is set up (64 quiet cycles, then the register reads), every
       register of both banks (230) read back at its reset value from
       ``fn_regs.py``, then target-only decoding of a five-token prompt and
       two generated tokens of the seed's own model, checked as in
       ``tb_fn_npu_decode``
     - yes
   * - ``tb_fn_npu_perf_verify_layer``
     - one 8-token step of a 1,024 x 4,096 W4 layer with the memory at 154
       cycles and 10% backpressure, output bit-exact against the model, MAC
       busy of at least 85% over the layer (see `MAC busy`_)
     - yes
   * - ``tb_fn_npu_abort_host_draft``
     - CTX_ABORT of the draft while both contexts move data in sequential mode,
       with the target's stores, tokens, epoch and FAULT_INFO unchanged,
       FAULT_INFO of the draft cause 13 with epoch 0, CTX_STATUS epoch 1, the
       relaunch reading from the newly armed bases and LAST_RESTART at most 100
     - yes
   * - ``tb_fn_npu_abort_host_target``
     - the same with the target aborted while the draft runs
     - yes
   * - ``tb_fn_npu_axi_slverr_draft``
     - SLVERR on a draft read burst while the target runs, giving cause 10, its
       epoch and FAULT_ADDR for the draft alone, a relaunch with RETRY_BUDGET 1
       and a run that finishes with every token and store correct
     - yes
   * - ``tb_fn_npu_axi_decerr_target``
     - the same with DECERR (cause 11) on a target burst while the draft runs
     - yes
   * - ``tb_fn_npu_retry_park``
     - SLVERR on the draft with RETRY_BUDGET 0, which parks it (STATUS,
       CTX_STATUS, IRQ bits 2 and 4) with no draft read afterwards, and the run
       finishes target-only
     - yes
   * - ``tb_fn_npu_sq01_epoch_alias``
     - SQ-01 with the 8-bit epoch. A target read is held over 255 host aborts, a
       256th abort wraps the epoch to the held read's value, and the old data is
       released while the restarted load is held. No store may come before that
       load returns.
     - yes
   * - ``tb_fn_npu_sq02_write_drain``
     - SQ-02. A store's B is held for 200 cycles after the abort, the context
       stays out of the running state meanwhile, the restarted step reads only
       after that B and LAST_RESTART is at most 100.
     - yes
   * - ``tb_fn_npu_sq03_stale_error``
     - SQ-03 and R6. An SLVERR of the aborted epoch released after the restart
       records no fault and moves no epoch.
     - yes
   * - ``tb_fn_npu_sq03_merge``
     - SQ-03. An SLVERR released 0 to 7 cycles after a CTX_ABORT write is taken
       gives exactly one epoch step, recorded as cause 10 or 13 of the old
       epoch.
     - yes
   * - ``tb_fn_npu_sq04_prog_load``
     - SQ-04, S5 and R7. A draft program is armed while the draft runs and its
       second fetch burst is held across a host abort. The relaunch runs the old
       bank, and the new program runs once the load completes and the bank
       switches.
     - yes
   * - ``tb_fn_npu_sq04_prog_load_error``
     - SQ-04 with SLVERR on a fetch burst of that load, which must record cause
       10 against the program base for the draft without aborting it, and clear
       the pending bit without activating the set, every later launch using the
       old bank
     - yes
   * - ``tb_fn_npu_sq05_store_load``
     - SQ-05 and S2. With writes applied at B and B delayed by 300 cycles, a
       LOAD2D that waits on a STORE2D of the same words reads only after the B
       and gets the new data, and no history write comes while a target store is
       unanswered.
     - yes
   * - ``tb_fn_npu_sq05_store_slverr``
     - SQ-05 and R6. SLVERR on the second store faults the target with cause 10
       and the burst's address, and the step commits only after its rerun.
     - yes
   * - ``tb_fn_npu_sq06_abort_after_launch``
     - SQ-06. A second host abort 0 to 23 cycles after the relaunch is seen
       running gives one epoch step per abort and no later fault.
     - yes
   * - ``tb_fn_npu_sq07_old_completions``
     - SQ-07. The data of both loads of an aborted step is released while the
       restarted loads are held, and no store runs on it.
     - yes
   * - ``tb_fn_npu_sq08_store_outstanding``
     - SQ-08, as SQ-02 with the held store signalling a later load
     - yes
   * - ``tb_fn_npu_sq09_issue_sweep``
     - SQ-09. Host aborts 0 to 47 cycles after a step's load data, across the
       CMP and ST issue, each give one epoch step and a clean restart.
     - yes
   * - ``tb_fn_npu_sq10_abort_at_end``
     - SQ-10. Host aborts from 6 cycles before to 9 cycles after the release of
       the last store's B, with each history entry committed exactly once.
     - yes
   * - ``tb_fn_npu_wdog_wait_counter``
     - a LOAD2D waiting on an ST counter that is never signalled, with
       WDOG_LIMIT 400, faults with cause 9 between 390 and 440 cycles after the
       last port activity and parks with RETRY_BUDGET 0
     - yes
   * - ``tb_fn_npu_wdog_no_complete``
     - the same with the load's read data held
     - yes
   * - ``tb_fn_npu_abort_reg_access``
     - register reads and writes back to back through twelve host aborts at
       shifted phases, a relaunch after each, and a START right after an abort
       of the idle target ends
     - yes
   * - ``tb_fn_npu_drain_after_abort``
     - a store that signals a load which waits behind a held load, so
       ``cnt[ST][LD]`` stays 1: CTX_STATUS must show the context running and
       not drained with only DWL empty, and after a host abort the host
       model's drain read at squash done must find every counter zero and
       every queue empty. The relaunch must finish the run.
     - yes
   * - ``tb_fn_npu_fault_at_abort``
     - a draft program of 150 NOPs and an illegal opcode, so every draft step
       faults with cause 1 at index 150 and is relaunched. Every second step
       gets a CTX_ABORT timed so that the scheduler starts the abort from
       three cycles before to three cycles after the fault leaves decode.
       FAULT_INFO must hold the illegal opcode when the fault reached the
       fault unit no later than the host abort, and cause 13 otherwise, with
       the step's epoch, IRQ bit 2 and ``irq_o`` must be set, the abort must
       end with one epoch step, and the step after it must fault again at
       index 150 with the next epoch.
     - yes
   * - ``tb_fn_npu_decode``
     - target-only decoding of the rotated target, a five-token prompt and
       three generated tokens: the token stream, the TB tensors of every step
       and the KV rings against the model, the order of every commit,
       COMMITTED, GENERATED and STATUS at done, no fault recorded
     - yes
   * - ``tb_fn_npu_decode_kv64``
     - the same with KV_CAP_LOG2 6 (W = 48), a 64-token prompt in eight steps
       of eight and two generated tokens, so the later prompt steps read
       windows of C - 9 slots and the last step appends into slot 0 and reads
       a window that wraps the ring
     - yes
   * - ``tb_fn_npu_decode_long``
     - the decode test with 40 generated tokens
     - ``make test-long``
   * - ``tb_fn_npu_decode_long_kv64``
     - 40 generated tokens after a 30-token prompt at KV_CAP_LOG2 6, so the
       windows slide from position 48 on and the ring wraps at 64
     - ``make test-long``
   * - ``tb_fn_npu_limit_depth7``
     - adaptive parallel decoding at draft depth 7 with the VQ copy of a
       two-layer target of hidden size 128, so each verify covers eight
       positions (see `Limit sizes`_)
     - ``make test-long``
   * - ``tb_fn_npu_limit_argmax_131072``
     - the same with a 131,072-token LM head on a one-layer model of hidden
       size 128, so every verify takes eight argmaxes over the full vocabulary
     - ``make test-long``
   * - ``tb_fn_npu_limit_kv8192``
     - target-only decoding at KV_CAP_LOG2 13 from a KV_SEED_LEN of 8,188, so
       the prompt step appends across the wrap and every window holds 8,176 to
       8,183 positions
     - ``make test-long``
   * - ``tb_fn_npu_limit_ffn_slices``
     - target-only decoding of a one-layer model with a 14,336-channel FFN,
       whose gate and up projections run in four slices of 3,584 channels
     - ``make test-long``
   * - ``tb_fn_npu_limit_rotate_14336``
     - one ROTATE of 14,336 channels (2^9 x 28) in two overlapping passes,
       checked as ``tb_fn_npu_rotate_full``
     - ``make test-long``
   * - ``tb_fn_npu_rotate_overlap``
     - three prompt steps of eight tokens rotated with an upper pass of 11
       blocks of 2^3 x 12 and a lower pass of 2 blocks of 2^5 x 20 over n =
       1,792, whose overlap (channels 512 to 1,055) cuts a block of each: INT8
       rows, scale word and work rows against the model, and the work rows at
       least 70 dB above the error of a float64 rotation (see `Rotation runs`_)
     - yes
   * - ``tb_fn_npu_rotate_overlap_m5``
     - the same with 3 blocks of 2^6 x 5 and 3 blocks of 2^5 x 12, so the
       overlap is one upper block and cuts the first lower block, with a random
       ±1 matrix of order 5
     - yes
   * - ``tb_fn_npu_rotate_busy``
     - three prompt steps of 1,792 channels rotated with 14 blocks of
       2^6 x 2, whose order-m stage turns out two rows a cycle, while a
       LOAD2D of 10,240 words behind the GATHER writes the same TB banks.
       The INT8 rows and scales and the last 256 loaded words are checked
       against the model, and the rotation unit's writes must have been held
       back at the scratchpad at least once.
     - yes
   * - ``tb_fn_npu_rotate_full``
     - one ROTATE of n = 16,384, written as ROT_N = 0, with 12 blocks of 2^6
       x 20 and 2 blocks of 2^5 x 28 overlapping over channels 14,592 to
       15,359, checked like the overlap tests on the eight kinds of token
     - yes
   * - ``tb_fn_npu_rotate_arm``
     - rotation settings of the target armed while a draft step is held and
       again while the target is held between two ROTATEs of one step, in a
       sequential run: pending and SLVERR on a shadow write while held, read
       back of the written values, still pending while the draft runs its next
       step, arm taken with its interrupt, and every ROTATE of either context
       against the model with the settings of its step
     - yes
   * - ``tb_fn_npu_rotate_fault``
     - six ROTATEs that decode must refuse (length above and below ROT_N,
       passes that do not cover n, an upper and a lower pass past n, and n =
       1,800), each a run from reset that must fault the target with cause 3,
       epoch 0 and the ROTATE's index in FAULT_ADDR, park it, write no output
       and end on STOP, then a legal ROTATE with its output checked
     - yes
   * - ``tb_fn_npu_window_unused_operand``
     - a VECTOR COPY whose unused ``src_b`` of 0 lies below TB_WIN_BASE,
       followed by a ROTATE, which must run without a fault
     - yes
   * - ``tb_fn_npu_vector_window``
     - sequential decoding with the exact VQ copy, whose draft program has a
       VECTOR SCALE of the 512 hidden rows behind its first MATMUL with
       ``dest`` eight words below the draft's TB_WIN_LIMIT
       (``gen_case.py --bad-vector``). With RETRY_BUDGET 1 the draft must
       fault at decode with cause 4 and the index the model gives, in epoch
       0 and again in epoch 1, and be parked, with no draft read afterwards.
       The target must decode on as in target-only decoding: the token
       stream, the TB tensors of every step, the KV rings, no target fault
       and its epoch 0.
     - yes
   * - ``tb_fn_npu_perf_draft_layer``
     - a 1,024 x 1,024 draft layer (G = 32, span 2^7) decompressed in a step
       of eight tokens and in one of one token, at 90% or more of 128 weights
       per cycle, with every codebook and index word read exactly once per
       step and the outputs against the model (see `Decompression rate`_)
     - yes
   * - ``tb_fn_npu_perf_draft_layer_span1024``
     - the same with a span of 2^10 and another data seed
     - yes
   * - ``tb_fn_npu_decode_seq_vq``
     - sequential decoding at depth 3 with the exact VQ copy of the target, a
       five-token prompt and six generated tokens: the token stream against
       target-only decoding, the target's tensors and KV rings, the
       rejected-entry monitor, and ACCEPTED, REJECTED, SQUASHES and STEPS
       against the run model
     - yes
   * - ``tb_fn_npu_decode_seq_random``
     - the same with the random draft and three generated tokens
     - yes
   * - decode, parallel
     - adaptive parallel mode with the random draft (low acceptance) and the
       exact VQ copy (long all-accept runs that wrap a 128-slot KV ring)
     - waits for the datapath
   * - decode, sequential
     - the same with the VQ draft at depth 3, plus the rejected-entry monitor
     - waits for the datapath
   * - ``tb_fn_npu_parallel_vq``
     - adaptive parallel decoding with the exact VQ copy at depth 3, five
       tokens after a five-token prompt: the token stream against target-only
       decoding, no draft rejected, the port monitors
     - yes
   * - ``tb_fn_npu_parallel_random``
     - the same with the random draft at depth 2: rejections at position 0,
       squashes, LAST_RESTART of every squash at most 100
     - yes
   * - ``tb_fn_npu_parallel_wrap_kv64``
     - the exact VQ copy with KV_CAP_LOG2 6 and the rings of both contexts
       seeded to position 57, so all-accept runs at depth 3 carry both
       contexts past position 64 and wrap the ring
     - yes
   * - ``tb_fn_npu_reject0_inflight``
     - the random draft at depth 2, seeds 1 to 3. When each verify starts, the
       write responses of the draft's value append of its last head (every
       layer) and the NMS data of the attention output matrices of the layers
       it has not appended yet are held. The draft's attention then waits for
       that append with the DLOAD of the output matrix issued behind it, and
       its MATMUL waits in the CMP queue, so the verify runs on. In the cycle
       of the squash request that the verify's commit gives, at least one NMS
       burst and one LPDDR write of the draft must be outstanding at the
       ports (``cp_reject_pos0_inflight``). For each such squash: the verify
       kept no draft token and the restarted step is at its position + 1; no
       AW or W of the squashed step after the restarted step's first issue;
       the restarted step takes the committed token, its appends are the
       model's bytes for that position and the next draft step takes the
       model's draft token, so it used no codebook entry written before the
       squash, whose held data only returns once it has begun; it asks for
       data at most 100 cycles after the last write response, and
       LAST_RESTART is at most 100. The token stream against target-only
       decoding.
     - yes
   * - ``tb_fn_npu_restart_target``
     - the random draft at depth 2 (case seed 2). From the response of the
       target's last append in each verify, the write responses of the
       draft's value appends of head 0 are held until the draft is seen
       squashing. The restarted draft step asks for its first data at most
       100 cycles after the last write response of the squashed step, and
       LAST_RESTART is at most 100.
     - yes
   * - ``tb_fn_npu_axi_error_draft_read``
     - SLVERR on one draft NMS read while the target verifies: cause 10 for
       the draft alone, the token stream unchanged, no fault of the target
     - yes
   * - ``tb_fn_npu_axi_error_draft_write``
     - the same with SLVERR on a draft KV append
     - yes
   * - ``tb_fn_npu_axi_error_target_read``
     - SLVERR on a target weight read while the draft runs a step: cause 10
       for the target alone, its relaunch, no fault of the draft
     - yes
   * - ``tb_fn_npu_random_changes``
     - mode (target-only, sequential, adaptive parallel), depth 1 to 7 and
       draft model (the VQ copy or the random draft, program, KV base and
       sizes armed together) changed at random between steps, from right
       after START on, with SLVERR injected on both contexts, against
       target-only decoding, the window floor of every switch and the model's
       appends of every draft step fed from the history alone. Seeds 1 to 3
       in ``make test``, seeds 4 to 13 as ``tb_fn_npu_random_changes_more``
       in ``make test-long``.
     - yes
   * - ``tb_fn_npu_switch_first_launch``
     - a switch from the random draft to the VQ copy (program, KV base and
       sizes) armed after START at a set distance from the draft's first
       launch: 16 cycles before it, the cycle before it (the load starts in
       the launch cycle), one cycle after it (in the step start, the meeting
       point of ARM and a step start) and in the launch cycle itself, each a
       run from reset. The distance is found with the memory model's random
       timing off until the launch and corrected over a few tries. In each
       run the first draft step runs the old program while the new one
       loads and the next draft step the new one, without a fault. The last
       run goes to the end: the token stream against target-only decoding, a
       model switch at the ports, and the appends of every draft step fed
       from the history against the model.
     - yes
   * - ``tb_fn_npu_reg_write_layer``
     - LSIZE0, KV_BASE and ROT_N of the target armed after the third layer of
       a step has stored: the size changes at one layer marker of that step or
       at the next step start, the base at the next step start, pending holds
       until then and refuses shadow writes. Then a draft program, LSIZE0 and
       KV_BASE armed together while the target runs: every draft step is
       wholly the old or wholly the new model.
     - yes
   * - ``tb_fn_npu_depth_zero``
     - adaptive parallel decoding with the VQ copy at depth 3, nine tokens,
       with RUN_CFG written every 3,000 to 30,000 cycles with a draft depth
       of 0, in adaptive parallel and in sequential mode. Each write must get
       SLVERR and leave RUN_CFG as it was, and every verify after the first
       token must carry four tokens, with the token stream as in
       target-only decoding.
     - yes
   * - context abort
     - CTX_ABORT of the draft while the target verifies, then a launch right
       after, with the token stream unchanged and FAULT_INFO cause 13
     - waits for the datapath
   * - ``tb_fn_npu_nms_slverr_verify``
     - adaptive parallel decoding with the exact VQ copy, SLVERR on an NMS
       burst of the draft while a target verify is in flight, RETRY_BUDGET 1: the token stream against target-only decoding, FAULT_INFO cause 10
       and FAULT_ADDR of the failing burst for the draft alone, IRQ bit 2 and
       never bits 1, 3 or 4, the draft's later NMS reads, no fault of the
       target and its epoch unchanged
     - yes
   * - ``tb_fn_npu_nms_decerr_verify_park``
     - the same with DECERR (cause 11) and RETRY_BUDGET 0: the draft is parked
       (STATUS, CTX_STATUS, IRQ bit 4), reads nothing afterwards, and every
       later commit holds one token
     - yes
   * - ``tb_fn_npu_nms_slverr_prompt``
     - sequential decoding with SLVERR during the prompt, where the draft's
       prompt step overlaps the target's, and a relaunch
     - yes
   * - ``tb_fn_npu_nms_decerr_prompt_park``
     - the same with DECERR and a park, after which the run is target-only and
       ACCEPTED and REJECTED stay zero
     - yes
   * - ``tb_fn_npu_stoch_*``
     - stochastic mode in target-only, sequential and adaptive parallel
       decoding, with run setting writes, faults, retries, draft model
       switches and the LM head's timing (see `Stochastic runs`_)
     - yes

Their inputs are generated at test time from fixed seeds by ``gen_case.py``
into the build folder. The testbench calls it at the start of the run with the
options of the ``+case_args`` plusarg, commas standing for spaces. Runs too
long for CI are listed in ``dv/tests_long.list`` and run by ``make
test-long``.

Decoding checks
~~~~~~~~~~~~~~~

Besides the token stream, a decoding run is compared with the model inside the
block. The testbench follows the TB through every write that the scratchpad
accepts, and at the END of each target step it compares the token lanes below
n of these regions with the model's TB after the same step: ``x``, ``qkv``,
``k8``, ``v8``, ``scores``, ``p8``, ``attn``, ``aq``, ``o``, ``gu``, ``h``,
``hq``, ``d`` and ``xq`` of the TB map in ``fn_decoder.py``, with the scale
words of the quantized ones, and for the rotated target also ``h16`` and
``work``, the FP16 input of ROTATE and the FP32 rows it leaves in work. Score
and probability rows are compared over the window only. At done every ring
slot that holds one of the last C committed positions is compared byte for
byte. Every token commit (a change of GENERATED) must come after an END of the
target and after the OKAY of the history write that holds the committed token.

The decoding tests start ``fn_npu`` from a random state, as silicon does. The
TB words of the don't-care lanes are read before they are ever written, and
from the simulator's unknown start they would carry X into the FP units and
trip their known-value assertions.

The memory model runs at its defaults in these tests: 154 cycles of latency
spread by 40, refresh windows of 30 cycles every 1,498, and 10% backpressure
on every channel. A step streams about 10 MB of weights, so every step takes
about 200,000 cycles whatever its token count. The NMS model draws latencies
from 32 to 256 cycles with 10% backpressure, and a draft step, which
decompresses about 15.7 million weights, takes at least 123,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Steps
     - Cycles
     - Run time
   * - ``tb_fn_npu_decode``
     - 3
     - 664,497
     - 249 s
   * - ``tb_fn_npu_decode_kv64``
     - 9
     - 2,041,191
     - 782 s
   * - ``tb_fn_npu_decode_long``
     - 40
     - 8,921,615
     - 1,446 s
   * - ``tb_fn_npu_decode_long_kv64``
     - 43
     - 9,770,905
     - 1,823 s
   * - ``tb_fn_npu_decode_seq_vq``
     - 3 (and 8 of the draft)
     - 2,322,306
     - 367 s
   * - ``tb_fn_npu_decode_seq_random``
     - 3 (and 7 of the draft)
     - 2,101,264
     - 295 s

The rotated target adds four ROTATEs to a step, which take the step from
about 200,000 to 222,000 cycles. These runs were made while the machine was
busy with other simulations, so their run times are about twice those of a
quiet machine, and ``tb_fn_npu_decode_kv64`` then exceeds the ten minutes of
a test run.

The run times include about 45 s of case generation for the CI tests and about
four minutes for the long ones, where the model takes some 6 s per target step.
The simulator itself runs ``fn_npu`` at about 17,000 cycles per second on one
thread while the machine is quiet, and at half that when it is busy. On a
quiet machine ``make test-long`` took 14.5 minutes for both long tests of the
unrotated target in parallel.

The rotated target agrees with the float64 decoder on the first 25 of the 40
tokens of ``tb_fn_npu_decode_long`` and on the first 10 of
``tb_fn_npu_decode_long_kv64``, where the unrotated target agreed on the first
4 and 21. After the first difference the two decoders
continue from different histories, so later tokens are not compared.

At done the testbench also reads ACCEPTED, REJECTED, SQUASHES and STEPS and
compares them with the run model where it gives them, which is in
target-only and sequential runs. In adaptive parallel mode they depend on
timing and are only printed, with the acceptance rate.

The sequential tests run the rotated target and pass. The exact VQ copy has
all 6 drafts accepted and the random draft all 6 rejected, and ACCEPTED,
REJECTED, SQUASHES (0) and STEPS (11 and 10) agree with the run model. They
failed at first because decode held the unused ``src_b`` of the draft's first
TRANSPOSE (zero) to the draft's TB window, which starts at word 16,384, and
faulted the draft with cause 4. ``tb_fn_npu_window_unused_operand`` now checks
that rule on its own.

Draft read errors
~~~~~~~~~~~~~~~~~

``+test=nms_error`` runs a decoding case with the exact VQ copy and puts
SLVERR or DECERR (``+error_resp``) on one NMS burst of the draft. The
testbench counts the NMS bursts accepted while a target step is in flight,
from its first data read to its END, either before the first commit
(``+error_phase=prompt``, where the draft's prompt step overlaps the
target's) or after it (``verify``), and asks the NMS model to fail the next
burst once 300 have passed. The two contexts take the tensor engine in turns,
whole MATMULs at a time, so within such a step the target's reads and the
draft's NMS reads mostly alternate. RETRY_BUDGET of
context 1 is set by ``+retry_budget`` before START. The checks are the token
stream against target-only decoding, the draft's FAULT_INFO, FAULT_ADDR and
epoch against the failing burst, the target's FAULT_INFO and epoch unchanged,
the interrupts, and either the draft's NMS reads after its relaunch or, when
it is parked, STATUS and CTX_STATUS, no draft read at all afterwards, and one
token in every commit after the verify in flight. The exact copy never has a
token rejected, so REJECTED must be zero. The other counts depend on how long
the run stays target-only while the draft is faulted, and are only printed,
except that a draft parked in the prompt never drafts, so ACCEPTED must be
zero.

The four tests pass since decode leaves unused operands out of the window
check. In both prompt-phase tests the 300th burst came at cycle 59,978 at NMS
address 0x01041C00 and the fault interrupt 249 cycles later. FAULT_INFO held
cause 10 (SLVERR) or 11 (DECERR) with epoch 0, FAULT_ADDR the burst's
address, and CTX_STATUS epoch 1. With RETRY_BUDGET 1 the draft ran again and
read 19,200 more NMS bursts, and the run accepted 3 drafts. With RETRY_BUDGET
0 the draft was parked (IRQ bits 0, 2, 4 and 5 seen), read nothing more, and
the four commits after the park held one token each. The verify-phase tests
run in adaptive parallel mode. The 300th
burst in a verify came at cycle 985,765 and the fault interrupt 134 cycles
later, with epoch 0 and CTX_STATUS epoch 1 as before. With RETRY_BUDGET 1 the
draft read 29,040 more NMS bursts and the run accepted 6 drafts (2,504,418
cycles). With RETRY_BUDGET 0 the verify in flight committed its tokens, the
next commit held one, and the run accepted 3 drafts (1,368,929 cycles).

VECTOR rows and the TB window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``+test=vector_window`` runs a sequential decoding case whose draft program
carries, behind its first MATMUL (index 11), a VECTOR SCALE of the 512 hidden
rows with ``dest`` eight words below the draft's TB_WIN_LIMIT. Only the first
eight rows lie in the window, so before the check covered every row decode let
the instruction run and its rows land past the draft's window. The model runs
the draft's prompt step and gives cause 4 at index 11, which ``expect.txt``
carries as ``fault 1 4 11``, and the case's tensors are those of target-only
decoding, because a draft that faults at decode never drafts. With
RETRY_BUDGET 1 the draft faulted at cycle 1,446 in epoch 0 (FAULT_INFO
0x80000004, FAULT_ADDR 11) and again 30 cycles later in epoch 1 (0x80000104),
and was parked. The target decoded its three tokens as in target-only
decoding with all 37,857 tensor words of its three steps equal to the model,
the KV rings equal, no target fault and its epoch 0, and the parked draft read
nothing more (664,150 cycles, seed 1).

Reset from a random state
~~~~~~~~~~~~~~~~~~~~~~~~~

``+test=reset_state`` runs with ``random-init=fn_npu``, so every flop of the
block starts from a value drawn from the seed, and the testbench's check of
every valid, ready and interrupt output applies while reset is held. After the
release the host waits 64 cycles and then reads all 230 registers of the
reset list that ``dv/model/fn_regs.py`` writes from the register map, while
no manager may raise a valid and the interrupt must stay low. Every register
must read exactly its reset value, 0x007C0000 for CTX_STATUS. The run then
decodes a five-token prompt and two generated tokens of the seed's own target
model, with the checks of ``tb_fn_npu_decode``. Seed 1 read every register at
its reset value over 785 quiet cycles and decoded both tokens with every
tensor equal to the model.

MAC busy
~~~~~~~~

``dv/top/tb_fn_npu_perf.sv`` runs the verify layer of the MAC busy
requirement through the top level. At the start of the run it calls
``gen_layer_case.py``, which draws INT8 activations for eight tokens, a
1,024 x 4,096 INT4 matrix and its FP16 group-128 scales from the seed, and
writes the memory image, the register writes and the expected results into
the test's build folder. The step program has six instructions: LOAD2D of the
4,096 activation rows and the scale word, WLOAD of the 67,584-word stream, one
MATMUL with stream scales into the TB, STORE2D of the 1,024 FP32 rows, HANDOFF
and END. With PROMPT_LEN 8 and MAX_TOKENS 1 the run is exactly one prompt
step. The memory model runs at its default latency of 154 cycles (400 ns)
spread by 40, with 10% backpressure on every channel and no refresh.

The stored rows must equal the model bit for bit, the history must hold the
token the run model commits, and MAC_BUSY must be 32,768 (one cycle for each
input channel of each of the eight tiles). Both figures divide MAC_BUSY by a
cycle count, and the test fails when the layer figure is below 0.85.

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles counted
     - Seed 1
   * - ``mac_busy_verify_layer``
     - From the first weight-stream burst accepted on either read port to the
       first output-store burst accepted on the write port. The store waits
       for the MATMUL to complete, so the window holds every MAC cycle, the
       memory latency at the start and the final drain.
     - 0.857 (38,216 cycles)
   * - ``mac_busy_run``
     - CYCLES, from START to the end of the run. This adds the activation
       load (about 620 cycles ahead of the first weight burst), the output
       store, HANDOFF, END and the commit.
     - 0.817 (40,121 cycles)

Seeds 2 and 3 gave 0.859 and 0.854 over the layer. While the stream flows
each read port carries 28.5 B per cycle of the 28.8 B that the memory offers
with 10% R backpressure, keeps 15.8 of its 16 bursts outstanding on average
and never holds R ready low. The layer is therefore limited by read bandwidth,
as the budget in :doc:`microarchitecture` expects. The test prints these port
figures as ``MEASURE`` lines.

Rotation runs
~~~~~~~~~~~~~

``dv/top/tb_fn_npu_rot.sv`` runs the ROTATE tests through the ports alone. At
the start of the run it calls ``gen_rotate_case.py`` with the options of
``+case_args``, which writes the memory image, the register writes, the
expected store words and, for the armed test, the reads to hold and the
settings to arm. Every program stores its ROTATE output (and the work rows
where they are checked) to LPDDR. The testbench counts the writes of each
word, so the j-th write of a word is compared with the model's j-th step of
the context that owns it.

The overlap tests gather a token row of 1,792 FP16 values per position and
transpose them into channel rows, so each of the 24 tokens of three prompt
steps is different: the eight kinds of the model checks, drawn anew for every
step. For every token the testbench sums the square of the float64 rotation
and of its difference from the FP32 work rows, and fails when the ratio is
below 70 dB. It prints the lowest figure as ``MEASURE rotation_db_worst``.
The work rows equal the model bit for bit, so the figure is the model's. The
full-size test loads 16,384 channel rows of the eight kinds with LOAD2D and
runs one prompt step, with the whole TB as its window.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Lowest figure
     - Cycles
   * - ``tb_fn_npu_rotate_overlap``
     - 1
     - 104.32 dB
     - 29,830
   * - ``tb_fn_npu_rotate_overlap_m5``
     - 2
     - 104.31 dB
     - 26,499
   * - ``tb_fn_npu_rotate_full``
     - 1
     - 101.94 dB
     - 79,607

The armed test runs in sequential mode at depth 7 with MAX_TOKENS 33, so the
target runs a prompt step and four verifies of eight tokens and the draft 32
steps. Each target step loads its 1,792 channel rows, gathers one word by
position, runs a ROTATE whose length is LSIZE0 and stores it, then gathers a
second word by position from another area and runs and stores a second
ROTATE. The draft rotates 512 channels with its own settings in every step.
The settings go from n = 1,792 with one block of 2^6 x 28 to n = 1,728 with 14
blocks of 2^3 x 12 and one of 2^5 x 20, and then to n = 1,792 with 3 blocks of
2^4 x 32 and 2 of 2^6 x 4. The first change is armed while the GATHER of the first
draft step after the first verify is held, so it must be taken at the second
verify. The second is armed while the second GATHER of the third verify is
held, so the second ROTATE of that step must still use the old settings and
the fourth verify the new ones. LSIZE0 is armed with ROT_N, and both are
layer or step registers that a program without a layer marker takes at the
step start.

Vector unit table functions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vector unit has no command that runs exp, rcp or rsqrt alone, so
``tb_fn_vec`` reaches them through the functions that use them. Before its 160
random commands every seed runs these directed commands, each checked bit for
bit against the C model like the random ones:

.. list-table::
   :header-rows: 1

   * - Commands
     - Reaches
     - Stimulus
   * - 24 SWIGLU of 64 rows
     - exp of -g over its whole range, rcp of 1 + exp(-g) from 1 to +inf,
       including its flush region above 2^126
     - the specials, every pattern within 64 ulp of 89, -89, 88.72 and
       -87.34, then random values (60% with |x| from 2^-27 to 2^7, 20% any
       pattern, 20% any pattern below 89 with either sign), u = 1
   * - 8 SOFTMAX of 112 rows, window of 112
     - exp of values from -0 down to -inf
     - the same values made negative, NaN replaced by -inf, and 0 in the last
       row, which is the maximum, so exp sees every other row unchanged
   * - 64 QUANTIZE of 4 rows
     - rcp of the FP16 scale
     - absolute maxima that give zero, subnormal, normal and infinite scales
       and NaN
   * - 320 RMSNORM of 2 rows
     - rsqrt of x0^2 / 2 + epsilon
     - epsilon from 15 specials, then every exponent field and random
       patterns. Row 1 holds 2^-64, whose square flushes, and its gamma is
       2^64, so its output is r itself.

The C model counts the kinds of input each function saw (NaN, infinities,
zeros and subnormals of each sign, normal values of each sign) and the normal
inputs that gave an infinity, a zero or 2^-126. The test fails when a kind
that the unit can deliver was never seen. rcp only gets 1 + exp(-g), softmax
sums, FP16 scales and K, so it never sees a negative, subnormal or -0 input,
nor a positive one below 2^-24. rsqrt gets an FP32 sum, so it never sees -0 or a
subnormal. Those inputs are checked in the model test alone. The model also
checks every table function result it evaluates against double precision with
the 2^-23 bound of the numerics.

Against the fixed-point RTL, ``make test-one T=tb_fn_vec NPROC=2`` passed on
seeds 1 to 3 with no mismatch. The seeds evaluated 42,587, 53,304 and 46,873
table function results within the bound. Seed 1 gave exp 7,428 positive and
20,715 negative normal inputs, 129 results of +inf and 523 flushed results
from normal inputs, rcp 17,241 normal inputs and 68 flushed results, and
rsqrt 1,656 positive and 800 negative normal inputs. No input of exp or rcp
in these runs gave exactly 2^-126. ``tb_fn_vec_random_init`` (seed 21) and
``make test-one T=tb_fn_rot NPROC=2`` (seeds 1 to 3, worst figure 105.4 dB on
seed 1) passed as well. ``make test-one T=tb_fn_npu_decode NPROC=2`` (seed 1)
decoded three tokens equal to the model and to float64, with 37,857 tensor
words checked and none different, in 651,129 cycles. The other decoding,
rotation and speculative tests were not run against the fixed-point unit.

Decompression rate
~~~~~~~~~~~~~~~~~~

The same testbench runs a draft layer when ``gen_layer_case.py`` gets
``--draft``. It draws a 1,024 x 1,024 matrix as 256-entry codebooks of four
INT4 weights, G = 32 lanes to a block and a span of 2^7 (or 2^10 with
``--span-log2``), with random one-byte indices, and checks that the model's
decompression gives the weights it drew. Context 1 runs LOAD2D of the
activations and their scale word, DLOAD, MATMUL from the draft stream with an
immediate scale into the TB, STORE2D of the 1,024 FP32 rows, HANDOFF and END.
Context 0 runs only HANDOFF and END. In sequential mode at depth 1 with
PROMPT_LEN 8 and MAX_TOKENS 2 the draft runs its prompt step of eight tokens
and then one draft step of one token, so one run measures both token counts.
The NMS model draws each burst's latency evenly from 32 to 256 cycles and
refuses 10% of AR and R cycles, and the LPDDR model runs as in the MAC busy
run.

A step's window runs from the first NMS burst accepted to the first burst of
its output store, which waits for the MATMUL to complete. The rate is the
1,048,576 weights of the layer divided by the window's cycles, and the test
fails below 115.2 (90% of 128). At the end of each window every codebook and
index word must have been read exactly once per step so far, counted per
address on the port, and no NMS burst may fall outside the matrix. Each
output row is compared with the model in the step's token lanes as its store
beat passes. At done WEIGHTS must be 2,097,152, CB_READS one per block and
step, MAC_BUSY 16,384 and ACCEPTED 1, besides the history and run state of
the MAC busy run.

.. list-table::
   :header-rows: 1

   * - Run
     - Step
     - Window cycles
     - Weights per cycle
     - Codebooks read
   * - span 2^7, seed 1
     - eight tokens
     - 8,757
     - 119.7 (93.5%)
     - 64
   * - 
     - one token
     - 8,639
     - 121.4 (94.8%)
     - 64
   * - span 2^10, seed 2
     - eight tokens
     - 8,643
     - 121.3 (94.8%)
     - 8
   * - 
     - one token
     - 8,675
     - 120.9 (94.4%)
     - 8

The 8,192 cycles of lookups take all but 450 to 570 cycles of each window,
which hold the NMS latency ahead of the first lookup, the drain of the last
group and the store's issue. The NMS carries 34 B per cycle at span 2^7 and
31 B at 2^10, with 5 to 7 bursts outstanding on average and 16 at most, so the
port is far from its limit. Over the whole run, CYCLES gives 103 to 104
weights per cycle, because it also counts the target's steps and the commits.

Squash and abort
~~~~~~~~~~~~~~~~

``dv/top/tb_fn_npu_abort.sv`` runs the squash, abort, fault and ordering
tests through real runs of the block, one test per ``+test=NAME``. Each
context gets a step program of a few instructions (LOAD2D from base register
2, VECTOR COPY of FP32 rows, HANDOFF, STORE2D to base register 3 and END,
with an extra store and a load that waits on it for the ordering tests), is
loaded through ARM and started with START. HANDOFF without a MATMUL hands over
channel 0, so every generated token is 0. The programs are encoded from the
``fn_pkg`` operand structs and agree with ``fn_isa.py``, which also finds
their counters balanced. A controller squash needs a draft whose tokens differ
from the target's, which these programs cannot make, so the cases that the
squash models drive with a controller squash are driven here with CTX_ABORT.
The controller's squashes are checked in ``tb_fn_spec_parallel``.
The host model's CTX_STATUS reads after each END and squash done share the
register port with the tests' own accesses, so a timed CTX_ABORT write may wait
a few cycles for one. The write takes the host model's lock, and the tests
count from the cycle in which it was taken.

Each context and each set of base registers (a generation) has its own
source and store areas, so a test arms new bases before an abort and tells
the aborted step's traffic from the restarted step's by address. Monitors on
the ports check, in every test:

* every store beat against the source words it must carry,
* that a read never overlaps a write that has no response yet,
* that a context reads a newer generation only when no older write of it is
  unanswered, and never reads or writes an older generation afterwards,
* that no token-history write starts while a target store is unanswered,
* that each history entry is written exactly once with token 0.

The tests take 4 to 25 seconds each on one core, and all of them pass. Three
failed when they were first written and led to design changes. The relaunch
of an aborted prompt step waited for a token-history read and took 186 and
187 cycles, so the speculation controller now relaunches such a step with the
token ids it already holds, in 10 cycles. A failed program load raised the
arm-taken interrupt and recorded no fault, so the register port now records
it, and the specification now says that it does not abort the running step.

Speculative runs
~~~~~~~~~~~~~~~~

``dv/top/tb_fn_npu_spec.sv`` runs decoding cases of ``gen_case.py`` in
adaptive parallel mode, one scenario per ``+scenario=NAME``. The expected
token stream is always target-only decoding of the case, because the steps of
adaptive parallel mode depend on timing and the stream does not. The case
generator is therefore called with ``--no-spec-run``, which runs only
target-only decoding in the model, and ``--no-float``. Four more options serve
these runs:

* ``--draft-expect`` writes ``draft.txt``: each draft model run over the
  target-only stream from position 0 with floor 0, one step of up to eight
  tokens at a time, gives its greedy next token after every position and the
  bytes its KV rings then hold. A draft step whose positions all hold prompt or
  committed tokens when it starts, with floor 0, reads nothing else, so the
  testbench checks every byte it appends against these (``MEASURE draft_kv``).
  A step of one token drafts the model's next token, which the next draft
  step of the chain shows as the embedding row it gathers.
* ``--kv-seed=S`` fills the rings of both contexts with what prompt steps up
  to position S write and sets KV_SEED_LEN of both contexts to S, so a run
  starts a few positions short of a ring wrap without simulating the prompt.
* ``--second-draft`` adds the draft of the other kind (the random draft next
  to the VQ copy, or the reverse) in its own LPDDR, NMS and KV areas.
  ``draft1.txt`` and ``draft2.txt`` hold the register writes that switch the
  draft to each model.
* ``regions.txt`` lists the target's weight streams, the start of its last
  layer and every model's KV and NMS areas, which the scenarios hold or fail.

The memory model runs at its defaults, both contexts have RETRY_BUDGET 255,
and the testbench services the done, fault and park interrupts. A fault fails
the run unless the scenario injected an SLVERR, and then it must have cause 10.
After every squash counted in SQUASHES, LAST_RESTART is read once the
restarted draft step has begun and must be at most 100. It must also equal
the testbench's own count, which starts at the draft's abort, starts again at
each data write response of the draft on the write port up to squash done,
and ends at the first issue of the restarted step. The LAST_RESTART figures
of the runs below were taken before LAST_RESTART counted from the write
response, when it counted from squash done.

The runs below were made with the simulator on seed 1 (seed 2 for the restart
test) while the machine carried other simulations, so the run times (case
generation included) vary by half either way.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Run time
     - Accepted, rejected
     - Squashes
     - Result
   * - ``tb_fn_npu_parallel_vq``
     - 1,512,000
     - 166 s
     - 3, 0
     - 0
     - K beats outside the window
   * - ``tb_fn_npu_parallel_random``
     - 1,896,451
     - 216 s
     - 0, 4
     - 2
     - K beats outside the window
   * - ``tb_fn_npu_parallel_wrap_kv64``
     - 2,361,489
     - 427 s
     - 6, 0
     - 0
     - pass, both contexts reach position 65
   * - ``tb_fn_npu_reject0_inflight``
     - 1,914,804
     - 207 s
     - 0, 4
     - 2
     - no squash with codebook reads open, K beats
   * - ``tb_fn_npu_restart_target``
     - 1,915,214
     - 311 s
     - 0, 4
     - 2
     - K beats outside the window
   * - ``tb_fn_npu_axi_error_draft_read``
     - 1,887,457
     - 280 s
     - 0, 4
     - 1
     - K beats outside the window
   * - ``tb_fn_npu_axi_error_draft_write``
     - 1,894,679
     - 208 s
     - 0, 4
     - 1
     - K beats outside the window
   * - ``tb_fn_npu_axi_error_target_read``
     - 1,897,937
     - 262 s
     - 0, 4
     - 2
     - K beats outside the window
   * - ``tb_fn_npu_random_changes``
     - 3,090,805
     - 275 s
     - 1, 0
     - 0
     - draft fault with cause 6, K beats
   * - ``tb_fn_npu_reg_write_layer``
     - about 60,000
     - 15 s
     - 
     - 
     - pass (seeds 1 and 2)

Every run gave the target-only token stream. The exact VQ copy had every draft
accepted and the random draft none, as the model predicts. The restart after a
squash, with a held value append outstanding, took 11 cycles by LAST_RESTART
in every squash of every run, and the restarted draft asked for its first data
20 cycles after the last write response at the ports.

The result column gives the first runs. The specification has since been
restated so that a K window stream reads whole tile rows, as the DMA does, and
the monitor checks that rule. In the runs after that change every test of the
table passed except ``tb_fn_npu_reject0_inflight`` and
``tb_fn_npu_random_changes``, for the second and third reasons below, which
have since been resolved (see the end of this list).

The first runs found three failures:

* KVLOAD of keys reads all four beats of a 128-position tile row, also beats
  that hold no window position. For example, the prompt step at P = 0 with
  n = 5 and C = 128 reads bytes 32 to 127 of every key row, which hold no
  entry. The same reads fail ``tb_fn_npu_decode``, ``tb_fn_npu_decode_kv64``
  and ``tb_fn_npu_decode_rotate`` now that the monitor runs there too. With
  C = 64 and windows of 48 positions every beat holds a window position, so
  ``tb_fn_npu_parallel_wrap_kv64`` passes.
* While the draft waits on a held value append, it requests no NMS data for
  its next matrix (no NMS read in the 80,000 cycles after the last read of the
  QKV matrix), so no squash finds codebook reads and KV writes outstanding
  together. Holding the data of the current matrix instead stalls the draft's
  MATMUL inside the shared tensor engine, and the target's verify with it.
* A draft program switch armed right after START, before the draft's first
  launch, faults the draft with cause 6 (program end) at index 0 when that
  launch takes the new bank.

The second was a limit of the test, not of the design. The draft's decode is
in order, and with the value append of head 0 held, the attention of all eight
heads fills the CMP queue before decode reaches the DLOAD of the output
matrix. Holding the value append of the last head instead lets the attention
of the first seven heads run on their own appends, and the queues then hold
few enough instructions that the DLOAD issues and its codebook and index
reads go out, with the MATMUL waiting behind the attention in the CMP queue,
away from the shared tensor engine. The test was rebuilt that way and checks
the state at the cycle of the squash request.

The third was a fault in ``fn_sched_banks``. A program armed before START is
taken at once while the context is idle, and its bank waits for the first
launch. A second program armed after START loaded into that same bank (the
one the context was not running), so the waiting switch was cancelled, and a
first launch during the second load ran the never-loaded bank of length 0.
A load now keeps a bank that waits for its launch and fills the other, and
the switch names the bank it goes to, so the launch runs the program that
completed its load last (``Program banks`` in :doc:`interface`). The case is
in ``tb_fn_sched`` and in ``tb_fn_npu_switch_first_launch``.

The runs after both fixes, with the simulator on a machine loaded far beyond
its eight cores (25 to 60 minutes a run):

* ``tb_fn_npu_reject0_inflight``, seeds 1, 2 and 3, passed in 1,575,000
  cycles each. Each run has two verifies, at positions 5 and 6, and both
  squash requests found 16 NMS bursts and one LPDDR write of the draft
  outstanding. The first rejected at position 0: the restarted draft step at 6
  issued 17 to 56 cycles after the squash request, asked for its first data
  20 cycles after the last write response (LAST_RESTART 11), appended 4,096
  bytes equal to the model's while the held codebook reads of the squashed
  step returned, and drafted the model's token. The second squash was the
  run's last commit, which restarts nothing.
* ``tb_fn_npu_switch_first_launch``, seed 1, passed. The ARM was placed 16
  cycles before, one cycle before, one cycle after and in the cycle of the
  draft's first launch within two tries each. Every first launch ran the old
  program while the new one loaded, and in the last run, 1,163,498 cycles
  after the tries, the next draft step ran the new model and 45,056 appended
  bytes of history-fed draft steps of both models equalled the model's.
* ``tb_fn_npu_random_changes``, seeds 1, 2 and 3, passed in 4,313,138,
  3,612,889 and 3,240,137 cycles, with 9, 5 and 3 draft model switches at the
  ports (seed 1 arms the first 886 cycles after START, before the draft's
  first launch, the order that faulted before), two SLVERR faults of each
  context, and 306,302, 192,597 and 125,952 appended bytes of history-fed
  draft steps equal to the model's. The runs took up to 4.3 million cycles,
  so the test's cycle limit is now 8 million. The runs verify little (at most
  one rejection and no acceptance a run), because the mode, the depth and the
  draft model change every 40,000 to 150,000 cycles and each switch catches
  the draft up from position 0.

``tb_fn_npu_reg_write_layer`` runs small step programs instead of a decoder.
Each layer loads a background block and a source block, copies the background
whole and then LSIZE0 rows of the source over it, and stores the result at
``br1`` (KV_BASE) plus 2 KB per layer. The testbench reads every stored word
at the write port, so each layer shows the size and base it ran with.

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
most of the time of ``test_sampling.py``. On the shared 8-core machine at a
load of about 30 the file took 150 seconds of CPU time and 93 seconds, against
about 9 seconds of CPU time without the scan, so ``make model-test`` stays
near a minute only on a machine with its cores free.

One sentence of the numerics does not hold. Coefficient C2 of row 196 lies
2.99 x 10^-5 from a rounding tie, and the text says that no scaled value lies
within 3 x 10^-5 of one. The integers are not affected, so the check of the
sentence is an expected failure until the text is changed.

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

In stochastic mode the expected stream is target-only sampling of the case,
with its seed and 1/T. ``gen_case.py --stochastic`` sets the model's race
(``sampling_race`` in ``fn_decoder.py``, built on the noise and keys of
``fn_sampling.py``), so that every OUT_ARGMAX matmul of either context races
its logits as "Sampling" in :doc:`numerics` defines. The run model is
unchanged, because a draft is accepted when it equals the target's sample.
``--sample-seed`` gives the 64-bit seed (0x5EED000000000001 by default) and
``--inv-temp`` 1/T, rounded to FP32 (1.0 by default). The case's
``host.txt`` writes SAMPLE_CTRL, SAMPLE_SEED_LO, SAMPLE_SEED_HI and
SAMPLE_INV_TEMP before START, and ``settings.txt`` lists them with a second
legal value each, which the testbench writes while the run is active.

Where the case has a draft, the generator also runs the target-only stream
on past MAX_TOKENS by the depth and runs the draft over it. At each position p
it takes c(p), the chance that the two races pick the same token, from
softmax(x / T) of both models' logits there (the coupling's exact value,
``coupling_acceptance``). Draft i of a verify at Lt is accepted when drafts 1
to i all are, which has the chance c(Lt) c(Lt + 1) ... c(Lt + i - 1), so a
sequential run has an expected count of accepted drafts and a variance, summed
over its verifies. ``expect.txt`` carries the mean of c over the generated
positions (``coupling``) and, for sequential runs, the expected count, its
standard deviation and the number of drafts (``coupling_run``).
``tb_fn_npu`` prints the measured acceptance beside them and fails when the
accepted count lies more than four standard deviations and one draft from the
expectation. The count must also equal the run model's, as in every
sequential run.

``dv/model/tests/test_stochastic_decode.py`` runs a decoder of one layer
(hidden size 64, one head, vocabulary 512) through the run model. Sequential
runs at depths 1 and 3 and adaptive parallel runs at depths 2 and 3, with the
VQ copy and with the random draft, give the stream of target-only sampling,
and the VQ copy has no rejection. Every lane of every step of a sequential
run equals ``sample_step`` of ``fn_sampling.py`` over that lane's logits, a
target-only run equals ``sample_stream`` over its logit rows, and another
seed or 1/T gives another stream.

The top-level runs use a target of hidden size 64, one layer and an FFN of
448, so each takes one to three minutes. The memory models and the invariant
monitors run as in every decoding test, and every stream is compared with the
model's target-only sampling as each history entry is written and at done.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``tb_fn_npu_stoch_target``
     - target-only sampling, 8 tokens, with the tensors of every step and the
       KV rings against the model
   * - ``tb_fn_npu_stoch_seq_vq``
     - sequential mode at depth 3 with the exact VQ copy at T = 1, ACCEPTED,
       REJECTED, SQUASHES and STEPS against the run model, and the acceptance
       against the coupling
   * - ``tb_fn_npu_stoch_seq_random``
     - the same with the random draft at depth 2 and 12 tokens
   * - ``tb_fn_npu_stoch_parallel_vq``
     - adaptive parallel mode with the VQ copy, every draft accepted
   * - ``tb_fn_npu_stoch_parallel_random``
     - adaptive parallel mode with the random draft, squashes and rejections
   * - ``tb_fn_npu_stoch_random_changes``
     - the random scenario of the speculative runs at 1/T = 2, with mode,
       depth and draft model changed every 4,000 to 15,000 cycles and two
       SLVERR faults of each context
   * - ``tb_fn_npu_stoch_switch_verify``
     - at 1/T = 0.5 and depth 2, the other draft model armed during every
       third verify in adaptive parallel mode, three times, so that the new
       model's drafts reach verifies, and the switches seen at the ports
   * - ``tb_fn_npu_stoch_axi_error_draft_write``
     - SLVERR on a draft KV append while the target verifies, a fault of the
       draft alone with cause 10
   * - ``tb_fn_npu_stoch_retry``
     - SLVERR on a target weight read while the draft runs, the target's
       step retried
   * - ``tb_fn_npu_stoch_settings``
     - a write of one run setting every 6,000 cycles of the run, mostly
       during verifies, each with SLVERR and the register read back
       unchanged, and once the run has stopped every setting written,
       read back and restored with OKAY
   * - ``tb_fn_npu_stoch_restart``
     - the held value appends of ``tb_fn_npu_restart_target`` in stochastic
       mode, with the restart at the ports and by LAST_RESTART
   * - ``tb_fn_npu_stoch_lm_head``
     - one case run greedy and then stochastic from reset, target-only with
       fixed memory timing, and the target's LM head timed at the ports in
       each

The LM head is timed from the first request of its weight stream in a step to
that step's token-history write. With the vocabulary of 4,096 and hidden size
512 of the test target (one layer, to keep the run short), the two runs
differ only in the race, because the memory timing is fixed.

The runs below were made with the simulator on seed 1 (seed 2 for the restart
test), all thirteen at once with eight jobs, which took 177 s, while the
machine carried a load of about 20. At loads of 50 to 80 the same runs took up
to 690 s each. Every stream equalled target-only sampling.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Run time
     - Accepted, rejected
     - Result
   * - ``tb_fn_npu_stoch_target``
     - 73,730
     - 57 s
     - 
     - pass
   * - ``tb_fn_npu_stoch_seq_vq``
     - 139,570
     - 68 s
     - 9, 0
     - pass
   * - ``tb_fn_npu_stoch_seq_random``
     - 203,027
     - 68 s
     - 4, 10
     - pass
   * - ``tb_fn_npu_stoch_parallel_vq``
     - 108,199
     - 75 s
     - 9, 0
     - pass
   * - ``tb_fn_npu_stoch_parallel_random``
     - 137,565
     - 87 s
     - 2, 8
     - LAST_RESTART 158
   * - ``tb_fn_npu_stoch_random_changes``
     - 298,418 and 289,112 (seeds 1 and 2)
     - 107 s and 109 s
     - 3, 0 and 0, 4
     - pass
   * - ``tb_fn_npu_stoch_switch_verify``
     - 216,567
     - 110 s
     - 13, 1
     - LAST_RESTART 150
   * - ``tb_fn_npu_stoch_axi_error_draft_write``
     - 138,125
     - 83 s
     - 2, 8
     - LAST_RESTART 146
   * - ``tb_fn_npu_stoch_retry``
     - 136,968
     - 97 s
     - 2, 8
     - LAST_RESTART 152
   * - ``tb_fn_npu_stoch_settings``
     - 188,011
     - 83 s
     - 2, 12
     - LAST_RESTART 158
   * - ``tb_fn_npu_stoch_restart``
     - 151,449
     - 70 s
     - 2, 8
     - LAST_RESTART 156
   * - ``tb_fn_npu_stoch_lm_head``
     - two runs
     - 94 s
     - 
     - pass

The three figures of stochastic mode:

* The restart after a rejection. In ``tb_fn_npu_stoch_restart`` both held
  squashes restarted 20 cycles after the last write response of the squashed
  draft at the ports, against 100. LAST_RESTART, however, read 144 to 158
  after squashes that no test had held, in every run with the random draft,
  where the greedy run of the same case reads at most 67. The testbench's own
  count from the abort or last write response to the first issue agreed with
  the register each time, so the restart misses its 100 cycles there, and the
  six runs fail on it (``dv/known_issues.list``). Their other checks passed.
  At the 158-cycle squash of ``tb_fn_npu_stoch_parallel_random`` no write
  was outstanding, squash done came 146 cycles after the abort and the first
  issue 12 cycles later, so it is the drain from the abort that grows.
* The LM head took 74,768 cycles over three target steps in stochastic mode
  and 74,687 in greedy mode, 1.0011 times as many against at most 1.01. The
  difference of 27 cycles a step is about the 29 cycles of the race pipeline
  before each HANDOFF.
* The acceptance at T = 1. The VQ copy had 9 of 9 drafts accepted, and its
  coupling is 1.0000. The random draft had 4 of 14 accepted (0.286) in
  sequential mode, where the coupling expects 3.90 with a standard deviation
  of 1.98 (0.278), and c is 0.396 a token on average. In adaptive parallel
  mode it had 2 of 10 accepted beside a coupling of 0.405 a token, a count
  that depends on timing.

Three longer runs are in ``dv/tests_long.list``, and each passed on the same
loaded machine:

* ``tb_fn_npu_stoch_random_changes_more``, seeds 3 to 8, in 207,193 to 414,130
  cycles (130 to 164 s) each, with 2 to 11 draft model switches at the ports
  and SLVERR faults of both contexts in every run.
* ``tb_fn_npu_stoch_parallel_random_full``, the random draft in adaptive
  parallel mode with the full test target (hidden size 512, 4 layers), in
  4,973,590 cycles and 1,341 s. It accepted 2 of 15 drafts, and its 4
  squashes restarted within 35 cycles by LAST_RESTART, so the long drains
  above are seen only with the small target, whose LM head of 1,024 channels
  is a large share of a step.
* ``tb_fn_npu_stoch_seq_random_long``, 40 tokens in sequential mode at depth
  1 with the random draft at T = 1, where each verify checks one draft and
  the expected acceptance is the coupling's mean over the verified
  positions. It accepted 11 of 28 drafts (0.393), against 11.21 with a
  standard deviation of 2.59 (0.400) from the coupling, in 626,005 cycles
  and 292 s.

``tb_fn_npu_stoch_switch_verify`` armed the random draft during the verify at
position 5, the VQ copy during that at 13 and the random draft again at 22.
The first two switches reached the ports while the target verified, and the
third came too late in the run to launch. The random draft's drafts were
verified between the switches, one was rejected, and the squash that followed
restarted after 150 cycles by LAST_RESTART, the fault above. A greedy run of the same scenario, made while the test
was written, read a LAST_RESTART of 244 after the one squash of its run,
which followed a switch to the random draft, so the restart after a switch
misses its 100 cycles in greedy mode too.

Limit sizes
~~~~~~~~~~~

Each limit-size run takes one size limit of the specification to its end at
the top level and keeps the other dimensions small, so a run ends in minutes
rather than hours. Design review R12 asked for an 8B-sized run. The limits are
run one at a time, not together in one 8B model. ``gen_case.py`` shrinks the
test decoder with ``--hidden`` (64 channels per head), ``--layers`` and
``--ffn`` (28 x 2^k channels), and raises HIST_SIZE_LOG2 from 10 when the
prompt and the generated tokens do not fit the ring (``--hist-log2``).
``--ffn-slice`` splits the gate and up projections into slices,
``--tb-split`` moves the boundary between the two contexts' TB windows,
``--draft=none`` leaves context 1 unarmed in target-only runs, and
``--kv-fill=random`` fills the seeded part of the rings with random entries.
``gen_rotate_case.py --test=full`` takes ``--channels`` for the full-size
rotation.

The speculative limits run in ``tb_fn_npu_spec`` with the VQ copy of the
target as draft. Its argmax equals the target's at every position, so every
draft token must be accepted (``+expect_all_accept``), and the token stream
must equal target-only decoding in the model. The KV and FFN limits run in
the decode test of ``tb_fn_npu``, which also compares the TB tensors of every
target step and the KV rings at the end with the model.

.. list-table::
   :header-rows: 1

   * - Limit
     - Test
     - Set-up
     - Result
   * - draft depth 7
     - ``tb_fn_npu_limit_depth7``
     - VQ copy of a target of hidden 128, two layers, FFN 448 and vocabulary
       1,024, five-token prompt, MAX_TOKENS 25, so a prompt step is followed
       by three verifies of eight positions
     - passed on seed 1: the 25 tokens equal target-only decoding, 21 of 21
       drafts accepted, 26 draft steps, 469,408 cycles, 155 s
   * - vocabulary of 131,072 at eight positions
     - ``tb_fn_npu_limit_argmax_131072``
     - depth 7, hidden 128, one layer, FFN 448, five-token prompt, MAX_TOKENS
       9. Every verify reduces eight lanes of 131,072 logits.
     - passed on seed 1: the nine tokens equal target-only decoding, two
       verifies accept 7 of 7 drafts, 1,705,105 cycles
   * - rotation of 14,336 channels
     - ``tb_fn_npu_limit_rotate_14336``
     - upper pass of 7 blocks of 2^6 x 28, lower pass of 3 blocks of 2^5 x 28,
       overlap over channels 11,648 to 12,543, one prompt step of eight tokens
     - passed on seed 1: INT8 rows, scale word and work rows equal the model,
       101.66 dB worst against float64 (at least 70 dB), 75,448 cycles, 121 s
   * - KV capacity of 8,192 (KV_CAP_LOG2 13)
     - ``tb_fn_npu_limit_kv8192``
     - rotated target of hidden 64 (one head), one layer, FFN 448, 8,196-token
       prompt, KV_SEED_LEN 8,188, six generated tokens, target-only
     - passed on seed 1: the six tokens, 77,187 TB tensor words of six steps
       and all 32,768 words of the two rings equal the model, last position
       8,200, 371,297 cycles, 209 s
   * - FFN of 14,336 channels in slices of 3,584
     - ``tb_fn_npu_limit_ffn_slices``
     - hidden 64, one layer, vocabulary 1,024, no rotation, five-token prompt,
       three generated tokens, target-only
     - passed on seed 1: the three tokens (also those of float64) and 76,833
       TB tensor words of three steps equal the model, 234,961 cycles, 134 s

The depth-7 run first used the four-layer test target of hidden 512 with
MAX_TOKENS 15, and it had no result after 40 minutes on the loaded machine.
It was slow, not hung. That run later passed on seed 1 in 3,874,019 cycles
(14 drafts accepted), after about 98 minutes. The set-up was then reduced to
the one above. A run that stops making progress still fails at the watchdog
(``+cycles``, 4 million here). The reduced case run with ``+cycles=100000``
ended with the watchdog's FAIL line and exit code 1, as it should.
``+progress=N`` makes ``tb_fn_npu_spec`` print the step, commit and token
counts every N cycles, so a slow run can be told from a hung one while it
goes on. The reduced run printed a new draft step every 15,000 to 20,000
cycles and a commit about every 150,000.

At C = 8,192 the full test decoder does not fit its TB window, because the
8,183 score rows and 2,046 P words of a full window come on top of its other
tensors. A target of hidden 64 fits in 13,178 words. Running the model over
8,188 prompt positions would take hours, since the model evaluates each
softmax row by row, so the generator writes random INT8 entries (normal, sigma
40, clipped to 127) into every K and V slot below the seed, in the LPDDR image
and in the model's memory alike. KV_SEED_LEN 8,188 then starts the run there,
and only the last eight prompt tokens run. The prompt step appends positions
8,188 to 8,195, across the wrap into slots 0 to 3, and reads a window of 8,183
positions (C - 9, the longest there is) that wraps the ring. Every later step
reads a wrapping window of 8,176 positions. Because the keys are random
rather than computed, the float64 comparison is off in this run.

The sliced FFN follows the allocation in "Scratchpad allocation for an 8B
verify" in :doc:`microarchitecture`. Slice j holds gate channels 3,584 j to
3,584 j + 3,583 and the up rows of the same channels, stored as its own
weight stream. Its MATMUL writes 7,168 rows into one gate and up area, and
its SWIGLU writes 3,584 rows of the 14,336-row SwiGLU output. The next slice's
MATMUL overwrites the area only after the SWIGLU has completed, because CMP
instructions of a context issue in order. QUANTIZE then takes all 14,336
channels, and the down projection runs with K = 14,336. The target's TB
window ends at word 26,058 (814 KB), more than half of the TB as in the
allocation table, so the draft context is not armed, which target-only mode
allows. The run leaves out rotation, because the decoder model's rotation is
one block of 2^k x 28 and 14,336 channels need two passes. Rotation at that
width is covered by ``tb_fn_npu_limit_rotate_14336``.

ROT_UPPER and ROT_LOWER allow k up to 6, so the 14,336 channels cannot run
as one block of 2^9 x 28. They run as eight 1,792-channel blocks of the same
2^6 x 28 form, seven in the upper pass and the rest through the lower one.

Cover points
~~~~~~~~~~~~

Each cover point of the plan is a cover property in the testbenches.
``dv/top/fn_npu_cover.sv`` is bound into ``fn_npu`` in every top-level
testbench and watches its ports and context states.
``dv/top/fn_regs_ctx_cover.sv`` is bound into each context's register set, in
the top-level testbenches and in the register port's own testbench, and
``dv/top/fn_rot_cover.sv`` into the rotation unit, in the top-level
testbenches and in ``tb_fn_rot``. ``dv/top/fn_fault_cover.sv`` is bound into
the fault unit in the top-level testbenches and watches its ports only.
``dv/cover_points.list`` names the property of each point, and ``make
coverage`` reports how often each was hit (see `Coverage`_).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Property
   * - Rejection at position 0 while the parallel draft has codebook reads
       and KV writes in flight
     - ``cp_reject_pos0_inflight`` in ``dv/top/tb_fn_npu_spec.sv``: in the
       cycle of a squash request of the draft, at least one NMS burst of a
       draft model and one LPDDR write of the draft outstanding at the ports,
       counted by the port monitor (``tb_fn_npu_reject0_inflight``, which also
       checks that the squashed verify kept no draft token)
   * - A register write while a layer runs, taken at the next layer marker
     - ``cp_arm_at_layer_marker``
   * - An AXI error in one context while the other verifies
     - ``cp_axi_error_other_running``, an SLVERR or DECERR read beat of one
       context while the other is running. No context verifies at the top
       level until the decompressor is built.
   * - All-accept runs long enough to wrap the KV ring
     - ``cp_all_accept_ring_wrap``, waits for speculative decoding at the top
       level
   * - Uneven overlap of the upper and lower rotation passes
     - ``cp_rotation_uneven_overlap`` (``tb_fn_npu_rotate_overlap``)
   * - Reads and writes of one register in the same cycle
     - ``cp_reg_read_write_same_cycle``
   * - A reset with a register transaction in flight
     - ``cp_reset_in_flight``
   * - Out-of-order and interleaved read beats across IDs, refresh stalls and
       write responses out of order
     - ``cp_read_interleaved`` (one per read port) and
       ``cp_write_response_reordered``. Refresh stalls are checked by the
       memory model's own test and have no cover property.
   * - A decode or counter fault found in the cycle an abort or squash of its
       context starts
     - ``cp_fault_at_abort_start``, a scheduler fault that reaches the fault
       unit with an epoch other than its context's current one. The scheduler
       registers these faults, so one found as the epoch is bumped arrives a
       cycle later with the epoch before the bump
       (``tb_fn_npu_fault_at_abort``)

A point that no test reaches yet is listed in ``dv/known_issues.list``, so
the coverage check reports it as known rather than failing on it.
``cp_reject_pos0_inflight`` left that list once ``tb_fn_npu_reject0_inflight``
reached it. The points and the tests that reach them:

* Rejection at position 0 while the parallel draft has codebook reads and KV
  writes in flight (``tb_fn_npu_reject0_inflight``).
* A register write while a layer runs, taken at the next layer marker
  (``tb_fn_npu_reg_write_layer``).
* An AXI error in one context while the other verifies
  (``tb_fn_npu_axi_error_draft_read``, ``tb_fn_npu_axi_error_draft_write``,
  ``tb_fn_npu_axi_error_target_read``).
* All-accept runs long enough to wrap the KV ring
  (``tb_fn_npu_parallel_wrap_kv64``).
* Uneven overlap of the upper and lower rotation passes (``tb_fn_rot`` and
  ``tb_fn_npu_rotate_overlap``).
* Reads and writes of one register in the same cycle.
* A reset with a register transaction in flight.
* Out-of-order and interleaved read beats across IDs, refresh stalls and
  write responses out of order.
* A decode fault found in the cycle an abort starts
  (``tb_fn_npu_fault_at_abort``). The CI subset does not pick that test yet,
  so ``make coverage-ci`` counts the point as outside its tests.

Verilator runs
--------------

Every testbench also builds and runs in Verilator, which is the tool that
measures line and branch coverage. ``make test SIM=verilator`` builds each
test of ``dv/tests.list`` with ``--cc --exe --main --timing --assert`` and
then compiles the C++ with the Makefile that Verilator wrote, runs its seeds
and writes the logs to ``build/test-verilator``. The two steps give the same
program as ``--binary``, but Verilator has ended before the compile jobs
start, so its memory is free again while they run. For the instrumented abort
testbench Verilator took 142 s and 713 MB, and each compile job up to 1.1 GB.
Each run gets
``+verilator+seed+N`` and ``+verilator+rand+reset+2``, so every variable that
no reset sets starts from a value drawn from the seed. Every Verilator run is
therefore a random start of the whole design, and the ``_random_init`` tests
are one more seed each. Every test of the list passes in Verilator, and none
is skipped. ``tb_fn_spad`` came after the last full run and was run alone:
seeds 1 to 3 pass, as do seeds 1 and 4 in the instrumented build of ``make
coverage-ci``. Its plain build is slow for its size, because the crossbar of
21 lanes and 80 banks unrolls into 114,000 lines of C++, compiled at ``-Os``. With one
compile job on the loaded machine it took 28 minutes, which is more than the
1,200 s that ``TEST_TIMEOUT`` allows, so it was run with ``TEST_TIMEOUT=3600``.

Tests with the same file list and build command share one build, so each
top-level testbench is compiled once. ``VERILATOR_JOBS`` (4 by default) sets
the compile jobs of a build and ``NPROC`` the builds and runs at a time. On
the 8-core machine, with other work running, the whole list took 12.5
minutes. The builds of the three top-level testbenches and of the DMA
testbench take 4.5 to 8.5 minutes each, the decoding run with the 64-slot KV
ring 6.5 minutes, and every other run less than a minute. The target does not fit the ten minutes of CI and is run by hand.

Verilator has no X and orders some events differently from the simulator. We
keep to three rules so that a testbench checks the same thing in both:

* Two nonblocking writes to one bit in one time step can leave the first
  value in Verilator, also when they come from two processes. A valid shared
  by two processes is driven from one bit per process, as the scheduler
  testbench does for its launch port, and a ready that another task drops at
  the end of its transfer is raised again only in a later time step.
* A variable declared with an initial value inside a procedural block is
  static, and its initial value is taken once (Verilator warns with
  IMPLICITSTATIC). It is declared first and assigned in its own statement.
* A reset that starts low has no falling edge without X, so asynchronous
  resets and the reset synchronizer keep their random start value up to the
  first clock edge, where the assertions already sample. The top-level
  testbenches start reset high and drop it before that edge. Checks of X
  (``$isunknown``) never fire in Verilator and count only in the simulator.
* Verilator has no ``shortreal``. ``$bitstoshortreal`` reads the 32 bits as
  the low half of a double there, so 1.0 (``32'h3F80_0000``) comes out as
  5.3e-315. The testbenches decode FP32 bits by hand. ``tb_fn_rot`` used
  ``$bitstoshortreal`` for its float64 comparison and failed every case in
  Verilator with 0 dB, although its words matched the model bit for bit; it
  now decodes by hand as well.
* Verilator stops with "Null pointer dereferenced" at a ``fork`` with
  ``join_any`` and ``disable fork`` inside an automatic task, as
  ``tb_fn_dma`` had for its two back-to-back stores. That wait is now a loop
  of at most 20,000 cycles that ends when both stores are done.

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL in
Verilator, since the simulator counts neither. It builds every test of
``dv/tests.list`` as ``make test SIM=verilator`` does, with
``--coverage-line --coverage-user`` added (toggle coverage is not collected)
and the C++ compiled at ``-O0`` (``COVERAGE_OPT``), runs all its seeds with
``+verilator+coverage+file``, merges the runs with ``verilator_coverage
--write`` into ``build/coverage/merged.dat`` and sums the result per source
file and per unit (the folder under ``rtl/``) with
``scripts/coverage_report.py``. The testbenches and the macro models in
``rtl/macros`` are not counted. The report is printed and kept in
``build/coverage/report.txt``. Besides the figures, it lists every line and
branch that no run reached, so that a test can be written for it.

Every unit must reach 90% of its lines and 90% of its branches on its own
(``COVERAGE_MIN``), and every cover point of ``dv/cover_points.list`` must be
hit. The target also fails when a test fails, when a run that passed left no
coverage file, when a coverage file holds a line that the report does not
understand or no points at all, when a module with procedural code has no
coverage data, and when an exclusion matches nothing or covers code that
ran. A failing test or an unreached point that is listed in
``dv/known_issues.list`` is reported as known instead.

``COVERAGE_JOBS`` (``NPROC``) sets the builds and runs at a time, of which at
most ``COVERAGE_BUILD_JOBS`` (2) are builds, and ``VERILATOR_JOBS`` the
compile jobs of each build. An instrumented top-level build holds up to
about 4 GB with four compile jobs, so two builds at a time is the most that
the shared machine takes. ``COVERAGE_TIMEOUT`` (3,600 s) limits each build
and run.

We count as follows:

* A line counts once per source file, however many instances the file has,
  and is covered when any instance ran it. The lines are those that Verilator
  attaches to its statement blocks and branch bodies.
* The branches are Verilator's if and else arms, both arms of every
  conditional operator in procedural code, and every case item, which
  Verilator files under lines.
* Verilator never counts a branch or case item whose body is a ``return``
  statement, which we checked on a small function, so such a branch shows as
  missed even when it runs. This hits the operand size lookup of
  ``fn_sched_decode``, the first pass of ``fn_vec_ctrl``, the lane lookup of
  ``fn_vqdec_gen`` and the zero case of the order keys in ``fn_fp32_max``
  and ``fn_spec_argmax``, which are left in the figures as missed. Functions
  in packages are not instrumented at all, and the packages are listed
  without figures. ``fn_npu.sv`` holds only instances and assignments.
* The mask function of ``fn_regs_ctx`` and the two functions that size the
  adder tree of ``fn_fp32_mul`` only set localparams, so they run at
  elaboration and never in a simulation. Their 7 and 14 lines count as
  missed.

Exclusions are kept in ``dv/coverage_waivers``, one a line with the file, the
lines, the kind (``line``, ``branch``, ``all``, or one branch kind such as
``case``) and a reason. Only the default of a case that lists every value
may go there, never a case that is hard to reach. There are three: the
defaults of the load state case of ``fn_regs_ctx`` and of the state case of
``fn_spec_hist``, each of which lists all four values of a two-bit enum, and
the default of the case on ``offset_i`` in ``fn_regs_ctx`` that lists the
three offsets that set ``direct_write``.

Coverage in CI
~~~~~~~~~~~~~~

``make coverage-ci`` measures the tests and seeds of
``dv/coverage_ci.list`` with the same checks, and it is the last step of
``make ci``. The list holds one seed of every unit testbench test, the
register and reset tests of ``tb_fn_npu`` and one seed of every test of the
abort testbench, and one seed of each test of the hard cases (see
`Tests for the hard cases`_), 71 runs in all. The other top-level tests (decoding,
rotation, speculative and rate runs) are left to ``make coverage``, because
an instrumented decoding run takes more than half an hour at ``-O0`` on this
machine (``tb_fn_npu_decode`` had not ended after 38 minutes) and each of
their testbenches adds a build of 10 to 17 minutes. Two cover points are only
reached by the speculative testbench, so the CI run reports
``cp_all_accept_ring_wrap`` and ``cp_reject_pos0_inflight`` as outside its
tests (``COVERAGE_CI_OUTSIDE``) rather than failing on them. The rotation
point is also bound into ``tb_fn_rot``, which reaches it.

The step was out of ``make ci`` for a while, because the instrumented
``tb_fn_dma`` stopped making progress after reset once the scratchpad had its
request stage. The cause was in the testbench, not in the scratchpad. The
landing check, added with the request stage, declared ``longint landed =
ring_landed(ring);`` inside its ``always`` block, so ``landed`` was static and
took its value once, at time zero, before reset (the second rule of
`Verilator runs`_). Verilator draws that value at random, and the stalled run
held 3,543,447,435, read from the running process with gdb. In the first
cycle after reset the check therefore walked about 3.5 billion ring words,
each with a 64-bit modulo and a lookup in an associative array. Stack samples
and a profile put all of the time in the testbench's sequential block.
Verilator reports no UNOPTFLAT for the testbench, and the scratchpad has no
combinational loop (its grants start from the request stage flops). The
simulator evaluates the initial value on every pass, so it checked 81,907
landed words in ``tb_fn_dma`` seed 1 both before and after the fix. The
declaration and the assignment are now separate statements, the full run
fails when the check has seen no word, and the instrumented run of
``tb_fn_dma`` seed 1 takes 57 to 74 s.

The same run was the first of ``tb_fn_spad`` in Verilator, and it failed at
cycle 73,236 with "req_ready_o moved with req_valid_i". The ready check flips
``req_valid`` at a falling edge and compares ``req_ready`` 0.1 ns later.
Verilator started it before the main block asserted reset at that same edge
for the reset in mid-traffic, and the reset cleared ready inside the window.
The check now counts only while reset stays high.

Results
~~~~~~~

The figures below come from ``.ci/run`` in a clean clone with an empty HOME,
at the default ``NPROC`` of 8, on this machine while other work ran beside
it. The step took 550 s, all 71 runs passed, every unit is above 90% of lines
and of branches, and every test plan cover point of the subset was hit. The
whole ``.ci/run`` took 45 minutes 40 seconds: lint 62 s, model tests 40 s,
``make test`` 1,546 s, elaboration 2 s, proofs 189 s, mutants 336 s and
coverage 550 s.

Before the hard-case tests joined the list, the subset of 65 runs was run with ``make coverage-ci NPROC=2 COVERAGE_BUILD_JOBS=1
VERILATOR_JOBS=2`` on the shared 8-core machine, whose load stayed between 9
and 20 from other work. It took 2,542 s (42 minutes) and 3,552 s of CPU, all
65 runs passed, every unit is above 90% of lines and of branches, and the
report passes. An earlier run of the same list, before the ``tb_fn_spad``
fix and at a load of 17 to 27, took 3,260 s and gave the same figures from
its other 63 runs.

.. list-table:: Time of ``make coverage-ci`` on the shared machine
   :header-rows: 1

   * - Part
     - Time
   * - 20 builds, one at a time
     - 2,521 s: ``tb_fn_npu`` 599 s, the abort testbench 590 s (Verilator
       121 s of it), ``tb_fn_dma`` 359 s, ``tb_fn_vec`` 178 s, the other 16
       from 15 to 131 s
   * - 65 runs, beside the builds
     - 1,308 s in all. The longest are ``tb_fn_npu_sq09_issue_sweep``
       (114 s), ``tb_fn_spec_big_vocab`` (104 s) and ``tb_fn_dma_s1``
       (100 s), and the 22 runs of the abort testbench take 593 s
   * - Whole step
     - 2,542 s

The step is bound by its builds, because the runs finish in the second slot
while the next build compiles. ``COVERAGE_OPT`` therefore stays at ``-O0``.
We compiled the C++ of the instrumented abort testbench both ways: the
precompiled header and the first 66 of its 131 files took 245 s of CPU at
``-O0`` and 817 s at ``-O1``. The testbench's 22 runs take about 600 s in all
at ``-O0``, so ``-O1`` could not repay its compile even if the runs took no
time. The ``-O1`` build was stopped at that point and never run, and ``-Os``
(Verilator's own setting) was not measured again.

``make ci`` runs the step at ``NPROC``, that is two builds at a time with
four compile jobs each and six runs beside them, which is how the clean-clone
run above took 550 s.

.. list-table:: Line and branch coverage per unit (``make coverage-ci``, 71 runs)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 408/424 (96.2%)
     - 113/116 (97.4%)
   * - dma
     - 1,137/1,149 (99.0%)
     - 332/339 (97.9%)
   * - fault
     - 96/96 (100.0%)
     - 18/18 (100.0%)
   * - regs
     - 443/450 (98.4%)
     - 205/207 (99.0%)
   * - rot
     - 524/524 (100.0%)
     - 219/220 (99.5%)
   * - sched
     - 835/846 (98.7%)
     - 243/251 (96.8%)
   * - spad
     - 67/67 (100.0%)
     - 22/22 (100.0%)
   * - spec
     - 708/710 (99.7%)
     - 226/228 (99.1%)
   * - tensor
     - 729/732 (99.6%)
     - 215/215 (100.0%)
   * - vec
     - 962/965 (99.7%)
     - 335/338 (99.1%)
   * - vqdec
     - 600/606 (99.0%)
     - 235/241 (97.5%)
   * - Total
     - 6,509/6,569 (99.1%)
     - 2,163/2,195 (98.5%)

What the subset leaves unreached falls into three groups:

* Code that runs but is not counted: the ``return`` items of
  ``fn_sched_decode``, ``fn_vec_ctrl``, ``fn_vqdec_gen``, ``fn_fp32_max``
  and ``fn_spec_argmax``, and the elaboration-only functions of
  ``fn_regs_ctx`` (the mask function) and ``fn_fp32_mul`` (the adder tree
  depth), which only set localparams.
* Code that a legal command cannot reach: the empty-window and zero-length
  cases of the DMA read and write generators (``fn_dma_rd_gen``,
  ``fn_dma_wr_gen``), since decode faults a size below 1, a window length
  below zero in ``fn_sched_decode``, and a copy beat of ``fn_rot_track``
  outside both passes, since decode faults passes that do not cover n.
* Hard cases that no test reaches yet: a draft depth register of zero
  (``fn_spec_draft``), which the register port refuses, so no legal write
  reaches it, one stage of the drain's value delay (``fn_tensor_drain`` line
  185) and two lines of the tensor issue stage (``fn_tensor_issue`` lines 258
  and 259). The tests of the hard cases reach the rotation unit's wait in its
  mix start state, the fault in the cycle an abort starts, the commit check
  with a count of zero, MATMUL with more than two words per k and the abort while the issue stage waits
  for its scales, all of which the 65-run subset had missed.

``make coverage`` on the whole list did not finish. It was started with
``NPROC=2 COVERAGE_BUILD_JOBS=1 VERILATOR_JOBS=2`` beside the CI run and
stopped after 84 minutes, when 50 of its 172 runs had passed. These were
every run of the abort testbench and the register and reset runs of
``tb_fn_npu``. The first decoding run (``tb_fn_npu_decode``, 3 tokens) had
run 38 minutes, more than 17 of them on the CPU, without ending. Of the 122
runs left, 37 are top-level runs, most of them decoding, rotation or
speculative runs of that length, so the whole list needs several hours on
this machine at ``-O0``. The builds of the
four top-level testbenches took 10 to 17 minutes each. The
merged data of those 50 runs give the figures below, which show what the
top level reaches without the unit testbenches. They are not the figures of
the whole list.

.. list-table:: Per unit over the 50 runs that ``make coverage`` finished
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 366/380 (96.3%)
     - 92/98 (93.9%)
   * - dma
     - 988/1,091 (90.6%)
     - 266/319 (83.4%)
   * - fault
     - 96/96 (100.0%)
     - 18/18 (100.0%)
   * - regs
     - 412/442 (93.2%)
     - 182/203 (89.7%)
   * - rot
     - 333/524 (63.5%)
     - 124/220 (56.4%)
   * - sched
     - 721/846 (85.2%)
     - 194/251 (77.3%)
   * - spad
     - 49/49 (100.0%)
     - 6/6 (100.0%)
   * - spec
     - 651/710 (91.7%)
     - 200/228 (87.7%)
   * - tensor
     - 560/717 (78.1%)
     - 147/207 (71.0%)
   * - vec
     - 687/959 (71.6%)
     - 215/336 (64.0%)
   * - vqdec
     - 327/517 (63.2%)
     - 101/213 (47.4%)
   * - Total
     - 5,190/6,331 (82.0%)
     - 1,545/2,099 (73.6%)

Test plan cover points
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Hits in the CI subset
     - Reached by
   * - ``cp_arm_at_layer_marker``
     - 2
     - ``tb_fn_regs``
   * - ``cp_axi_error_other_running``
     - 62
     - the abort testbench
   * - ``cp_rotation_uneven_overlap``
     - 31
     - ``tb_fn_rot``, into whose unit the point is bound as well
   * - ``cp_reg_read_write_same_cycle``
     - 1
     - ``tb_fn_npu_regs``
   * - ``cp_reset_in_flight``
     - 9
     - ``tb_fn_npu_reset``
   * - ``cp_read_interleaved``
     - 394
     - every top-level testbench
   * - ``cp_write_response_reordered``
     - 17
     - every top-level testbench
   * - ``cp_all_accept_ring_wrap``
     - outside the subset
     - ``tb_fn_npu_parallel_wrap_kv64`` in the simulator. No coverage run
       has measured it, because the whole list did not finish.
   * - ``cp_reject_pos0_inflight``
     - outside the subset
     - ``tb_fn_npu_reject0_inflight`` in the simulator. No coverage run has
       measured it, for the same reason.

Tests added for coverage
~~~~~~~~~~~~~~~~~~~~~~~~

The reports showed two gaps that a test can reach without the top level, so
the tests went into the unit testbenches:

* ``tb_fn_sched`` now issues NOP, LAYER, BASE_SET and BASE_ADD with reserved
  operand bits set, in both contexts, and expects the illegal operand fault
  (cause 3) at the instruction. No test had reached that fault in the fetch
  stage (``fn_sched_fetch``).
* ``tb_fn_regs`` now writes and reads back LSIZE3, KV_BASE_HI, TB_WIN_BASE,
  ROT_N and ROT_LOWER, which no test wrote, and checks that a lower pass with
  k = 0 is refused with SLVERR.

Both pass in the simulator and in Verilator. No test that was added fails
on the design, so ``dv/known_issues.list`` is unchanged.

Tests for the hard cases
~~~~~~~~~~~~~~~~~~~~~~~~

The hard cases above got tests of their own: at the top level where the case
shows at the ports, and otherwise in the unit's testbench. Each test counts
the situation it aims at from the ports it drives, or from the ports of the
unit at the top level, and fails when that count is zero.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How the test knows it got there
   * - A fault found in the cycle an abort starts
     - ``tb_fn_npu_fault_at_abort`` (seeds 1, 2), ``tb_fn_sched_squash_fault``
       (seeds 1 to 3)
     - At the top level, scheduler faults that reach the fault unit with the
       epoch before the bump (``cp_fault_at_abort_start``), four per seed,
       and both FAULT_INFO outcomes over the sweep. In the scheduler's
       testbench, six squashed steps per seed whose fault still left after
       the squash started.
   * - A commit of zero tokens
     - ``tb_fn_spec_zero_commit`` (seeds 1 to 3)
     - commits for which the model finds no room, 17 or 18 per seed
   * - An abort that drops a planned history read (not reached by this test, see below)
     - ``tb_fn_spec_planned_read_abort`` (seeds 1 to 3)
     - aborts of a context while its planned read is shown on the history
       port and not taken, 16 to 19 per seed, and 39 to 43 as the read is
       answered
   * - A draft depth of zero
     - ``tb_fn_npu_depth_zero`` (seed 1)
     - refused RUN_CFG writes during the run, and the verifies checked
       against the run's depth
   * - MATMUL with more than two words per k, three-word V rows, and an abort
       while the issue stage waits for its scales
     - ``tb_fn_tensor_limits`` (seeds 1 to 3)
     - V rows of 65 to 128 channels completed and checked, and eight aborts
       per seed that came while a held scale-table read waited with the rows
       read and the stream landed
   * - The rotation unit waiting for the order-m stage to empty its output
     - ``tb_fn_rot_held_writes`` (seeds 1 to 3), ``tb_fn_npu_rotate_busy``
       (seeds 1, 2)
     - In the unit's testbench, holds that kept both write lanes of a pass
       shown and not taken for 16 cycles, 41 to 44 per seed. At the top
       level, cycles in which a write of the rotation unit was shown and not
       taken: 542 and 563 over the run, never more than three in a row,
       because the banks grant their lanes in turn. Neither shows from the
       ports that the order-m stage itself waited.

A depth of zero cannot reach the speculation controller from the ports,
because the register port refuses it, so the test checks the register map's
rule during a run and does not reach the zero branch of ``fn_spec_draft``.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Seeds
     - Simulator
     - Verilator
   * - ``tb_fn_npu_fault_at_abort``
     - 1, 2
     - pass, 7,358 and 7,378 cycles
     - pass
   * - ``tb_fn_sched_squash_fault``
     - 1 to 3
     - pass
     - pass
   * - ``tb_fn_spec_zero_commit``
     - 1 to 3
     - pass
     - pass
   * - ``tb_fn_spec_planned_read_abort``
     - 1 to 3
     - pass
     - pass
   * - ``tb_fn_npu_depth_zero``
     - 1
     - pass, 2,364,161 cycles, 143 refused pairs, 2 verifies, 411 s
     - pass, 726 s on the shared machine, over the aim of two minutes
   * - ``tb_fn_tensor_limits``
     - 1 to 3
     - pass
     - pass
   * - ``tb_fn_rot_held_writes``
     - 1 to 3
     - pass
     - pass
   * - ``tb_fn_npu_rotate_busy``
     - 1, 2
     - pass, 22,197 and 22,273 cycles
     - pass

The first Verilator build of the abort testbench did not finish within the
1,200 s that ``make test`` allows a build on the loaded machine. The
top-level builds were then run with ``TEST_TIMEOUT=5400`` and took 16 to 20
minutes each, the abort testbench reusing the objects of its first try.

We measured the line and branch coverage of the new unit tests against the
other runs of the same testbenches in ``make coverage`` with a pick of our
own: ``tb_fn_tensor``, ``tb_fn_spec``, ``tb_fn_spec_parallel_faults``,
``tb_fn_rot``, ``tb_fn_rot_abort``, ``tb_fn_rot_random_init`` and
``tb_fn_sched``, each on its CI seed, with the long runs and the top-level
tests left out. The new tests reach what these runs leave out in
``fn_tensor`` (6 lines, 2 branches), ``fn_tensor_issue`` (4 lines, 3
branches, 2 lines still missed), ``fn_spec_commit`` (2 lines), ``fn_spec``
(3 lines, 1 branch), ``fn_sched_ctrl`` (1 branch) and ``fn_rot`` (1 branch,
the only one the other rotation runs miss). They reach nothing new in
``fn_spec_ctx`` (4 lines and 2 branches still missed) or ``fn_spec_draft`` (16 lines and 5 branches
still missed, among them the depth of zero), nor the drain's value delay in
``fn_tensor_drain``, at which no test aims. A second measurement after the
planned-read test got its aborts at the read's answer and after START, with
``tb_fn_spec`` and ``tb_fn_spec_parallel_faults`` as the base, still found
the same 4 lines of ``fn_spec_ctx`` missed, so the abort that drops a planned
history read is not reached by that test. The whole CI subset (71 runs,
see `Coverage in CI`_) reaches every line and branch of ``fn_spec_ctx``, so
another test of the subset reaches the drop. Which one was not traced.

Formal proofs
-------------

``make formal`` runs every job file in ``formal/sby`` with SymbiYosys. Yosys
reads the RTL with ``read_slang`` and ``FORMAL`` defined, and the target fails
unless every task ends in PASS, so an error, an undecided result or a job past
``FORMAL_TIMEOUT`` (600 s) fails it.

The properties of a block live in a checker module in ``formal/props`` that is
bound into the block. With ``FORMAL`` defined the checker holds the proof form
of each property, an immediate assertion of one expression, together with
reset held in the first cycle and the assumptions on the block's inputs.
Otherwise it holds the same properties as concurrent SVA with implications,
which run in the simulator whenever the checker is in a test's file list. The
FIFO and the skid buffer are compared with a reference queue kept in the
checker, which shows that nothing is lost, duplicated or reordered. The
arbiter checker counts the grants accepted for others while a request waits.
The tracker checkers keep the set of IDs between the address handshake and
the last response, and assume that the memory answers only those. The
blocks' own assertions stay out of the proofs, because ``read_slang`` defines
``SYNTHESIS``, which turns the assertion macros off.

.. list-table::
   :header-rows: 1

   * - Job
     - Sizes
     - Properties
     - SVA form runs in
   * - ``fn_fifo``
     - 4 bits wide, depth 2 and 4
     - valid exactly while the reference holds data, head in order, count
       equal to the reference, ready while there is room, nothing accepted
       while full
     - ``tb_fn_fifo``
   * - ``fn_skid``
     - 4 bits wide
     - valid exactly while the reference holds data, head in order, ready
       exactly while the skid register is free
     - ``tb_fn_fifo``
   * - ``fn_arb_rr``
     - 3, 4 and 5 requesters
     - at most one grant, granted only to a requester, a grant whenever one
       requests, grant index agrees, a waiting request is granted after at
       most N - 1 accepted grants to others
     - ``tb_fn_arb_rr``
   * - ``fn_sched_counters``
     - 4 x 4 counters of 4 bits, as built
     - clear, completion adds one, issue takes one, an issue and a completion
       of one counter in the same cycle leave it unchanged, a full counter
       holds and raises ``overflow_o`` unless cleared, ``overflow_o`` only on
       such a wrap, ``nonzero_o`` and ``all_zero_o`` agree with the counts
     - ``tb_fn_sched``
   * - ``fn_dma_rd_port``
     - 16 trackers, as built
     - no AR carries an ID that is outstanding, a new burst takes an idle
       tracker, every outstanding ID holds its tracker, every read beat
       finds a valid tracker
     - ``tb_fn_dma``
   * - ``fn_dma_wr``
     - 16 trackers, as built
     - no AW carries an ID that is outstanding, a new burst takes an idle
       tracker, every outstanding ID holds its tracker
     - ``tb_fn_dma``
   * - ``fn_sched_squash``
     - the whole scheduler of both contexts as built (queues of 8, 16
       outstanding per queue, 4 x 4 counters of 4 bits, 8-bit epochs), with
       the program banks replaced by free outputs
     - the squash rules of the scheduler, listed under `Squash rules`_
     - ``tb_fn_sched``
   * - ``fn_dma_wr_squash``
     - 16 trackers, as built
     - a started data write keeps its context busy until its response, no
       data burst starts in an abort cycle of its context, an old-epoch
       response raises no fault
     - ``tb_fn_dma``
   * - ``fn_dma_rd_port_squash``
     - 16 trackers, as built
     - an old-epoch data beat reaches its scratchpad lane with the write
       cleared and raises no fault, a current one is written, a tracker
       records the epoch of its burst
     - ``tb_fn_dma``
   * - ``fn_dma_kv_align_squash``
     - 32 K rows, as built, with the staging RAMs replaced by free read data
     - a K row whose context was aborted while it was held is read out with
       the write cleared, one never aborted is written, a held row keeps the
       realigner busy
     - ``tb_fn_dma``
   * - ``fn_vqdec_rd_squash``
     - 16 trackers and copy queues of 8, as built
     - an old-epoch NMS beat writes no index or codebook FIFO place, queues no
       copy word and raises no fault, a copy word leaves its queue only in its
       context's current epoch, a word shown on a TB write lane keeps its
       context busy, a tracker records the context and epoch of its burst
     - ``tb_fn_vqdec``

Every proof is unbounded, and all of them pass. Most use the ``abc pdr``
engine and have no depth. The two jobs on queued read words under `Squash
rules`_ are proved by k-induction (``smtbmc`` with Yices) to depth 8, with
invariants that make their properties inductive. Each property was also shown
to fail on a planted fault before it was kept, for example a read pointer that
skips an entry, a priority that no longer rotates, a counter that adds on a
meet, and a tracker freed before its last beat. The checkers run in the
simulator and in Verilator in the tests named above, all of which pass.

``make formal`` took about 15 seconds on a quiet machine for the first nine
proofs, the two tracker proofs being the longest. With the squash proofs it
takes the times of the table under `Squash rules`_.

Squash rules
~~~~~~~~~~~~

The squash sequence of :doc:`interface` ("Squash and abort") is split over
the units that hold each part of it, and each part is a property of the unit
that holds it. A squash and an abort take the same path in the scheduler, so
every property below holds for both. Read data, errors and completions are
*old* when they belong to a burst or command of another epoch than the
context's current one, or to a burst that was started before its context was
aborted, which also covers an epoch value that has wrapped.

.. list-table::
   :header-rows: 1

   * - Rule
     - Property (job)
   * - An old-epoch read response never writes a buffer.
     - ``old_beat_not_written`` (``fn_dma_rd_port_squash``): a data beat of
       an old burst is pushed to its scratchpad lane with the write flag
       clear, so it only reports its unit; ``current_beat_written``: a beat
       of the current epoch is written. ``aborted_row_not_written``
       (``fn_dma_kv_align_squash``): the K realigner reads out a row whose
       context was aborted while the row was held with the write flag
       clear. ``old_beat_no_fifo_write``, ``dropped_beat_no_fifo_place`` and
       ``old_beat_no_copy`` (``fn_vqdec_rd_squash``): an old NMS beat, or one
       that meets the abort of its context, writes no index or codebook FIFO
       place and queues no copy word, and ``copy_word_current``: a queued copy
       word leaves for the TB write lane only in its context's current epoch.
       ``queued_old_not_written`` and ``queued_current_written``
       (``fn_dma_rd_port_lanes``, ``fn_dma_kv_align_words``): a word that
       waits in a lane FIFO, in the realigner's read pipeline or in its output
       FIFO across an abort of its context leaves without the write flag, and
       a word that stays current is written.
       The ``old_beat_no_fault`` properties of all three and
       ``old_response_no_fault`` (``fn_dma_wr_squash``): an old response
       raises no fault.
   * - An old-epoch completion never writes a counter.
     - ``completion_current`` (``fn_sched_squash``): a counter changes only
       for a completion that carries the context's current epoch, and
       ``no_completion_while_squashing``: none changes from the squash to
       squash done.
   * - A squashed context issues nothing between the squash request and
       squash done.
     - ``squash_starts_at_once``: a taken squash starts (kills fetch, decode
       and the queues) in the cycle it is taken. ``no_issue_while_squashing``:
       from the next cycle up to and including squash done, no command of the
       context is presented on any LD, ST, DWL or CMP port, and
       ``no_launch_while_squashing``: no launch of the context is taken before
       squash done.
   * - Squash done only with no write outstanding and no engine busy for the
       context.
     - ``done_when_drained`` (``fn_sched_squash``): squash done follows a
       cycle in which ``dma_wr_busy_i`` and ``engine_busy_i`` of the context
       were low, ``done_only_when_squashing``: only in a squash, and
       ``done_counters_clear``: with the counters cleared.
       ``busy_while_outstanding`` (``fn_dma_wr_squash``): every data burst
       that the write manager has started keeps ``busy_o`` of its context high
       until its write response, and ``no_start_in_abort``: none starts in an
       abort cycle of its context. ``queued_beat_busy`` and
       ``waiting_word_busy`` (``fn_dma_rd_port_lanes``,
       ``fn_dma_kv_align_words``): a word queued for the scratchpad keeps the
       read side busy for its context until it leaves. ``shown_word_busy`` (``fn_vqdec_rd_squash``)
       and ``held_row_busy`` (``fn_dma_kv_align_squash``): a copy word that
       waits on a TB write lane, which it keeps also after an abort, and a held
       K row keep their unit busy.
   * - A counter never goes below zero or past 15 without the overflow fault.
     - ``no_underflow`` (``fn_sched_squash``): no issue takes a counter at
       zero. ``overflow_recorded``: a completion that would take a counter of
       a running context past 15 is recorded two cycles later as cause 7 of
       that context, and the counter then holds at 15 (``wrap_holds`` and
       ``overflow_flagged`` of ``fn_sched_counters``).

The trackers hold the epoch of their burst from the cycle after the issue
(``tracker_records_issue``), and ``fn_dma_rd_port`` and ``fn_dma_wr`` show
that a tracker in use is never issued again, so a beat is judged by the
burst it belongs to. The scheduler's write and busy inputs come from the DMA
write side, whose busy covers every started data burst, and no command
reaches the DMA between the squash and squash done, so no write of the
context is outstanding at squash done. The engines' busy outputs are their
own: the proofs cover the decompressor's copy lanes and the K realigner, not
the tensor, vector and rotation engines.

The properties of the lane FIFOs and of the realigner's words keep a shadow of
each queue in the checker, with the context of each word, its write flag and
whether it has become old. Both checkers use the same shadow module
(``formal/props/fn_squash_queue_shadow.sv``), which also compares itself
with the queue it follows for the induction invariants, and the realigner's
checker adds the words of its read and combine stages to what the shadow
holds. The
properties hold while the scheduler keeps to its side of the protocol: the
epoch of a context changes exactly in the cycles that ``abort_i`` pulses, and
a context is not aborted again while one of its old words still waits. The
checker watches that contract and the two properties are stated under it, so
they are not weakened elsewhere. The contract holds in ``fn_npu`` because the
read side's busy is part of ``engine_busy_i``, which squash done waits for
(``done_when_drained``), and a new abort needs a new step.

These two jobs (``fn_dma_rd_port_lanes`` and ``fn_dma_kv_align_words``) are
proved by k-induction. The ``abc pdr`` engine did not decide them in 30
minutes. With the invariants below it had still not decided five of the 15
properties of the lane job after four minutes, because it proves each
assertion on its own and does not use the others as lemmas. The induction
uses the invariants as lemmas. Each is an assertion of its own and is proved
with the rest:

* The shadow's pointers equal those of the FIFO, its entries are valid
  exactly from the read pointer up to the count, and each valid entry has the
  write flag and context of the FIFO entry of the same index.
* A valid shadow entry to be written holds the epoch of the cycle before if
  it is not old. If it is old, its epoch differs from that one for as long as
  the contract is kept, because its context is then neither aborted nor
  given a new epoch while the word waits.
* The count of ``fn_dma_ctx_count`` for a context equals the number of valid
  shadow entries of that context to be written.
* The FIFO count is at most the depth and the write pointer is the read
  pointer plus the count. In the realigner the FIFO count plus the words in
  the read and combine stages is at most 4, which is the reader's credit rule.
* The checker's flags of trackers and rows equal the block's (``tracked_q``
  and ``valid_q``, ``aborted_q`` and ``stale_q``). In the realigner, the read
  and combine stages keep the context and the epoch relation of the FIFO
  entries in the same way.
* No word waits in the first cycle after reset, before the shadow has seen an
  epoch.

With these lemmas the induction succeeds at its second step. The base case
runs to depth 8, deeper than the first failure of each planted fault below.
Being unbounded, the proofs also cover a full lane FIFO of eight beats, which
the earlier bounded runs of 14 cycles from reset did not reach.

The realigner still stages an old K word into its own row's slots of the
staging RAM, so the row can count its words and be freed. This writes no
buffer that a step reads.

.. list-table:: Squash proofs (``make formal``)
   :header-rows: 1

   * - Job
     - Result
     - Kind
     - Wall time
     - CPU time
   * - ``fn_sched_squash``
     - PASS, 50 properties
     - unbounded
     - 130 s
     - 76 s
   * - ``fn_dma_wr_squash``
     - PASS, 4 properties
     - unbounded
     - 26 s
     - 14 s
   * - ``fn_dma_rd_port_squash``
     - PASS, 4 properties
     - unbounded
     - 41 s
     - 25 s
   * - ``fn_dma_kv_align_squash``
     - PASS, 3 properties
     - unbounded
     - 33 s
     - 25 s
   * - ``fn_vqdec_rd_squash``
     - PASS, 9 properties
     - unbounded
     - 28 s
     - 16 s
   * - ``fn_dma_rd_port_lanes``
     - PASS, 16 properties
     - unbounded, k-induction
     - 33 s
     - 19 s
   * - ``fn_dma_kv_align_words``
     - PASS, 17 properties
     - unbounded, k-induction
     - 10 s
     - 6 s

The times are those of a whole ``make formal NPROC=2``, which passed all 16
tasks in 373 s while other work kept the shared 8-core machine at a load of
14 to 60. The properties of the two induction jobs include their invariants
(8 of the lane job and 10 of the realigner's). Both jobs were also run as
cover jobs to depth 16, and a dropped old word and a written current word are
reached at step 5 in the lane job and at step 7 in the realigner's, so the
assumptions leave those cases open.

Before they were kept, the properties were run on planted faults, one at a
time on a copy of the RTL, and each fault was found by the property named:
queues that an abort does not empty (``no_issue_while_squashing``),
completions taken without their epoch (``completion_current``), an issue that
ignores its counters (``no_underflow``), a write busy that leaves out the
trackers (``busy_while_outstanding``), a write error judged without its epoch
(``old_response_no_fault``), a data burst started in an abort cycle
(``no_start_in_abort``), a read lane write flag that is inverted
(``current_beat_written``), trackers that an abort does not mark
(``old_beat_no_fault``), realigner rows that an abort does not mark or that
stay marked when reused (``aborted_row_not_written``, ``clean_row_written``),
NMS beats that reach the FIFOs or the copy lanes although old or aborted
(``dropped_beat_no_fifo_place``, ``old_beat_no_copy``) and a copy lane that
does not keep its context busy (``shown_word_busy``). For the two induction
jobs, a lane FIFO and a realigner output FIFO whose head is written without
the epoch check fail ``queued_old_not_written`` in the base case, at step 5
and step 7. A lane count that takes every popped beat, also one not to be
written, fails ``queued_count``, and a realigner write busy that leaves out
the combine stage fails ``waiting_word_busy``, both in the base case. An
overflow needs sixteen completions in a row, deeper than the prover found a
counterexample in the time given, so ``overflow_recorded`` was shown to fail
in ``tb_fn_sched`` instead, whose overflow case fires it on every seed when
the overflow does not reach the fault record. The prover stops at the first
property that fails, so the others of a job were not each shown to fail alone.

The squash checkers run in the simulator in the tests named in the table above,
``tb_fn_sched``, ``tb_fn_dma`` and ``tb_fn_vqdec``, all of which pass with
them; the scheduler's and the decompressor's also run in Verilator, whose
build of ``tb_fn_dma`` was not run again.

``tb_fn_dma_abort_queued`` shows the same rules on the whole DMA with real
traffic. It holds both DMA write lanes off the scratchpad while a LOAD2D of
context 1 fills its lane FIFOs, aborts the context and checks that:

* the read side is busy for the context right after the abort,
* each lane still shows the word it showed before the abort, because a shown
  request stays until taken,
* once the lanes are let go, its busy falls within 16 cycles, because the other
  old words leave without a bank,
* no word to write is offered in the 30 cycles after that, and
* the only words that land in the load's TB region from the abort on are the
  words the lanes showed at the abort, each once.

It then does the same with lane 1 alone held during a K window load, where the
words wait in the realigner. On the RTL before the epoch check of queued words
it fails every one of these checks. It passes on seeds 1 to 3. Before the
realigner read out a stale row once its issued words were back, it failed on
seeds 2 and 3 at the load that follows, because the abort had dropped the
later bursts of a K row and the row, with its unit, was held for good.

The assumptions are those of the block's environment in ``fn_npu``: reset in
the first cycle, the memory answering only IDs it was given, a burst issued
only into room, and the realigner given only free rows. The program banks of
the scheduler and the realigner's staging RAMs are replaced by modules in
``formal/stubs`` whose outputs are free in every cycle, so the proofs hold for
every program and every RAM content. No unit here has a size parameter (their sizes are
package constants), so every proof runs at the size that is built.

Equivalence
-----------

``make eq`` proves with the equivalence checker that each unit's synthesized
netlist (``make synth-UNIT``) does what its RTL does, and then does the same
for the routed netlist that layout writes (``6_final.v`` of
``make pnr-UNIT``). The RTL is read as a word-level reference in which the RAM
macros are black boxes, so the macros are compared at their pins. Registers
may be merged, copied or moved, and every power-up state of the netlist must
act as some power-up state of the RTL once both have seen the same inputs.
The intermediate netlists of synthesis guide the search but are not trusted.

An x in the RTL, such as a read past the end of a non-power-of-two array
(``fn_spec_hist``, line 138), may be any value in the netlist, so the check
of such a unit lets any value stand for it. Only a proof counts: a difference,
a refused input or no answer within ``EQ_BUDGET`` (1,800 s) fails the target,
and a unit without a routed netlist fails its ``eq-routed-UNIT`` step.

Three lists in the Makefile say what ``make eq`` runs. ``EQ_UNITS`` holds the
units whose whole netlist is proved, ``EQ_PARTS_UNITS`` those proved part by
part, and ``EQ_ROUTED_UNITS`` those whose routed netlist is proved. The
rotation, vector and tensor units (250,000 to 540,000 cells) are only proved
part by part, and ``fn_spad``, ``fn_rot``, ``fn_vec`` and ``fn_tensor`` are
not in ``EQ_ROUTED_UNITS`` (see below). A layout made in another tree is
checked with ``make eq-routed-UNIT PNR_OUT=DIR``.

Every result below is for the RTL of this tree, with two exceptions. The
``fn_regs`` rows were run before its ARM loading bit changed, and after that
change ``make eq-fn_regs`` and ``make eq-routed-fn_regs`` (on a new
``make pnr-fn_regs``) proved again. The ``fn_vec`` rows were run before its
lane settings registers were marked to be kept apart in synthesis, an
attribute that changes no function, and they were not run again. The checks
ran with one checker thread each, two at a time, on the shared 8-core machine
at a load of 9 to 32. The times are those of the check alone, and synthesis
comes on top.

.. list-table:: ``make eq-UNIT``, synthesized netlists
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Result
     - Time (s)
   * - ``fn_fault``
     - 1,183
     - 0
     - proved
     - 2
   * - ``fn_spec``
     - 22,277
     - 0
     - proved
     - 24
   * - ``fn_regs``
     - 42,116
     - 0
     - proved
     - 97
   * - ``fn_vqdec``
     - 54,915
     - 56
     - proved
     - 189
   * - ``fn_sched``
     - 79,505
     - 8
     - proved
     - 154
   * - ``fn_dma``
     - 97,847
     - 16
     - proved
     - 290
   * - ``fn_spad``
     - 172,952
     - 224
     - proved
     - 774

The earlier runs of ``fn_vqdec`` and ``fn_dma`` had no answer within 1,800 s
at a load of 90 to 120, where the checker got 75 s of CPU time in 1,800 s.
On the quieter machine both whole netlists proved with 84 s and 147 s of CPU
time.

.. list-table:: ``make eq-routed-UNIT``, routed netlists
   :header-rows: 1

   * - Unit
     - Layout
     - Result
     - Time (s)
   * - ``fn_fault``
     - from a synthesized netlist equal to that of this RTL
     - proved
     - 12
   * - ``fn_spec``
     - from a synthesized netlist equal to that of this RTL
     - proved
     - 117
   * - ``fn_regs``
     - from this RTL, with the CTX_STATUS drain bits
     - proved
     - 258
   * - ``fn_vqdec``
     - from this RTL, second run, with hold repaired to a 20 ps margin
     - proved
     - 94
   * - ``fn_dma``
     - from this RTL
     - proved
     - 525
   * - ``fn_vec``
     - from this RTL
     - no answer within 1,500 s (fails)
     - 1,500
   * - ``fn_sched``
     - from this RTL, laid out again after the first try below
     - proved
     - 100

The routed netlists come from layout runs made beside these checks in a
separate build folder (``PNR_OUT``). The synthesized netlist that each
layout started from (``1_2_yosys.v``) is equal, byte for byte, to what
``make synth-UNIT`` gives here for ``fn_fault``, ``fn_spec``, ``fn_regs``,
``fn_vqdec`` and ``fn_dma``. ``fn_fault`` and ``fn_spec`` were laid out before
the latest RTL changes, which did not alter their netlists. The first
``fn_vqdec`` layout of this RTL proved as well (142 s), and the table gives the
second, which replaced it. The first routed ``fn_sched`` checked was laid out before the scheduler's
epoch hold input was removed, so its netlist had the port ``epoch_hold_i``
that the RTL no longer has, and the checker refused it (exit 3). After
``make pnr-fn_sched`` was run again on this RTL, ``make eq-routed-fn_sched``
proved in 100 s.

The ``fn_vec`` layout (336,532 cells from synthesis) finished late, so its
check took the synthesis stages of the layout's own run as hints, whose file
list and netlist equal this tree's, and ran with ``EQ_BUDGET=1500``. It had no
answer (19,301 compare points still open, among them the write data pins of
the output writer's RAM macros), so ``fn_vec`` stays out of
``EQ_ROUTED_UNITS``. An earlier try stopped after about 540 s when the shared
disk filled. The layouts of ``fn_spad`` and
``fn_rot`` had not finished when these checks were made and ``fn_tensor`` has
none, so their routed netlists are not checked either.

Part by part
~~~~~~~~~~~~

A unit that is too large to prove whole, or that we want proved in smaller
pieces as well, is proved one submodule at a time by
``make eq-parts-UNIT``. The unit is synthesized again with the submodules
listed in ``EQ_PARTS_UNIT`` kept apart. Each module of that netlist is then
proved against its own RTL module with the other listed submodules as boxes,
and last the unit's top, in which every listed submodule is a box compared at
its pins. Synthesis may write several copies of a kept module, such as
``fn_vqdec_gen$1`` for the second context's burst generator or one
``fn_fp32_mul`` for each lane of the rotation unit's output stage, and every
copy is proved against the one RTL module. A module that synthesis writes once
and instantiates several times, such as ``fn_vec_lane``, is proved once.

Only modules without parameters are kept apart, because every copy is proved
against the RTL module with its default parameters. The FIFOs, skid buffers,
arbiters and RAM wrappers therefore stay inside the parts that use them.

The kept run writes its synthesis stages flat, so these proofs have no hints.
A part named in ``EQ_HINTS_UNIT`` is synthesized alone as well, and the stages
of that run guide the proof of each of its copies. We do this only for
``fn_dma_wr``. Without hints it had no answer within 1,800 s on the loaded
machine ("no relation between the registers was found"), and with them it
proved in 128 s. The same hints slowed the proof of ``fn_dma_rd``, which we
stopped without an answer after about 720 s, where it proves in 249 s without
them. So they are given part by part.

Note that this proves the netlist with the hierarchy kept, not the flat
netlist of ``make synth-UNIT`` that layout and gate-level simulation take.
Both come from the same RTL and the same script, and differ only in the
boundaries that synthesis may optimize across.

.. list-table:: ``make eq-parts-UNIT``, control units, 1,800 s for each proof
   :header-rows: 1

   * - Module
     - Copies
     - Cells
     - Result
     - Time (s)
   * - ``fn_vqdec_gen``
     - 2
     - 2,532 and 2,533
     - proved, both copies
     - 6 and 10
   * - ``fn_vqdec_rd``
     - 1
     - 28,478
     - proved
     - 129
   * - ``fn_vqdec_books``
     - 1
     - 2,063
     - proved
     - 7
   * - ``fn_vqdec_stream``
     - 1
     - 19,056
     - proved
     - 26
   * - ``fn_vqdec`` with 5 boxes
     - 1
     - 255
     - proved
     - 5
   * - ``fn_dma_hist``
     - 1
     - 5,411
     - proved
     - 14
   * - ``fn_dma_rd``
     - 1
     - 69,495
     - proved
     - 253
   * - ``fn_dma_wr``, with hints
     - 1
     - 23,179
     - proved
     - 130
   * - ``fn_dma`` with 3 boxes
     - 1
     - 635
     - proved
     - 10

The cell counts are each module's own, with the boxes and RAM macros not
counted. The time of each proof includes writing its reference.
``make eq-parts-fn_vqdec`` took 258 s in all, synthesis included, and
``make eq-parts-fn_dma`` 589 s.

The datapath units split into their stages and their floating-point
operators. Their check ran with ``EQ_BUDGET=600``, so each proof had 600 s.

.. list-table:: ``make eq-parts-UNIT EQ_BUDGET=600``, datapath units
   :header-rows: 1

   * - Unit
     - Proofs
     - Result
     - Longest proofs (s)
     - Checking, in all (s)
     - Make target in all (s)
   * - ``fn_rot``
     - 75
     - every one proved
     - ``fn_rot_mix`` 272, ``fn_rot`` 145, ``fn_rot_fwht`` 96
     - 1,707
     - 2,244
   * - ``fn_vec``
     - 49
     - every one proved
     - ``fn_vec_exp`` 297, ``fn_vec_transpose`` 104, ``fn_vec_feed`` 65
     - 999
     - 1,907
   * - ``fn_tensor``
     - 48
     - 46 proved, ``fn_tensor_array`` and ``fn_tensor_wfetch`` no answer
       (fails)
     - ``fn_tensor_array`` 618, ``fn_tensor_wfetch`` 537, ``fn_tensor_scales`` 29
     - 1,487
     - 2,173

.. list-table:: Parts of the datapath units, ``EQ_BUDGET=600``
   :header-rows: 1

   * - Module
     - Copies in ``fn_rot``, ``fn_vec``, ``fn_tensor``
     - Cells of one copy
     - Result
     - Time of one proof (s)
   * - ``fn_fp32_mul``
     - 17, 4, 16
     - 1,908 to 2,001
     - proved, every copy
     - 5 to 32
   * - ``fn_fp32_add``
     - 0, 17, 8
     - 1,110 to 1,143
     - proved, every copy
     - 4 to 17
   * - ``fn_fp16_to_fp32``
     - 17, 17, 9
     - 132 to 144
     - proved, every copy
     - 4 to 24
   * - ``fn_fp32_to_fp16``
     - 1, 2, 0
     - 199 to 201
     - proved, every copy
     - 4 to 18
   * - ``fn_fp32_to_int8``
     - 16, 1, 0
     - 133 to 136
     - proved, every copy
     - 4 to 13
   * - ``fn_int32_to_fp32``
     - 16, 0, 8
     - 541 to 563
     - proved, every copy
     - 4 to 21
   * - ``fn_vec_rcp``
     - 1, 2, 0
     - 1,889 to 1,924
     - proved, every copy
     - 10 to 23
   * - ``fn_vec_qscale``
     - 1, 1, 0
     - 1,385 to 1,390
     - proved, every copy
     - 7 to 16
   * - ``fn_vec_exp``
     - 0, 1, 0
     - 4,380
     - proved
     - 297
   * - ``fn_vec_rsqrt``
     - 0, 1, 0
     - 3,230
     - proved
     - 27
   * - ``fn_rot_convert``
     - 1, 0, 0
     - 9,489
     - proved
     - 15
   * - ``fn_rot_fwht``
     - 1, 0, 0
     - 56,805
     - proved
     - 96
   * - ``fn_rot_mix``
     - 1, 0, 0
     - 80,536
     - proved
     - 272
   * - ``fn_rot_post``
     - 1, 0, 0
     - 15,725
     - proved
     - 25
   * - ``fn_rot_track``
     - 1, 0, 0
     - 2,608
     - proved
     - 24
   * - ``fn_rot``
     - 1, 0, 0
     - 36,314
     - proved
     - 145
   * - ``fn_vec_lane``
     - 0, 1, 0
     - 887
     - proved
     - 5
   * - ``fn_vec_token``
     - 0, 1, 0
     - 29,382
     - proved
     - 59
   * - ``fn_vec_feed``
     - 0, 1, 0
     - 46,346
     - proved
     - 65
   * - ``fn_vec_transpose``
     - 0, 1, 0
     - 16,359
     - proved
     - 104
   * - ``fn_vec_output``
     - 0, 1, 0
     - 11,301
     - proved
     - 21
   * - ``fn_vec_ctrl``
     - 0, 1, 0
     - 7,389
     - proved
     - 25
   * - ``fn_vec``
     - 0, 1, 0
     - 304
     - proved
     - 8
   * - ``fn_tensor_wfetch``
     - 0, 0, 1
     - 32,590
     - no answer within 600 s
     - 537
   * - ``fn_tensor_afetch``
     - 0, 0, 1
     - 9,126
     - proved
     - 9
   * - ``fn_tensor_scales``
     - 0, 0, 1
     - 18,697
     - proved
     - 29
   * - ``fn_tensor_issue``
     - 0, 0, 1
     - 7,094
     - proved
     - 11
   * - ``fn_tensor_array``
     - 0, 0, 1
     - 396,979
     - no answer within 600 s
     - 618
   * - ``fn_tensor_drain``
     - 0, 0, 1
     - 18,999
     - proved
     - 17
   * - ``fn_tensor``
     - 0, 0, 1
     - 7,551
     - proved
     - 6

The floating-point multipliers, whose RTL spells out the carry-save tree,
proved in 5 to 32 s a copy. The two parts of
``fn_tensor`` that had no answer are the open items of ``make eq``:

* ``fn_tensor_wfetch`` ended with "no relation between the registers was
  found", as ``fn_dma_wr`` did. The stages of its own synthesis run did not
  help it, and a run with them had no answer within 600 s either. Neither
  had a run that named the reset (``rst_ni``), which would have proved the
  netlist only from reset and not from every power-up state. That run was
  made by hand on the same inputs and is not part of ``make eq``.
* ``fn_tensor_array`` holds the 1,024 multipliers and INT32 accumulators of
  the MAC array in one module of 396,979 cells. At 600 s, 48,039 of its
  168,309 compare points were still open.
  The same proof run alone with a budget of 2,700 s (1,820 s of CPU time)
  had no answer either.

Gate-level simulation
---------------------

``make gatesim`` runs the unit testbenches of the five control units on their
synthesized netlists, one seed each (seed 1). The simulator reads the netlist
with the PDK's RVT cell models and its empty fill and tap cells, with timing
paths and checks off, so every register starts unknown and only reset can
clear it. ``scripts/gatesim.py`` writes each file list: the unit's packages,
the netlist, the testbench without the unit's RTL, the shared checker
``fn_known_check`` and the unit's own file from ``dv/gatesim``, which is bound
into the netlist. Binds into the unit's submodules, such as the cover module
of ``fn_regs_ctx``, are left out because the flat netlist has no such modules.

The checker samples the unit's control outputs (valid, ready, busy, abort,
fault and state flags) on every clock edge from the first edge after reset
was applied and released, and fails the run on any unknown bit. It also
fails if reset never came. Data outputs are not checked, because data
registers have no reset. A unit's file only declares those outputs with their
types and passes them as one concatenation to the ``FN_KNOWN_OUTPUTS`` macro
of ``fn_known.svh``, which sizes and instantiates the checker. The typed ports
are kept because some outputs are fields of a struct port (the ready and
valid bits of ``s_axil_rsp_o``, say), which the netlist has as a flat vector.
The checker was shown to fire on a copy of the ``fn_spec`` netlist in which
no register is reset, and the shared one on ``fn_fault`` with an unknown bit
added to its outputs.

.. list-table:: ``make gatesim``, synthesized netlists from unknown state
   :header-rows: 1

   * - Test
     - Cycles checked after reset
     - Result
     - Run time (s)
   * - ``tb_fn_sched_gates``
     - 62,863
     - pass
     - 25.5
   * - ``tb_fn_spec_gates``
     - 185,254
     - pass
     - 13.9
   * - ``tb_fn_fault_gates``
     - 60,000
     - pass
     - 2.0
   * - ``tb_fn_regs_gates``
     - 837
     - pass
     - 3.9
   * - ``tb_fn_vqdec_gates``
     - 110,965
     - pass
     - 58.1

The figures are from the shared checker, on netlists synthesized again after
the CTX_STATUS change, at a load of about 30 on 8 cores.

``tb_fn_regs`` checks the wrap of the cycle counter by forcing a register of
the RTL, which the netlist does not have under that name. With
``FN_GATE_LEVEL`` defined, as ``make gatesim`` does, that check is left out.
The routed netlists were not simulated at gate level.

Whole design
~~~~~~~~~~~~

``make gatesim-top`` runs one short decode on the netlist that ``make synth``
writes, with the units kept apart in it. The testbench ``tb_fn_npu_gates``
judges the run at the ports only, because the netlist has none of the RTL's
internal signals: the port monitor checks every committed token and KV access
against the case, and at the end the testbench reads COMMITTED, GENERATED,
STATUS and both FAULT_INFO registers and compares the token history in LPDDR
with the model's. ``dv/gatesim/fn_npu_known.sv`` is bound into the netlist
and fails the run if a handshake output or ``irq_o`` is unknown in any cycle
after reset. ``scripts/gatesim.py`` opens the testbench's nested file lists
under ``dv/`` so that the harness's RTL list and its binds are left out. The
case is a target-only decode of a one-layer rotated target of hidden 64, FFN
448 and vocabulary 1,024, with a one-token prompt and two generated tokens,
and no draft armed.

.. list-table:: ``make gatesim-top``, seed 1
   :header-rows: 1

   * - Netlist
     - Result
     - Cycles
     - Run time
   * - RTL, for comparison (random start state)
     - pass, both tokens equal the model
     - 18,758 to done, CYCLES 18,751
     - 56 s
   * - ``make synth`` netlist, 1,667,384 cells, from unknown state
     - pass, both tokens equal the model, handshake outputs known over 19,184
       cycles
     - 18,759 to done, CYCLES 18,751
     - 970 s, 3.8 GB of memory

The checker was shown to fire on a copy of the netlist in which the reset
input of ``u_regs`` is tied high. It reported unknown outputs in 2,990 of
2,990 cycles after reset, and the run, cut by ``+cycles=3000``, failed.

Started from an all-unknown state in RTL simulation instead of random
values, the same decode passes, but the known-value assertions of the
arithmetic units (``fn_fp32_add``, ``fn_fp16_to_fp32``, ``fn_fp32_to_fp16``
and others) fail 66,262 times. They fire in unused token lanes, such as the
activation scales of lanes 1 to 7 in the tensor engine during one-token
steps, which carry TB contents that the step never wrote. Every other
top-level test starts ``fn_npu`` from random values, which hides this.

The RTL row comes from the same list run through the RTL flow
(``scripts/run_tests.py --list dv/gatesim/tests_top.list`` with the commands
of ``make test``).

Mutants
-------

Eighty deliberate one-line faults check that the unit tests can fail. They
are kept in ``dv/mutants.tsv`` with the old and new text of each line and the
test that has to catch the fault. ``scripts/mutants_draw`` picks the lines
with ``shuf`` from a fixed random source, half of them in control logic, and
takes each fault from a fixed list of operators. The table was committed
before any run. A row leaves it only when its mutant does not build or its
line is gone, and a replacement is drawn with a new seed and the same kind of
line (``--seed`` and ``--kind``), so ids are never reused. The old text of
every row is kept exactly, so a row whose line has moved, as lines of the
scheduler, the speculation controller, the DMA and the decompressor will when
other work is merged, is found again by its text.

The first 30 rows were drawn from every unit. The other 50 (M036 to M096)
were drawn in proportion to each unit's lines of RTL, from the scheduler (7),
the DMA (10), the speculation controller (7), the tensor engine (7), the
rotation unit outside ``fn_rot_scale`` (5), the decompressor (5), the common
library (5), the register port (3) and the fault unit (1). The vector unit,
the scratchpad and ``fn_rot_scale`` were left out, and so were the lines of
the register port and the DMA that name ``rst_ni`` or lie in a reset branch,
because other work rewrites them (``--exclude`` and ``--skip-reset``). Eleven
of them (M036 to M039, M041, M042, M044 to M046, M086 and M087) were drawn
only from lines of the squash, epoch, abort, rollback and window-floor logic of
the scheduler, the DMA, the decompressor and the speculation controller
(``--match``, with the pattern in the commit that drew them). Each draw took
as many control lines as data lines, so 25 of the 50 are control faults. The
common library's rows name the test of their file, and the speculation
controller's squash rows ``tb_fn_spec_parallel``, where squashes happen
(``GLOB=TEST`` pairs in place of the test). Eleven draws did not build and were
replaced (M040, M043, M048, M049, M071, M073, M075, M077, M084, M085 and M090
by M086 to M096); most swapped a name for one that does not exist.

``scripts/mutants_run`` applies each row to a copy of the tree under the
build folder and runs the row's test one seed at a time, up to the first
seed that fails. A failing seed, including the testbench's cycle watchdog,
kills the mutant, while a build error or a wall-clock time-out does not.
A mutant run ends each simulation at its first error, so a run that has already failed is not cut short by the wall clock
and counted as a time-out, as M030 and M045 first were on the loaded
machine. A mutant that survives needs a new check in its test, an
equivalence proof under ``formal/mutants`` (the note ``equivalent: <file>``),
or, for at most two rows, a waiver with a reason (``waived: <reason>``). An
``.eqy`` proof compares the clean and the mutated tree with eqy. An ``.sby``
proof shows with SymbiYosys that the signal the mutant changes always equals
what the clean line computes, or that the cycles in which the two differ are
never read, which is how a register kept through reset is settled when eqy
would have to match the two trees' reset states. ``IDS=M036-M096`` runs
chosen rows of the named units.

.. list-table:: Mutants per unit
   :header-rows: 1

   * - Unit
     - Tests
     - Rows
     - Killed
     - Equivalent
     - Waived
     - Open
   * - common
     - ``tb_fn_fifo``, ``tb_fn_fp32``, ``tb_fn_arb_rr``, ``tb_fn_fp_cvt``,
       ``tb_fn_ram``
     - 8
     - 7
     - 1
     - 0
     - 0
   * - regs
     - ``tb_fn_regs``
     - 6
     - 5
     - 0
     - 1
     - 0
   * - sched
     - ``tb_fn_sched``
     - 11
     - 8
     - 3
     - 0
     - 0
   * - dma
     - ``tb_fn_dma``
     - 13
     - 11
     - 1
     - 1
     - 0
   * - spad
     - ``tb_fn_spad``
     - 3
     - 3
     - 0
     - 0
     - 0
   * - tensor
     - ``tb_fn_tensor``
     - 11
     - 8
     - 3
     - 0
     - 0
   * - vec
     - ``tb_fn_vec``
     - 10
     - 9
     - 1
     - 0
     - 0
   * - spec
     - ``tb_fn_spec``, ``tb_fn_spec_parallel``, ``tb_fn_spec_argmax``
     - 10
     - 8
     - 2
     - 0
     - 0
   * - fault
     - ``tb_fn_fault``
     - 3
     - 3
     - 0
     - 0
     - 0
   * - rot
     - ``tb_fn_rot``
     - 6
     - 5
     - 1
     - 0
     - 0
   * - vqdec
     - ``tb_fn_vqdec``
     - 7
     - 6
     - 1
     - 0
     - 0
   * - Total
     - 
     - 88
     - 73
     - 13
     - 2
     - 0

Of the 88 rows, 73 are killed by their tests, 13 are proved equivalent and two
are waived, and none is open. The eleven rows
in the squash and epoch logic are all settled: eight are killed, and M037,
M038 and M046 are proved equivalent. The rows of the first draw were run again with the
second, and all of them are killed or, as before, proved equivalent (M002's
proof was run again and M021's was not, as its line has not changed). M018 and
M026 have since been given short proofs of their own, described below.

The second draw's rows were run with ``make mutants`` on three jobs while
other work kept the machine at a load of 70 to 130, which took four runs
because of two simulator problems. A wall-clock time-out counted a failed run
as not failing, which stopping each run at its first error now prevents, and
the simulator now and then stops ``tb_fn_dma`` with an internal fault and
carries on far more slowly, so that the run passes the time-out.
That hit one clean run of ``tb_fn_dma`` and the first runs of M030, and M030
and M086 were then run by hand with the same command.

Eleven kills needed new checks or stimulus, each from the specification:

* M056 (the K realigner no longer marks rows of an aborted context):
  ``tb_fn_dma`` now aborts a K window load while its rows wait for their words
  and guards the context's KVB region against the old words, and the
  ``aborted_row_not_written`` checker fires as well.
* M067 and M069 (a MATMUL's word count taken from the next command, and an
  abort lost in the tensor engine's third stage): ``tb_fn_tensor`` now lets a
  quarter of its commands follow the previous one at once and two in five of
  its aborts come within three cycles of the issue.
* M079 (the tiled RAM selects its output row by the read of the current cycle):
  the RAM bench checks that a read holds through the whole next cycle, also
  once a new read is presented.
* M082 (LAST_RESTART no longer counts while armed): ``tb_fn_regs`` drives
  the restart meter and checks the exact count from the abort or the last
  write response before squash done to the first issue.
* M086 (the store generator takes a command while busy): ``tb_fn_dma`` offers
  two stores of one context back to back and checks that both land whole.
* M022 (SOFTMAX starts its maximum at zero and QUANTIZE at minus infinity):
  ``tb_fn_vec`` now runs four SOFTMAX commands whose scores are all negative,
  so a maximum that starts at zero moves every exp input. Before, only a
  random SOFTMAX whose short window happened to hold no positive score could
  kill it. The directed exp, rcp and rsqrt sweeps changed the random sequence,
  and most likely because of that CI's ``make mutants-ci`` reported it as the
  one survivor, on all three seeds.
* M059 (the decompressor takes a fifth matrix): the case generator ends every
  random case with five small matrices of different K, G and span, whose reads
  fit in the index and codebook FIFOs. ``tb_fn_vqdec`` offers them back to back
  while the tensor engine takes nothing and lets it go on only 3,000 cycles
  after the fourth has been taken. A fifth matrix taken early overwrites the
  first one's descriptor, and the first matrix's beats no longer match.
* M062 (a fault abort forgets a history read in flight instead of dropping
  it): ``tb_fn_spec`` now faults one of the two contexts, picked at random,
  while one history read in eight is out. The mutated context has left its
  read state when the answer comes back, which the controller's assertion
  ``one_hist_client_a`` catches. Without that assertion the answer would plan
  a launch during the abort. Each seed of ``tb_fn_spec`` now sees 6 to 9 such
  faults.
* M064 (the draft's valid length shown a cycle early): the status table of the
  controller now states that ``kv_len_o[1]`` moves in the cycle after the
  event that changes it. ``tb_fn_spec`` checks that it does not change in the
  cycle of a draft END, unless a commit, abort, START or launch came within the
  three cycles before.
* M066 (the weight ring released one word past the half being read):
  ``tb_fn_tensor`` now checks every new release pointer of a ring, which must be
  the start of a half (a multiple of 8,192 words for WB, 2,048 for a KVB slot)
  or the end of an issued command's stream. The mutant fails on the first seed,
  at a release of word 8,193.

Thirteen rows are proved equivalent. M002, M021 and M054 compare the two trees
with eqy, and M018 and M026 are proved on the clean tree. M037 is proved in the
mutated scheduler, and
M038, M046, M060, M068, M089 and M092, each a register kept through reset, are
proved on the clean tree, because the mutated register loads itself
asynchronously, which the proof flow reads as a logic loop; each proof shows
that the register is written after every reset before any cycle that reads
it. M052 and M083 are waived: each replaces ``x_d = x_q`` by ``x_d = x_d`` as
the default of a combinational block, which keeps the value registered at the
last edge, so no simulation can tell the two apart, and synthesis reads it as
a logic loop.

M096 is the same kind of fault in the tensor issue stage (``scale_half_d =
scale_half_d``), and with both waivers taken it is proved instead. The walk
assigns the flag at every command start and scales beat, and the register loads
it at every edge, so from the first assignment on the held value is
``scale_half_q``. Only a reset separates the two trees, because it clears the
register and not the held value. The proof (``formal/mutants/M096.sby``, on the
clean tree) shows that the walk is in its scales state, the only one that reads
the flag, only after it has assigned the flag since the last reset. The
argument reads the mutated block as settling once per cycle. A simulator that
evaluates it on an input that changes twice within one time step could keep
the first value, and none of our tests produces such a glitch. The same proof
turned into a failure, as it should, when the checker was changed to require
the assignment in the rows state, which the walk also enters from idle.

M018 and M026 each read a ``_d`` signal where the clean line reads the
register, and the line is used only in cycles where the two are equal. The issue stage's
walk gives ``src_d`` a new value only in its idle state, where it takes a
command, while ``rows_ready`` is read only in the rows state, through
``fire_row``. The controller writes its commit record only in the verify state,
and it takes the generated count from the record only in the wait state, when
the history write is answered OKAY. So the proofs (``formal/mutants/M018.sby``
and ``formal/mutants/M026.sby``, on the clean tree) show that ``src_d`` equals
``src_q`` in the rows state, and with it that the mutated ``rows_ready`` equals
the clean one there, and that ``record_d.generated`` equals
``record_q.generated`` whenever a commit is applied. Both invariants hold in
every state of the design, not only in the reachable ones, so the proofs take
4 s and 25 s. We checked that each can fail: without its state condition the
M018 checker fails at the first step and the M026 checker at step 13, in a
verify. They replace eqy comparisons that matched every flop and port bit of
the two trees and had decided 1,337 of 5,544 and 633 of 3,444 partitions after
about 16 minutes.

The rows of the decompressor and the vector unit were run again with ``make
mutants`` on two jobs while other work kept the shared machine at a load of
about 35. Those of the tensor engine and the controller were run together with
the new proofs of M018 and M026 (``make mutants UNITS="tensor spec" NPROC=2``)
at a load of about 22. Every row is killed or proved:

.. list-table:: Mutant run times
   :header-rows: 1

   * - Unit
     - Rows run
     - Killed
     - Proved
     - Wall time
   * - vqdec
     - 7
     - 6
     - 1
     - 107 s
   * - tensor and spec
     - 21
     - 16
     - 5
     - 198 s
   * - vec
     - 10
     - 9
     - 1
     - 739 s

Most of the vector unit's time went to the eqy proof of M021, which took 52 s
in the last CI run. The decompressor is listed in ``dv/mutants_units.list``
again, and ``make mutants-ci`` over that list then passed with 56 rows killed,
8 proved equivalent and 2 waived, in 1,727 s on two jobs on the loaded machine,
where the clean run of ``tb_fn_dma`` alone took 281 s against 49 s in CI.

With the short proofs of M018 and M026, the tensor engine and the controller are
listed in ``dv/mutants_units.list`` as well, so ``make mutants-ci`` now runs
every row. Over the whole list it passed with 73 rows killed, 13 proved
equivalent and 2 waived, in 1,827 s on two jobs (``make mutants-ci NPROC=2``),
while other work kept the shared machine at a load of 18 to 27. The two units
alone took 198 s in the run above, so they add about three minutes to CI on
such a machine. Their cost on an idle machine was not measured. No test had to
change for them.

The slowest of their rows is M019, which shifts the lane mask by
``position_d`` and so closes a loop through ``fire_row``. On seed 1 of
``tb_fn_tensor`` the loop oscillates from the first rows on, and the
simulator reports it as an error only after about 90 s, close to the
five-fold time limit of the clean run (18 s). In the first run above it hit
the limit, and seed 2 then killed the mutant in 5 s through
``rows_from_own_slot_a``. Either way the row is killed, within about 100 s of
one job.

The fixed-point table functions added seven rows to the vector unit (M097 to
M103), in exp, the reciprocal, the reciprocal square root, the final rounding,
the lane routing and the token unit. Three draws in these files
renamed a register to a signal that does not exist (a ``_q`` to ``_d`` swap)
and were replaced by draws of the same kind with another seed of the draw
script. After the change, ``tb_fn_vec`` killed M097 to M103 and again M022
and M031 (the mutant run with a table of those nine rows). The proof of M021
was not run again. M033 moved with the quantization scale pipeline into the
vector unit's folder, and ``tb_fn_rot`` still kills it.

The scratchpad's two rows, M015 and M030, lost their lines when the request
stage and the prefix arbiter replaced the bank arbitration. They were written
again by hand on the new lines, with the same kinds and the new scratchpad
testbench ``tb_fn_spad`` as their test, and a third row was added: M015 lets
any reachable lane steer a bank's row, M030 moves the round-robin pointer only
while a DMA lane requests, and M104 keeps a lane's read answer valid instead of following
the bank read. ``make mutants UNITS=spad`` kills all three. M053 and M087 were
moved to the lines that replaced theirs (a DMA beat counts as landed on the
write report, and a decompressor tracker takes its stale bit from the abort of
the cycle it is written in), and ``tb_fn_dma`` and ``tb_fn_vqdec`` kill them
(``IDS=M053`` and ``IDS=M087``).

The faults that matter most for the new lane protocol were also planted by
hand in the clients, once each, and every one was caught by its unit test: a
vector writer that counts as empty before the reports (``tb_fn_vec``), a
tensor drain that retires without waiting for them (``tb_fn_tensor``), a
decompressor that takes a copy word out of its count when the lane takes it
(``tb_fn_vqdec``), and a DMA that marks a beat landed when the lane takes it
(``tb_fn_dma``, whose check that no landed watermark covers a word still
unwritten was added for it; without that check the DMA's priority in the ring
banks hid the fault).

Some kills needed new checks. The scheduler testbench checks its work and
progress flags, which feed the fault unit's watchdog, against the issues and
completions it sees. The DMA testbench checks that the two read managers take
turns after both were idle, and models the round-robin grant of every
scratchpad bank.

``make mutants UNITS="sched dma"`` runs the rows of the named units, and
``make mutants-ci`` runs those of the units listed in
``dv/mutants_units.list``, which CI calls. A unit is listed once all its rows
are killed, proved or waived, and they run within a few minutes.

Open points
-----------

The following are read from the specification as stated here, and the tests
follow these readings:

* Every register resets to zero unless its table gives another value.
  ``tb_fn_npu_reset_state`` reads all of them, the write-only ones as zero,
  and CTX_STATUS as 0x007C0000 (drained and four empty queues).
* Shadow registers read back the written value once the arm has been taken.
  What a read returns while a shadow value is dirty is not checked.
* INT4 weights are two's complement.
* With a scale table, the table address is taken from the ``scale`` field.
  The test programs do not use this mode.
* ROTATE results are compared for the token lanes below the step's token
  count, because the specification does not say that ROTATE computes the
  other lanes the way VECTOR does.
* An operand that the instruction does not use, such as ``src_b`` of COPY or
  ``dest_addr`` of a MATMUL into the argmax, is not held to the TB window,
  because the window rule names the words an instruction reads or writes.
* KVLOAD of keys streams whole 128-position tiles, so key reads past the
  window end are allowed. The rejected-entry monitor checks value rings only.
* ROTATE takes n from ROT_N, and the test programs set ``length`` equal to it.
* KVLOAD of keys reads only the 32-byte beats that hold a window position,
  as the K stream layout of the specification says. The port monitor checks
  every K beat and every V row.
* A context with KV_SEED_LEN S runs its prompt steps from position S on, eight
  positions at a time. Results do not depend on the step shape, so the model
  fills the seeded rings with prompt steps from position 0.
* A draft model switch is seen at the ports as a draft step that reads
  another model's gamma table. The decoding cases give every draft model its
  own tables and KV rings, so the monitor can tell the models apart.
* The restart budget of 100 cycles holds also when the restarted step needs
  a token-history read.
* Whether a host abort uses a retry is not stated. The tests give budgets
  that allow the relaunch either way, and ``tb_fn_npu_sq01_epoch_alias``
  accepts a park after its 256th abort with RETRY_BUDGET 255.
* HANDOFF with no MATMUL in the step hands over channel 0 in every lane.
* A decode fault found in the cycle a squash of its context starts, or
  during the squash, carries the squashed epoch. The fault unit drops it as an
  old-epoch error, so FAULT_INFO and IRQ bit 1 + c stay as they were, as the
  meeting points of the specification say (``tb_fn_sched_squash_fault`` shows
  the fault leaving the scheduler with that epoch). The fault unit counts such
  faults, but the count has no register, so the host cannot see them. No test
  makes a controller squash meet a fault at a chosen cycle at the top level,
  because that needs a draft that differs from the target at a chosen cycle.
  With a host abort the fault is merged into the abort, which records cause
  13, and ``tb_fn_npu_fault_at_abort`` checks exactly that.
* An operand that the instruction does not use, such as ``src_b`` of a
  one-input vector function or ``dest_addr`` of a MATMUL into the argmax, is
  not checked against the TB window, so the test programs leave it zero.
