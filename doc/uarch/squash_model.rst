Squash protocol models
======================

The squash of the draft context touches the scheduler, the shared engines, the DMA, the fault unit and
the speculation controller, and each of them sees the others' messages late. We checked the protocol in
two Murphi models before writing the scheduler's squash logic. ``make model`` translates each model in
``formal/murphi`` with rumur, compiles it with ``cc -O2 -mcx16`` and runs it with a five-minute limit.
The order of the squash itself is the one given in the architecture plan (Felting-NPU architecture,
"Speculation and squash" and "Faults"), and the rules below fill in what the plan leaves open.

Message model
-------------

``squash_msgs.m`` runs both contexts against one shared engine, the DMA read and write paths, the fault
unit and the speculation controller. Every agent is a set of rules that fire in any order, and every link
between two agents is a one-place buffer, so the checker sees every interleaving of arrivals. A message
that arrives in a state that does not expect it fails an assertion.

Each step program is LD, CMP, ST, END. The LD loads one read burst and signals CMP, the CMP runs on the
shared engine and signals ST, and the ST writes one burst. The engine takes whole instructions from the
two contexts in round-robin order. A write burst passes through three states (address issued, data sent,
response), and the data counts as landed when it is sent. The read tracker entries hold the context and
the epoch. The draft also loads a new program into its idle bank with two fetch bursts that carry a load
tag instead of the epoch.

The controller launches both contexts. When a target step's END retires it writes the token history and
commits on the OKAY. It can then reject the draft, which squashes the draft if a draft step is running.
Faults come from a watchdog that may fire at any time while a context runs, and from SLVERR responses on
any read or write, including program fetch and the token-history write.

.. list-table:: Message model size
   :header-rows: 1

   * - item
     - value
   * - contexts
     - 2 (target, draft)
   * - epoch width
     - 1 bit
   * - read tracker entries, write bursts in flight
     - 2, 2
   * - steps per context and run
     - 2
   * - squashes per run
     - 2
   * - errors per run (SLVERR or watchdog)
     - 1
   * - retries per context
     - 1
   * - program fetch bursts
     - 2

A one-bit epoch is the smallest width at which an old burst can be mistaken for a new one, so the model
uses it on purpose. Two squashes per run are needed to reach that case.

The checks are:

* an old-epoch read never lands in the scratchpad, and a discarded write or engine result never lands
  after the restarted step's first issue,
* every read and write of a step lands once, and every completion is expected,
* counters never go below zero or past 15, are zero at END, at launch and while the context is idle,
* every abort is charged to the epoch of its cause,
* a token-history commit finds no write of the target outstanding,
* the draft never runs from a bank that is not valid, and a program load completes across squashes,
* from every state an END or a launch can be reached (liveness), and no state is stuck.

Pipeline model
--------------

``squash_pipe.m`` follows one context's issue pipeline cycle by cycle, one rule firing per clock. Inputs
chosen freely in each cycle are a squash request (a launch while the context is idle), a stall of every
engine, and one completion per queue. The program has eight instructions and END, chosen so that every
counter edge it uses reaches two.

.. list-table:: Pipeline model program
   :header-rows: 1

   * - index
     - queue
     - waits on
     - signals
   * - 0, 1
     - LD
     - none
     - CMP
   * - 2, 3
     - CMP
     - LD
     - ST
   * - 4
     - ST
     - CMP
     - LD
   * - 5
     - ST
     - CMP
     - none
   * - 6
     - LD
     - ST
     - CMP
   * - 7
     - CMP
     - LD
     - none

The pipeline has fetch (the F/D register), decode (the D/Q register), queue write and issue from the queue
heads. Queues hold two instructions and LD and ST allow two outstanding instructions each. Each queue posts
its completions in program order. The stalls and bypasses we assumed are rules P1 to P8 below, and no
others exist in the model. Besides the message model's checks, it compares every counter in every running
cycle with the count implied by the instructions issued and completed in the current epoch.

Results
-------

Both models pass in ``make model``.

.. list-table:: Model runs (``make model``)
   :header-rows: 1

   * - model
     - states
     - rules fired
   * - squash_msgs.m
     - 8,482,548
     - 39,429,307
   * - squash_pipe.m
     - 548
     - 17,443

To show that the checks can fail, each fault below was applied to a scratch copy of a model, never
committed, and run the same way. Every one was found, and each trace became a directed test (see the
squash counterexample cases in the scheduler and DMA test plan).

.. list-table:: Planted faults
   :header-rows: 1

   * - model
     - fault
     - reported
     - trace
   * - messages
     - epoch bumped while an old read of that epoch value is in flight
     - read data landed twice
     - 45 steps
   * - messages
     - squash done without waiting for the DMA's write drain
     - squash done with a write outstanding
     - 23 steps
   * - messages
     - squash takes the controller request but leaves a pending fault abort, requests not epoch-checked
     - abort charged to the wrong epoch
     - 45 steps
   * - messages
     - program fetch bursts tagged with the context epoch and dropped when old
     - deadlock (bank never valid)
     - 100 steps
   * - messages
     - END retires before the ST's write response
     - step data lost
     - 14 steps
   * - messages
     - fault unit and scheduler ignore the error's epoch
     - abort charged to the wrong epoch
     - 45 steps
   * - pipeline
     - D/Q register not flushed by a squash
     - completion duplicated
     - 10 cycles
   * - pipeline
     - squash done with an ST outstanding
     - discarded write lands after restart issue
     - 26 cycles
   * - pipeline
     - no epoch-bump guard
     - completion duplicated
     - 11 cycles
   * - pipeline
     - completions not filtered by epoch
     - completion duplicated
     - 8 cycles

One variant passed. Blocking issue in the squash cycle makes no difference to any check, so rule P6 allows
that issue.

Rules for the RTL
-----------------

Squash and abort:

1. The scheduler takes a squash request and a fault abort of the same context together when both carry
   the current epoch, and answers them with exactly one squash done that records whether a fault was
   among them.
2. Squash requests and launches travel from the controller to the scheduler in order on one path. A squash
   request whose epoch is no longer current, or which finds no step running, is dropped.
3. Every abort request carries the epoch of its cause (the error's epoch, or the current epoch for the
   watchdog). The fault unit raises an abort only for the current epoch of a running context, and the
   scheduler drops an abort whose epoch is no longer current. Old-epoch errors are only logged.
4. On a squash the scheduler stops fetch, drops every unissued instruction and bumps the epoch in one
   step, and consumes every pending request of the context in that step.
5. The scheduler holds an epoch bump while any read tracker entry or undelivered error of the context
   still carries the epoch value the bump would produce. The epoch must be at least two bits wide so the
   hold is rare. The RTL meets this rule without a hold: the DMA and the decompressor mark the trackers
   of an aborted context stale whatever their epoch, and squash done waits for the read data that is
   queued for the scratchpad, so no read of an old step can look current after a wrap.
6. The engine reports its abort acknowledgement on the same ordered path as its completions, so an old
   completion always arrives before the acknowledgement.
7. The DMA drops only unissued data bursts of the context. Program fetch bursts are never dropped and are
   matched by their load tag, never by the epoch.
8. The scheduler reports squash done, and clears the counters, only after the engine acknowledgement and
   the DMA's report that no write burst of the context is outstanding. Outstanding reads do not delay it,
   but read data that arrived before the squash and still waits to be written to the scratchpad does.
9. A squash request that arrives after the step's END retired is dropped, and the END answers it. The
   controller, while waiting for a squash, takes END or squash done as its end and relaunches once. In
   the cycle where both could happen the squash wins (P6).

Completion, retirement and commit:

10. Every completion and every read response carries the epoch it was issued in, and is dropped on
    arrival when that epoch is not current, both at the DMA (before the data is written) and at the
    scheduler (before a counter moves).
11. An ST completes only after every write response of the instruction returned OKAY, and an LD only after
    every read burst landed OKAY. A burst with an error never completes its instruction.
12. END retires only when all queues are empty, every issued instruction has completed and every counter is
    zero. The controller writes the token history after END and commits only on its OKAY. On an error it
    reruns the step from the previous commit.
13. A program bank becomes valid only when every burst of its load landed OKAY. The bank switch happens
    at the first launch after that.

Pipeline (P1 to P8 are the stalls and bypasses the scheduler has, and no others):

* P1. A stage advances when the next register is empty or empties in the same cycle.
* P2. A queue write uses the fill level at the start of the cycle, so a slot freed by an issue is reused a
  cycle later. An instruction written into a queue issues one cycle later at the earliest.
* P3. The issue check reads counters as they were at the start of the cycle. A completion's increment can
  be used by an issue one cycle later.
* P4. Each counter takes at most one decrement (an issue of its child queue) and one increment (a completion
  of its parent queue) per cycle, applied together. Overflow is judged on the net value.
* P5. CMP issues only when no CMP instruction was outstanding at the start of the cycle. LD and ST issue
  while fewer than their outstanding limit were outstanding at the start of the cycle.
* P6. A squash in cycle t flushes the F/D and D/Q registers and every queue, and bumps the epoch at the end of
  cycle t. It wins over a queue write, decode, fetch or END retirement in the same cycle. An issue in
  cycle t goes out with the old epoch and is drained with the rest.
* P7. A completion in the squash cycle is compared with the epoch before the bump.
* P8. END waits in the D/Q register and retires on the start-of-cycle state. Squash done can be followed by a
  launch in the next cycle, and fetch restarts at index 0.

Left out
--------

The models leave out the DWL queue, which behaves like LD, more than one instruction per queue in the
message model, multi-burst instructions, the overlap of consecutive matmuls, stream pairing through the
ring watermarks, LOOP and the other fetch-stage instructions, and a second program load while one is in
flight. The pipeline model has one context and folds the other context's contention into the engine
stall. Neither model checks timing, so the 100-cycle restart budget is left to simulation.
