Command scheduler
=================

The scheduler (``fn_sched``) runs the step programs of both contexts. Each context fetches one
instruction per cycle from its running program bank, executes the fetch-stage instructions itself,
resolves and checks every other instruction and writes it into one of its four queues. Queue heads
issue to the engines when their counters allow, completions come back in order per queue, and END
retires once the context has drained. The two contexts share only the program fetch port, the launch
port, the fault and END reports and the four CMP engines.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``fn_sched``
     - top level and wiring
   * - ``fn_sched_banks``
     - two banks per context (512 x 256 bits each through ``fn_ram_1p``), background loads, bank switch
   * - ``fn_sched_fetch``
     - program counter, loops, base registers, control instructions, stage D1 (one per context)
   * - ``fn_sched_decode``
     - stages D2 and D3: addresses, sizes, operand and TB window checks (one per context)
   * - ``fn_sched_queue``
     - one in-order queue of eight entries in flops, flushed by an abort
   * - ``fn_sched_counters``
     - the 4 x 4 counter matrix of one context
   * - ``fn_sched_issue``
     - issue rules, stream pairing, round robin of the CMP engines
   * - ``fn_sched_complete``
     - completion registers, epoch filter, issued-instruction FIFOs (16 per queue)
   * - ``fn_sched_ctrl``
     - launch, prologue, END retirement, faults, epochs, squash and abort
   * - ``fn_sched_pkg``
     - local types (queue entry, fetched instruction, phases)

Pipeline
--------

Each context has the same pipeline. Every stage is a register, so no path runs from a RAM read
through decode to issue in one cycle.

.. list-table:: Pipeline of one context
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - bank RAM addressed with the program counter (word ``pc[9:1]``)
   * - F1
     - RAM data, half selected by ``pc[0]`` into the D1 register
   * - D1
     - opcode, mask, loop and program-end checks, LOOP, ENDLOOP, END, LAYER and NOP executed, base
       register read with bypass, operand fields picked out by opcode
   * - D2
     - ``br[base] + offset`` (one 40-bit add), BASESET and BASEADD written, sizes resolved, operand
       checks, TB ranges worked out with one 12 x 15 multiply and the word counts of the
       resolved size
   * - D3
     - TB window compare and ROTATE length check, then a queue write or a fault report
   * - Q
     - queue head, issue when the rules below allow

An instruction written into a queue can issue in the next cycle at the earliest. Completions are
registered on arrival and reach the counters one cycle later, so an increment can be used by an
issue two cycles after the completion arrives.

Queue entries hold the command without its context and epoch, plus the wait and signal masks, the
program index, the ring a stream fills or a matmul reads, and the CMP engine. The issued-instruction
FIFOs keep the signal mask and program index of every issued instruction until its completion.

Sizes and addresses
-------------------

The address operand is ``br[base] + offset`` for every instruction that has one (the index offset
for DLOAD). The two size fields of the command are filled as follows.

.. list-table:: Command sizes
   :header-rows: 1

   * - Opcode
     - ``size_a``
     - ``size_b``
   * - MATMUL, DLOAD
     - k resolved
     - n resolved
   * - VECTOR, ROTATE
     - length resolved
     - 0
   * - KVLOAD
     - window length of the step
     - 0
   * - GATHER, KVAPPEND
     - token count n
     - 0
   * - others
     - 0
     - 0

The window length is recomputed every cycle from ``step_o`` and the active KV_CAP_LOG2 in four
register stages, which the prologue covers. It runs from the lowest lane position ``p_min``, the
region base plus the smallest lane offset of the step's n lanes, so the length is
``P + n - max(F, p_min - W + 1)``. The last stage picks one of the two lengths ``P + n - F`` and
``P + n - (p_min - W + 1)``, both formed in the stage before, so no subtraction follows the compare.
``p_min`` takes two stages of its own ahead of these four, one for the smallest offset and one for
the add. Only the step feeds them, and the step is set two cycles before the capacity becomes
active, so ``p_min`` and ``C - 17`` reach the first of the four stages together and the prologue
stays as long as before. In a chain step every offset equals the lane index, so ``p_min`` is P. The rotation settings are judged in three register stages of their own: n with 0 taken
as 16,384, the pass sizes blocks x m x 2^k and then the rule that n is a multiple of 64 and at most
16,384 and that the passes lie within n and cover it.

Decode checks
-------------

D1 checks, in this order, program end (cause 6), opcode (1), masks (2), reserved operand bits of the
fetch-stage instructions (3) and loop nesting (5). D2 checks the operands of queue instructions (3)
and D3 the ROTATE length against n and the rotation settings (3) and then the TB window (4). The
first failing check names the cause. The faulting instruction and every younger one are dropped,
and fetch stops. A fault that D1 found stops fetch from D2, and every other fault stops it from D3.
An operand check in D2 runs from the active set through the size resolution, so it is kept off
the fetch stall and only registered with the instruction. The younger instruction that may follow
into D2 in that cycle is dropped with the fault. An ENDLOOP's count field is ignored, and the reserved
level bits of LOOP and ENDLOOP fault with cause 5.

The TB window check covers the words below. A range of zero words is not checked, nor is an
operand that the instruction does not use.

.. list-table:: TB words checked
   :header-rows: 1

   * - Opcode
     - Words
   * - LOAD2D, STORE2D
     - ``tb_addr`` to ``tb_addr + (rows - 1) tb_stride + row_words - 1``, none when rows or
       row_words is zero
   * - GATHER
     - ``tb_addr`` to ``tb_addr + (n - 1) tb_stride + row_words - 1``
   * - NMSCOPY
     - ``words`` words from ``tb_addr``
   * - KVAPPEND
     - head_dim / 4 words (K) or n x head_dim / 32 words (V) from ``tb_addr``
   * - MATMUL
     - ceil(k / 4) words from ``act_addr``, one word at ``act_scale_addr``, n words from
       ``dest_addr`` when the output goes to the TB
   * - VECTOR
     - the rows of the function from ``src_a``, ``src_b`` (RMSNORM, ROPE, SWIGLU and ADD only) and
       ``dest``, as the VECTOR table under Legality in the interface specification lists them: K,
       ceil(K / 2), ceil(K / 4), ceil(K / 4) + 1 or ceil(K / 8) words, the eight token rows of a
       TRANSPOSE (8 ceil(K x element bits / 256) words), and h / 2 + ceil(min(K, h) / 2) words of
       ROPE tables with h = ``imm[8:0]``
   * - ROTATE
     - ceil(length / 2) words from ``src``, ceil(length / 4) + 1 words from ``dest``, length words
       from ``work``

D1 gives each range its kind by opcode, function and element type, and D2 forms every count
that a kind can name from the resolved size side by side: K + 1, K + 3, K + 7, K + 15 and K + 31
shifted, and for ROPE ``(K + h + 1) / 2`` beside the compare ``K >= h``. The range's kind picks one
of them into the D3 register. A VECTOR range therefore reaches D3 as a start and a word count like
every other range, and D3 compares three ranges for every instruction, so no count is formed on the
path from D3 through the window fault to the program counter. The ROPE count is formed only for range 1,
which an assertion checks.

Issue
-----

A queue head issues when every counter named by its wait mask is non-zero, its issued-instruction
FIFO has room, and its engine is ready. CMP heads also need the previous CMP instruction of the
context to have completed, unless both are MATMULs. A MATMUL also needs a credit on its ring. A
credit is added when a WLOAD, KVLOAD or DLOAD issues and taken when the MATMUL issues, so streams and
matmuls pair in program order per ring (WB, KVB, draft). LD, DWL and ST have one port per context.
Each CMP engine chooses between the two contexts in round-robin order and keeps its choice while it
is not ready, so a presented command never changes.

Counters take at most one decrement and one increment per cycle and apply both. A completion that
would take a counter past 15 faults the context with cause 7 and the index of the completing
instruction.

Whether a counter overflows depends on the issue of the same cycle, which runs from the queue heads
through the engine arbitration. So the faults found by the counters and by decode are registered
before they enter the context's fault record, and the context turns faulted one cycle after the
fault is found. A fault registered this way still goes out if an abort starts in that cycle,
because it belongs to work of the old epoch that ran before the abort.

Stalls and bypasses
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - queue full at D3
     - D3 and every stage behind it hold. The fill level is the one at the start of the cycle.
   * - taken ENDLOOP
     - two bubbles, because the two instructions behind it were fetched on the fall-through path
   * - LAYER
     - waits in D1 until D2 is empty, then pulses ``layer_marker_o`` from a register and holds one
       more cycle, so the next instruction resolves its sizes at least two cycles after the pulse
   * - BASESET or BASEADD in D2
     - bypassed to the base register read in D1
   * - issued-instruction FIFO full (16)
     - that queue does not issue
   * - fault in D3, or a fault of D1 in D2
     - younger stages are emptied at once

Steps and restart latency
-------------------------

A launch is taken only while its context is idle and has no abort request. The register port must
have the armed set active two cycles after ``step_start_o``, because the prologue loads the base
registers from ``ctx_cfg_i`` in its last cycle. Counting from the cycle ``squash_done_o`` is high:

.. list-table:: Restart latency
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - ``squash_done_o``, context idle
   * - 1
     - launch taken (controller launching at once)
   * - 2 to 4
     - prologue (``step_start_o`` in cycle 2, base registers loaded in cycle 4)
   * - 5 to 9
     - F0, F1, D1, D2, D3 of the first instruction
   * - 10
     - first issue when the engine is ready

The testbench measures 11 to 13 cycles from squash done to first issue with random engine
readiness, against the budget of 100 cycles from the last write response.

END retires when fetch has passed END, D2 and D3 are empty, all four queues and the
issued-instruction FIFOs of the context are empty and ``dma_wr_busy_i`` is low. If a counter is
non-zero at that point the context faults with cause 8 and the index of END. When both contexts
retire in one cycle, the END reports go out in successive cycles.

``drained_o`` and ``queue_empty_o`` give CTX_STATUS bits 18 to 22 from a register: every counter
of the context zero with all four queues empty, and each queue empty. They reset to 1. Two
assertions state that the context is drained in the cycle of its END report and in the cycle of
``squash_done_o``, when the counters have just been cleared. A step's first queue write comes in
cycle 9 of the restart latency table above, eight cycles after its launch, so a read of CTX_STATUS
taken up to then still shows the state that the END or the squash left.

Squash and abort
----------------

We follow the decided rules of the squash protocol models (see :doc:`squash_model`). A squash
request counts only when its epoch is current and a step is running (launched and not retired,
faulted included). An abort request counts when its epoch is current. A counted request starts the
abort in the same cycle. The abort empties fetch, decode, the queues and the issued-instruction FIFOs, clears the stream credits and bumps the
epoch at the end of the cycle, and ``abort_o`` pulses in the next cycle. An issue in that cycle goes
out with the old epoch. The context then waits at least three cycles and until ``engine_busy_i`` and
``dma_wr_busy_i`` are low, clears its counters and pulses ``squash_done_o``, with ``squash_fault_o``
set when an abort request was among the merged ones. An abort request of the new epoch that arrives
while the context drains is merged.

In ``fn_npu``, ``engine_busy_i`` also carries the DMA read side's busy flag, which stays high after
an abort while read data of the context is still queued for the scratchpad. The bump never waits.
The DMA and the decompressor mark the trackers and K rows of the context stale at the abort instead
of relying on the epoch value, and the read words already queued for the scratchpad hold squash
done back, so the context cannot be aborted again while they wait. Read data of an old step therefore
stays old when the 8-bit epoch wraps. An error report still carries its epoch, and we rely on the
fault unit delivering it long before 256 further aborts of the context.

Completions are registered before their epoch is compared, so one arriving in the abort cycle is
compared with the new epoch and dropped. The pipeline model compares it with the old epoch instead.
Both leave the counters cleared at squash done and issue nothing in between, so the difference
cannot be seen at the ports.

A command valid on an engine port can fall without ready in the cycle ``abort_o`` pulses for its
context, because the queue it came from has been emptied.

Interface notes
---------------

Engines must complete a context's instructions in issue order per queue, and must report busy from
the cycle after they accept a command. The ports below were added to the agreed port list.

.. list-table:: Added ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``bank_hold_i``
     - in, ``[NumCtx]``
     - with a launch of the context, the launch keeps the running bank and leaves a bank switch
       pending
   * - ``squash_epoch_i``
     - in, ``epoch_t [NumCtx]``
     - epoch of the step that a squash request is meant for
   * - ``abort_epoch_i``
     - in, ``epoch_t [NumCtx]``
     - epoch of the cause of an abort request
   * - ``squash_fault_o``
     - out, ``[NumCtx]``
     - with ``squash_done_o``, an abort request was merged into this squash
   * - ``drained_o``
     - out, ``[NumCtx]``
     - registered: every counter of the context zero and all four of its queues empty
   * - ``queue_empty_o``
     - out, ``queue_mask_t [NumCtx]``
     - registered: bit q set while queue q of the context is empty

``bank_valid_o`` is high when the bank that the next launch will run is valid, which includes a
completed load waiting for its bank switch, so START can be taken after the first load.

A completed load keeps its bank switch pending until the next launch of the context that is not
held, and the bank it names is the one that launch runs. The controller holds the level steps of a
tree from level 1 on (``bank_hold_i``), so they run the program that the tree's level-0 step ran.
The level-0 step is not held and takes a switch that is pending at its launch, and a switch that
completes after it waits for the first draft step after the tree's verify.

A load fills the bank that the next launch leaves idle: the other bank when no switch is pending,
and otherwise the bank the context ran last, which runs nothing until that launch. This happens
when a program armed while the context is idle (before START or while parked) has been taken and a
second program is armed before the context's next launch, for example after START and before the
draft's first launch. A launch during the second load runs the first program and the launch after
the second load runs the second. A launch after both loads have completed runs the second
program, and the first is never run. A failed second load leaves the first switch pending.

A held launch never meets such a load. The register port accepts a second program arm only after
it has taken the first, which happens at the bank switch or while the context is idle, and then no
tree holds the bank: a parked draft has dropped its tree, and START ends any tree that a stopped
run left.

Verification
------------

``tb_fn_sched`` drives random well-formed programs on both contexts with loops, base register
changes and layer markers, against a reference interpreter of the instruction set, engine models with
random readiness and completion latency, and a program fetch model that returns words in random
order. Every issue is checked against the interpreter's command list for its queue, the testbench's
own counter matrix, the CMP order rule and the stream pairing. It also checks END timing and the
counters at END, squashes and aborts at every cycle of the first sixteen after a launch and at random
points (merged requests, old-epoch requests, old completions arriving after the restart), a load
into the idle bank during a step, a second load while a loaded bank waits for its launch (with a
launch during the second load and one after both loads), two held launches after a load, which
must run the old program without a bank switch, and the launch after them, which must switch, a failed load, and one program per fault
cause 1 to 8. For every VECTOR function, and for TRANSPOSE and COPY every element
type and direction, it puts each operand the function uses so that its last row ends at
TB_WIN_LIMIT, which must run, and one word further, which must fault with cause 4 at index 0, while
an unused ``src_b`` lies below the window. It checks ``drained_o`` and ``queue_empty_o`` in every END
report and in the cycle after every squash done, and that ``drained_o`` goes low while steps run.
``tb_fn_sched_region`` (``+region``) gives every step a random region: a base up to seven slots
below P, random lane offsets and visibility. The interpreter takes the window length from the
lowest lane position, and the run fails unless some steps moved the window start away from P.
The results of the seeds in ``dv/tests.list`` are in the test summary.

``tb_fn_sched_squash_fault`` (``+squash_fault``) adds a sweep on each context with a program of
twelve NOPs and an illegal opcode. It squashes the step from four cycles before to three cycles
after the one whose squash still lets the fault out, and between these runs the step alone, which
must fault again at index 12. In offset order the fault must first never be sent, then be sent after
the squash with the squashed epoch and at the same distance from the launch as on its own, and then
be sent before the squash. Every seed gives four, six and six such runs over both contexts.
