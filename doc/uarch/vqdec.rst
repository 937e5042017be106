Draft decompressor
==================

The draft decompressor (``fn_vqdec``) runs the DWL commands of both contexts.
It owns the NMS read manager, lands NMSCOPY data in the TB, and turns the
vector-quantized draft weights of a DLOAD into the stream of 128 INT4 weights
per cycle that a MATMUL of the draft reads from ``draft_o``. The method is the
blockwise vector quantization with one codebook read per block of "A
14.08-to-135.69Token/s ReRAM-on-Logic Stacked Outlier-Free
Large-Language-Model Accelerator with Block-Clustered Weight-Compression and
Adaptive Parallel-Speculative-Decoding" (paper 31.1).

Each context holds one command at a time. Its generator cuts the command into
bursts, and an issue stage sends one burst per cycle to the NMS, taking the two
contexts in turn. Index and codebook beats of a DLOAD land in two FIFOs whose
room is reserved when the burst is issued, so read data never waits for
space. A codebook writer copies each codebook into the lane RAMs of its block,
into the slot that the lookup is not using, and the lookup reads 32 entries
per cycle from the other slot.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_vqdec.sv``
     - command intake, completions, busy, the matrix record of a DLOAD
   * - ``fn_vqdec_gen.sv``
     - burst generator of one context
   * - ``fn_vqdec_rd.sv``
     - burst issue, 16 trackers, read beats, copy write lanes, errors
   * - ``fn_vqdec_books.sv``
     - codebook FIFO and the codebook writer
   * - ``fn_vqdec_stream.sv``
     - index FIFO, lane RAMs, lookup and the output queue
   * - ``fn_vqdec_queue.sv``
     - small flop FIFO that can be emptied in one cycle
   * - ``fn_vqdec_pkg.sv``
     - private types and sizes

Commands and bursts
-------------------

A command is taken when its context has none, and for context 1 when fewer
than four DLOAD matrices are still streaming. A command whose epoch differs
from ``epoch_i`` is taken and dropped. Every burst is 64-byte aligned, has 1 to
16 beats and never crosses a 4 KB page.

NMSCOPY is one run of ceil(words / 2) beats from ``ext_addr``. Beat b carries
TB words tb_addr + 2b (low half) and tb_addr + 2b + 1 (high half). For an odd
word count the high half of the last beat is not written.

DLOAD walks its matrix in rows, where a row is one block of input channels of
one tile: channels kb x 2^span to the end of the block or of K. For every row
the generator first issues the row's 32 / G codebooks, which lie back to back
at ``ext_addr + codebook_offset + 512 x (32 / G) x row``, and then the index
beats up to the beat that holds the row's last index. Indices of consecutive
tiles are contiguous, so the index bursts of a matrix cover ceil(T x K / 2)
beats in order, where T is the number of tiles, and a beat can hold the last
index of one row and the first of the next. Row set-up takes five cycles and
each burst two (one to plan it, one to offer it), so a generator offers at most
one burst every other cycle. The row order is the stream order, tile by tile,
so each codebook is read exactly once per DLOAD.

.. list-table:: Burst issue
   :header-rows: 1

   * - Condition
     - Rule
   * - one burst per cycle
     - round robin over the contexts whose burst can go
   * - tracker
     - a free one of 16; the AXI ID is the tracker number, bit 4 zero
   * - index burst
     - the index FIFO has room for every beat, which is reserved in the next
       cycle, and no index or codebook burst went in the cycle before
   * - codebook burst
     - the codebook FIFO has room for every beat, reserved likewise
   * - copy burst
     - no room check; the write lanes drain at TB speed
   * - aborting context
     - no burst in the cycle of ``abort_i``

Since a blocked DLOAD of one context only stops that context's generator, an
NMSCOPY of the other context keeps issuing while the draft stream waits for the
tensor engine.

The room checks compare the burst's beats with free counts that are registered
from the reservations, the reservation still on its way from the issue
register and the FIFO readers' pointers, so the read pointers and the
subtractions are out of the issue decision. A registered count misses the
reservation of the burst issued in the cycle before, which the one-cycle gap
after an index or codebook burst covers; a generator offers at most one burst
every other cycle, so the gap costs nothing. The issue decision itself drives
only the new tracker's valid bit, the AR register and the generators: the
tracker's contents, the FIFO reservation and the codebook walk end are written
from a register of the issued burst one cycle later, well before its first
beat can come back (three cycles after issue at the earliest).

Trackers and read beats
-----------------------

Each tracker holds the burst's context, epoch, kind, address, first FIFO place
or TB word, the count of beats back, an error flag and a stale flag. A beat is
routed by its ID alone, so bursts may return in any order and interleave. The R
channel passes a skid register and is held only when a copy beat finds one of
the two eight-word copy queues full. Index and codebook beats are written one
cycle later at the reserved place plus the beat count, and a landed bit per
FIFO place lets the reader take places in order. Copy beats become two TB words, which wait in
one queue per write lane and leave through a register on ``spad_wr_*``.

A command completes one cycle after its generator has issued its last burst
and every word of it is in place: every index and codebook beat landed for
DLOAD, every TB word written by the scratchpad for NMSCOPY. A per-context count
of words issued and not yet in place tells this. A copy word taken by a write
lane is not yet written, because it may wait in the lane's request stage (see
"Lane protocol" in :doc:`spad`): each lane keeps the context of the words it
handed over, at most three, and a word leaves the count only with its
``wr_done`` pulse. Completions are in order because each context holds one
command.

Codebooks and lane RAMs
-----------------------

Each of the 32 lanes has a 128 x 64 register file (``fn_ram_1r1w``) that holds
two slots of 256 entries of 16 bits, four entries a word, at word
{slot, entry[7:2]}. The writer takes one codebook beat (32 entries) at a time
from the codebook FIFO and writes it as eight words in eight cycles, to every
lane of the block at once. When the last word of a row's codebooks has been
written, the slot is handed to the lookup one cycle later, so the lookup's
first read of it follows the write. The writer starts a row only when its slot
is free, that is, when the lookup has left it. Rows do not overlap in the
writer, which costs one cycle per row.

The codebook FIFO holds 128 beats (8 KB, eight register files). The beat that
ends a matrix's codebooks is marked at issue, so the writer knows when to take
G from the next matrix record. ``cb_read_o`` pulses once per codebook, when
its last word is written into the lanes, so CB_READS counts codebooks received
and used.

Lookup
------

The index FIFO holds 256 beats (16 KB, sixteen register files). Its reader
moves landed beats in order into a queue of four, and the lookup takes half a
beat, the 32 indices of one input channel, per cycle.

.. list-table:: Lookup pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - index byte of lane l, read of word {slot, index[7:2]} in lane l's RAM,
       next channel, tile and row
   * - 1
     - entry index[1:0] of each word gives channels 4l to 4l + 3, into the
       output queue
   * - 2
     - the queue head is ``draft_o``, with ``last`` on the final beat of the
       matrix

The lookup goes when a matrix is waiting, an index half is at hand, the row's
slot is ready and the four-entry output queue has room counting the beat in
cycle 1. That decision moves every register of the walk and the read enables
of all 32 lane RAMs, so it is a register of its own: it is made in the cycle
before, from the next state of everything it tests, and kept in six copies
(the walk and queues, the channel and tile counters, and the read enables of
four groups of eight lanes). The slot and the half that steer the lane
addresses and index selects are kept in four and eight copies. An abort in the
cycle of a decision only keeps its beat out of the output queue, since every
other register it moves is cleared by the abort. The lane RAMs of a group are
read whenever the decision is set, and the entry pick loads every cycle. The
row ends at the last channel of a block (k mod 2^span = 2^span - 1) or of K,
where the slot is released. At the end of a matrix an unused upper
half of the last index beat is dropped. ``weights_o`` is 128 in the cycle
after a beat is taken and 0 otherwise.

Rate
----

Every row needs its codebooks written before it can stream, and the writer
needs 64 cycles per codebook row of one lane, which is 8 x 256 / G cycles for
the row's 256 / G beats. While one row streams, the next row's codebooks load
into the other slot, so in steady state a row of S = min(2^span, K) channels
takes max(S, 2048 / G + 1) cycles. The rate is therefore about

   rate = S / max(S, 2048 / G + 1)

which is 1 for S of 128 and more at G = 32, of 256 and more at G = 8, and of
2,048 and more at G = 1. The first row of a matrix waits for the NMS latency
and its codebooks, about 256 + 2048 / G cycles at the latencies we test. The
NMS port is never the limit: a row moves 32 S bytes of indices and 16 KB / G
of codebooks in its max(S, 2048 / G) cycles, which is at most 40 B per cycle
against 64.

The index FIFO covers the NMS latency. At full rate the lookup takes half a
beat per cycle, so 256 cycles of latency need 128 beats in flight, and the
FIFO of 256 beats holds them with room for the landed beats that wait. The 16
trackers allow 256 beats outstanding.

.. list-table:: Measured rate, NMS latency 32 to 256 cycles, 10% AR and R backpressure
   :header-rows: 1

   * - Matrix
     - G
     - Span
     - Weights per cycle / 128
   * - 1,024 x 1,024
     - 32
     - 128
     - 0.958
   * - 1,024 x 1,024
     - 32
     - 1,024
     - 0.972
   * - 256 x 1,024
     - 32
     - 16, 32, 64
     - 0.238, 0.459, 0.828
   * - 256 x 1,024
     - 16
     - 64, 128
     - 0.478, 0.857
   * - 256 x 1,024
     - 8
     - 128, 256
     - 0.474, 0.781
   * - 256 x 1,024
     - 4
     - 256, 512
     - 0.448, 0.682
   * - 256 x 1,024
     - 1
     - 1,024
     - 0.343

The first two rows are ``tb_fn_vqdec_rate``, which fails below 0.90, and the
others ``tb_fn_vqdec_sweep``, which only reports (``make test``). Each figure runs from the
cycle the DLOAD is taken to its last beat with the tensor engine always ready,
so the 2,048-beat matrices of the sweep carry their start-up of 300 to 800
cycles.

Timing and area
---------------

Synthesized alone at the slow corner with the top-level constraints (``make
synth-fn_vqdec``), the unit has 54,123 cells, 14,602 of them registers, and
23,854 um² with its 56 register files (32 lane RAMs, sixteen for the index
FIFO and eight for the codebook FIFO). It meets the 2.6 ns clock before any
repair, with a worst slack of 272.7 ps and no failing endpoint, and by its
estimate of the layout with 358 ps to spare.

Synthesis leaves the buffering of a heavy net to layout, so a register or a
decision that drives many pins is slow in its report even where the logic
before it is short. The issue and the lookup are built so that no decision
drives many pins:

* The free counts of the two FIFOs are registers (see "Commands and bursts"),
  so the read pointers and the subtractions are out of the issue decision.
* The issue is registered, and the tracker contents, the reservations and the
  codebook walk end are written from that register one cycle later. The issue
  decision drives only the new tracker's valid bit, the AR register and the
  generators.
* The lookup decision is a register made a cycle ahead from the next state of
  what it tests, in six copies, and the slot and half registers that steer
  the 32 lanes are kept in four and eight copies. The copies carry
  ``(* keep *)``, because synthesis joins equal registers otherwise. The entry
  picks load every cycle and need no enable.
* The wide sums of the generator (the first codebook address, the index beats
  of a row and the tile offset) each have an adder of their own and are
  registered a cycle ahead of their use.

Abort and errors
----------------

``abort_i[c]`` does the following in its cycle:

* The generator of c drops its command and the issue stage takes no burst of c.
* Every tracker of c is marked stale. Its beats are still accepted, and they
  are dropped: no FIFO place, no TB word, no count. A beat whose tracker epoch
  differs from ``epoch_i`` is dropped as well, but the stale mark alone is
  enough, so an epoch that wraps cannot revive an old burst.
* Copy words of c that wait in the queues are dropped when they reach the
  head, by their epoch. A word already shown on a write lane stays until it is
  taken, and a word taken by the scratchpad is still written; both are marked
  stale, so their reports change no count.
* The word count and error flag of c are cleared, so no completion follows.
* For context 1, the index and codebook FIFOs, their reservations, the
  matrix records, the index queue, the lookup, the output queue and both
  codebook slots are emptied. A restarted DLOAD loads its codebooks again
  from the start and cannot use an entry of the old matrix.

``busy_o[c]`` is high while c has a command, a copy word shown on a write lane
or taken by the scratchpad and not yet written, or (context 1) a matrix that
has not been fully streamed or a beat in the lookup or output queue. It
therefore drops in the cycle after the abort unless a copy word still waits
for its lane or its bank.

An SLVERR or DECERR on a beat of a live burst raises ``fault_o`` with the
context, the burst's epoch, cause 10 or 11 and the burst's address, for the
first error of each context and epoch. The command then never completes. An
error on a stale burst pulses ``stale_error_o`` once per burst. Both go to the
fault unit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``m_axi_nm_req_o``, ``m_axi_nm_rsp_i``
     - NMS read manager
   * - ``epoch_i``, ``abort_i``, ``busy_o``
     - epochs, abort pulses and activity per context
   * - ``cmd_*``, ``cpl_*``
     - DWL commands per context, completions in order with the command's epoch
   * - ``draft_valid_o``, ``draft_ready_i``, ``draft_o``
     - weight beats to the tensor engine
   * - ``spad_wr_*``
     - TB writes of NMSCOPY on lanes LaneDraftWrite0 and LaneDraftWrite1, with
       their ``spad_wr_done_i`` reports
   * - ``fault_valid_o``, ``fault_o``, ``stale_error_o``
     - errors, to the fault unit
   * - ``cb_read_o``, ``weights_o``
     - CB_READS and WEIGHTS events

While ``rst_ni`` is low every valid and ready output is low.

Verification
------------

``dv/vqdec/tb_fn_vqdec.sv`` runs the unit with the NMS model. A generator
(``dv/vqdec/gen_vqdec_case.py``) writes random draft matrices into the NMS
image and decodes them with the reference model's ``decode_draft``, which
gives the expected weight stream. The testbench checks every weight beat and
its ``last`` bit, every TB write of a copy and the copy's words at its
completion, the order and epoch of completions, that a completed DLOAD read
each of its index and codebook beats exactly once, the fault records, the
stale errors, ``weights_o``, the drop of ``busy_o`` within 40 cycles of an
abort, and the AXI rules (no ID reused while outstanding, at most 16 beats, no
4 KB crossing, besides the model's own checks).

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``tb_fn_vqdec`` (seeds 1 to 3)
     - 14 random matrices with N and K from 1 to 399, G from 1 to 32 and spans
       from 1 to 2^20, and five small ones of different K, G and span, NMS latency 16 to 320 cycles, 20% tensor and 15% write-lane
       backpressure; 40 NMSCOPY commands in context 0 and some in context 1
       while the DLOADs stream; SLVERR and DECERR on copies and matrices, each
       followed by an abort; aborts in mid-stream, after which the next DLOAD
       must stream exact weights; errors on bursts that are aborted before
       their response; commands of an old epoch. Then every matrix runs again
       without errors, and CB_READS must equal the number of codebooks.
       Last, the five small matrices are offered back to back while the
       tensor engine takes nothing, which resumes 3,000 cycles after the
       fourth has been taken, and all five must stream exact weights
   * - ``tb_fn_vqdec_random_init`` (seed 4)
     - the same from a random start state of ``fn_vqdec``
   * - ``tb_fn_vqdec_rate``
     - 1,024 x 1,024 at G = 32, spans 128 and 1,024, must reach 0.90
   * - ``tb_fn_vqdec_sweep``
     - the rate at other spans and G, reported only


Known limits
------------

* The writer handles one codebook beat at a time, so rows shorter than
  2048 / G channels run below full rate, as the rate table shows. Writing the
  beats of up to 32 / G codebooks of a row at once, which go to disjoint
  lanes, would lift this bound to the NMS port.
* A long stall of a scratchpad write lane holds the R channel once a copy
  queue is full, which also holds index beats of the other context.
