Fault unit
==========

The fault unit (``fn_fault``) turns every fault of a context into exactly one abort of that context.
It takes faults from the scheduler, the DMA, the decompressor and the speculation controller, host
aborts from the
register port and the expiry of its own per-context watchdogs. Faults of an old epoch are dropped and
counted. The first event of an abort is sent to the register port, which sets FAULT_INFO, FAULT_ADDR
and the context's fault interrupt, and events that arrive while the abort is in progress merge into
it. The unit also keeps the retry count against RETRY_BUDGET, which tells the speculation controller
whether to relaunch or park the context once the abort is done.

The unit is split into ``fn_fault_wdog`` (one watchdog), ``fn_fault_ctx`` (abort state, record and
retry count of one context) and the top ``fn_fault``, which filters epochs, routes events to their
context and sends the records out one at a time.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction and type
     - Description
   * - ``run_start_i``
     - in, logic
     - START of a run, clears the retry counts
   * - ``epoch_i``
     - in, ``epoch_t [NumCtx]``
     - current epoch of each context, from the scheduler
   * - ``squash_done_i``
     - in, ``logic [NumCtx]``
     - squash done pulse of each context, from the scheduler
   * - ``ctx_has_work_i``, ``ctx_progress_i``
     - in, ``logic [NumCtx]``
     - work queued or issued, and an issue or completion in this cycle, from the scheduler
   * - ``wdog_limit_i``, ``retry_budget_i``
     - in, 32 and 8 bits per context
     - WDOG_LIMIT and RETRY_BUDGET from the register port
   * - ``sched_fault_valid_i``, ``sched_fault_i``
     - in, logic and ``fault_t``
     - decode, counter and END faults (causes 1 to 8)
   * - ``dma_fault_valid_i``, ``dma_fault_i``
     - in, logic and ``fault_t``
     - SLVERR and DECERR of a data burst (causes 10 and 11)
   * - ``dma_stale_error_i``
     - in, logic
     - the DMA dropped an error of an old epoch
   * - ``nms_fault_valid_i``, ``nms_fault_i``
     - in, logic and ``fault_t``
     - SLVERR and DECERR of an NMS burst, from the decompressor (causes 10 and 11)
   * - ``nms_stale_error_i``
     - in, logic
     - the decompressor dropped an error of an old epoch
   * - ``hist_fault_valid_i``, ``hist_fault_addr_i``
     - in, logic and ``ext_addr_t``
     - a token-history write failed, from the speculation controller
   * - ``hist_read_fault_valid_i``, ``hist_read_fault_i``
     - in, logic and ``fault_t``
     - a token-history read failed for the third time in a row, from the speculation controller
       (causes 10 and 11)
   * - ``host_abort_i``
     - in, ``logic [NumCtx]``
     - CTX_ABORT write, from the register port
   * - ``fault_valid_o``, ``fault_o``
     - out, logic and ``fault_t``
     - one record per abort, to the register port
   * - ``abort_req_o``
     - out, ``logic [NumCtx]``
     - one-cycle abort request to the scheduler
   * - ``abort_epoch_o``
     - out, ``epoch_t [NumCtx]``
     - epoch of the recorded event, valid with ``abort_req_o``
   * - ``fault_abort_o``
     - out, ``logic [NumCtx]``
     - the same pulse, to the speculation controller
   * - ``aborting_o``
     - out, ``logic [NumCtx]``
     - an abort of the fault unit is in progress
   * - ``retry_allowed_o``
     - out, ``logic [NumCtx]``
     - the context may be relaunched after its abort
   * - ``stale_count_o``
     - out, 32 bits
     - errors dropped for their epoch since reset, wrapping

All inputs are expected straight from flops of the neighbouring units. Every output comes from a flop,
except ``retry_allowed_o`` (an 8-bit compare of a flop with RETRY_BUDGET, ORed with the absence of a
fault in the abort) and the two-way select of the record.

Operation
---------

In each cycle the unit collects the events of each context. A scheduler, DMA, NMS or history read
fault is an event of the context named in its ``ctx`` field when its epoch equals ``epoch_i`` of that
context, and it is dropped otherwise (and counted, except a history read fault). The speculation controller stamps a history read
fault with the reading context's epoch of the cycle in which the third error came back. A history
write fault always belongs to the target (context 0) and a host abort to the context of its bit.
Neither is checked for its epoch, because the token history is exempt from epochs and a host abort
is never late. A watchdog event belongs to its own context.
History, watchdog and host records carry the context's current epoch, and watchdog and host records
carry address zero.

If a context has at least one event in cycle t and no abort in progress, the abort starts. In cycle
t+1 ``abort_req_o`` and ``fault_abort_o`` of the context are high for that one cycle, ``aborting_o``
rises, and the record of the winning event is ready. ``abort_epoch_o`` carries the epoch of that
record, so the scheduler can drop a request that a squash has already overtaken. When several events of one context arrive in the
same cycle, we record the first of this list and merge the others into the abort:

1. scheduler fault
2. DMA fault
3. NMS fault
4. history write or read fault (never both in one cycle, because the controller has one history
   access out at a time)
5. watchdog
6. host abort

A DMA and an NMS fault can arrive in the same cycle. For one context the DMA fault is recorded and the
NMS fault merges into the abort, and for two contexts each starts its own abort.

The record goes out in cycle t+1. If both contexts start an abort in the same cycle, context 0 goes
out in cycle t+1 and context 1 in cycle t+2. A context cannot start aborts closer than three cycles
apart, so a record never waits more than one cycle.

The abort is in progress from cycle t+1 up to and including the first cycle u after t+1 in which
``squash_done_i`` of the context is high. Events of the context in cycles t+1 to u merge into the
abort. They are not recorded, so FAULT_INFO keeps the first fault, and they start no new abort. An
event in cycle u+1 or later starts a new abort. The epoch filter still applies during the abort, so
errors of work issued before the abort are normally dropped as stale once the scheduler has
incremented the epoch.

Retry budget
------------

RETRY_BUDGET counts relaunches after faults within a run. We keep a count of used retries per
context, cleared at reset and by ``run_start_i``. The speculation controller samples
``retry_allowed_o`` in cycle u, when the abort is done, and relaunches the context when it is high
and parks it otherwise. For an abort that holds a fault other than a host abort, among its first
event, the events merged into it and those of cycle u, the signal is high while the used count is
below RETRY_BUDGET, and the relaunch adds one to the used count. A host abort alone is always
relaunched and uses no retry, so with a budget of 0 a host abort relaunches while an abort that
holds any fault parks. A ``run_start_i`` in cycle u wins over the increment.

Watchdog
--------

A context stalls in a cycle in which ``ctx_has_work_i`` is high, ``ctx_progress_i`` is low, no abort
of the fault unit is in progress and WDOG_LIMIT is not zero. The watchdog counts consecutive stall
cycles and clears the count in any other cycle. If the count registered at the start of cycle t is at
least WDOG_LIMIT, WDOG_LIMIT is not zero and no abort is in progress in cycle t, the watchdog has an
event in cycle t+1. With a limit of L, L stall cycles ending in cycle s therefore give a watchdog
event in cycle s+2 and an abort request in cycle s+3. We register the 32-bit compare to keep the
count's adder and the compare in separate cycles. The compare is "at least" rather than "equal", so a
limit lowered below a running count still fires. The count is held at zero during the abort and
starts again from zero after it.

Stale errors
------------

``stale_count_o`` counts the scheduler, DMA and NMS faults dropped for their epoch and the pulses of
``dma_stale_error_i`` and ``nms_stale_error_i``. Up to five can arrive in one cycle. A history read
fault of an old epoch is dropped without being counted. Those of cycle t are added to the count in
cycle t+2, and the count wraps at 2^32. The register map has no field for it yet.

Connections at the top level
----------------------------

The scheduler's ``fault_valid_o``, ``fault_o``, ``ctx_has_work_o``, ``ctx_progress_o``, ``epoch_o``
and ``squash_done_o`` drive the inputs of the same name, and ``abort_req_o`` and ``abort_epoch_o`` drive the scheduler's
``abort_req_i`` and ``abort_epoch_i``. The DMA's ``fault_valid_o``, ``fault_o`` and ``stale_error_o`` drive the DMA inputs, and
the decompressor's drive the NMS inputs.
The register port's ``ctx_abort_o``, ``wdog_limit_o``, ``retry_budget_o`` and ``run_start_o`` drive
``host_abort_i``, ``wdog_limit_i``, ``retry_budget_i`` and ``run_start_i``, and ``fault_valid_o`` and
``fault_o`` go to its ``fault_valid_i`` and ``fault_i``. ``fault_abort_o`` and ``retry_allowed_o``
go to the speculation controller, whose ``hist_fault_valid_o`` and ``hist_fault_addr_o`` report a
failed token-history write on ``hist_fault_valid_i`` and ``hist_fault_addr_i``, and whose
``hist_read_fault_valid_o`` and ``hist_read_fault_o`` report a failed token-history read on
``hist_read_fault_valid_i`` and ``hist_read_fault_i``. The scheduler must take an ``abort_req_i`` pulse that arrives in the cycle of its own
``squash_done_o`` as a new abort, because the fault unit does not count that squash done as the end of
the request. The speculation controller must likewise end a fault abort only at a squash done after
the cycle of ``fault_abort_o``, and sample ``retry_allowed_o`` there. ``aborting_o`` and
``stale_count_o`` are connected in ``fn_npu`` but read by nothing. The faulted state of CTX_STATUS
comes from the speculation controller, and no register shows the stale count.

Verification
------------

The testbench ``dv/fault/tb_fn_fault.sv`` drives random events from every source against a cycle
model written from this page, and compares every output in every cycle. A stand-in scheduler answers
each abort request with squash done after 1 to 12 cycles, increments the epoch early in each squash,
merges requests into a squash in progress and also starts squashes of its own. Stimulus runs in
phases (long stalls, fault storms, sparse faults, progress at a fixed period with limits around it,
host aborts with faults aimed at the end of each abort, and idle), with random limits and budgets,
random starting epochs and two resets in the middle of the run. The test fails unless each of these
cases was seen at least once:

.. list-table::
   :header-rows: 1

   * - Case
     - Meaning
   * - same cycle
     - an abort started by two or more events of one context in one cycle
   * - both contexts
     - both contexts start an abort in one cycle, so one record waits
   * - host into fault, fault into host
     - a host abort merges into a fault abort, and a fault into a host abort
   * - stale, watchdog, DMA, history, history read
     - an epoch drop, and an abort started by each of these sources
   * - DMA and NMS, one or two contexts
     - current-epoch DMA and NMS faults in one cycle, for the same context or for both
   * - retry, parked, host only
     - an abort ends with a retry used, with the budget used up, or with no retry needed
   * - host at budget 0, merged at budget 0
     - with a budget of 0, a host abort alone ends (and relaunches), and a host abort with a fault
       merged into it ends (and parks)
   * - done with request
     - squash done in the cycle of the request, which does not end the abort
   * - merge at done, fault at host done
     - an event in the cycle of squash done, and a fault that makes a host abort use a retry there
   * - run start
     - START clears a non-zero retry count

Each simulation runs 60,000 cycles (``tb_fn_fault`` and
``tb_fn_fault_random_init`` in ``make test``).
