DMA
===

The DMA (``fn_dma``) moves data between LPDDR and the scratchpad. Its read side
serves the LD commands of both contexts, program fetch and token-history reads
over the two LPDDR read managers, and lands read data straight in the
scratchpad through two write lanes. Its write side serves the ST commands of
both contexts and token-history writes over the write manager, reading its
source words from the TB through one read lane. Every command is cut into
bursts of up to 16 beats that never cross a 4 KB page, and each burst is
issued as soon as it has a tracker and, for a ring stream, room in its ring.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_dma.sv``
     - read and write sides, history client, fault reporting
   * - ``fn_dma_rd.sv``
     - burst issue, write lanes, program beats
   * - ``fn_dma_rd_gen.sv``
     - LD command walk of one context, ring room
   * - ``fn_dma_rd_port.sv``
     - one read manager with its 16 trackers
   * - ``fn_dma_kv_align.sv``
     - staging and realignment of K rows
   * - ``fn_dma_landed.sv``
     - in-order landing, watermarks and LD completions of one context
   * - ``fn_dma_ctx_count.sv``
     - per-context count of words in flight, behind the busy flags
   * - ``fn_dma_prog.sv``
     - program fetch bursts
   * - ``fn_dma_hist.sv``
     - token-history client
   * - ``fn_dma_wr.sv``
     - write issue, W beats, responses and ST completions
   * - ``fn_dma_wr_gen.sv``
     - ST command walk of one context
   * - ``fn_dma_pkg.sv``
     - private types and sizes

Read side
---------

Each context has a generator that holds its active LD command. The generator
walks the command as a list of rows, where a row is a run of words in LPDDR
that may wrap inside a ring, and cuts every row into bursts. A burst ends at 16
beats, at the end of the row, at a 4 KB page or at the ring end, whichever
comes first. Because no burst crosses a page, the address after a burst adds
the beats to the word offset inside the page only and takes the page number
from an increment made beside the burst length. The rows of each command are
these.

.. list-table:: Rows of the LD commands
   :header-rows: 1

   * - Command
     - Rows
     - Destination
   * - LOAD2D
     - ``rows`` rows of ``row_words`` words at ext + r x ext_stride
     - TB word tb_addr + r x tb_stride
   * - GATHER
     - one row of ``row_words`` words per token lane i below n, at ext +
       idx x 2^pitch_log2, where idx is the lane's token id or its position
       ``base + lane_offset[i]`` from the step region
     - TB word tb_addr + i x tb_stride
   * - WLOAD
     - one row of ``words`` words at ext
     - WB ring
   * - KVLOAD V
     - one row of (e - s) x head_dim / 32 words, starting at slot s mod C of
       the V ring and wrapping at its end
     - KVB ring of the context
   * - KVLOAD K
     - per tile and channel d, the four or five aligned words of ring row d
       that hold slots s + 128t to s + 128t + 127, wrapping inside the row
     - KVB ring, four words per row

The window is [s, e) with s = max(F, p_min - C + 17) and e = P + n, where
p_min is the lowest lane position, the region base plus the smallest lane
offset of the n lanes (P in a chain step). A K command has
ceil((e - s) / 128) tiles of head_dim rows each. The smallest offset is found
as the command is accepted and registered as 17 + offset, so the first set-up
cycle forms ``base + (17 + offset) - C`` with one add, as it formed
``P + 17 - C`` before. Command set-up takes three cycles, which the KV
commands use for the window and the tile count, and each new row takes one
more. A GATHER by position looks up the offset of its next lane as the walk
moves to it and adds the base in the same cycle, where it added one to the
previous position before. After that the generator makes one burst per cycle, so a
command with rows of one word moves at half a word per cycle. The generator
takes its next command as soon as the last burst of the current one has left,
while that command's data still lands.

A ring stream reserves its words when the burst is made. The generator keeps
the free words of each ring, starting at the ring size after a ring reset,
lowering it by each reservation and raising it by every step of the release
pointer. A burst is shortened to the free words if needed, so the stream can
fill the ring to the last word. A K row reserves its four words with its first
burst.

Issue and trackers
~~~~~~~~~~~~~~~~~~

Four sources offer bursts: the two generators, program fetch and token
history. One burst is issued per cycle, round robin over the sources that
can go, to a read manager with a free tracker. When both managers have one,
they take turns, so a single stream uses both. The AXI ID of a burst is its
context, its client and its tracker slot, so no two outstanding bursts of one
manager share an ID.

.. list-table:: Tracker contents
   :header-rows: 1

   * - Field
     - Use
   * - client, context, epoch
     - routing of the beats, and the epoch check
   * - burst address
     - fault address
   * - scratchpad word and wrap
     - destination of beat b is the word b further on, wrapping inside the TB
       or the ring
   * - unit
     - entry in the context's landing order
   * - K row and first source word
     - staging place of each beat
   * - program index, history part
     - index of the first program word, or which half of a history access

The tracker also counts the beats that have come back, remembers whether any
of them had an error, and is marked stale when its context is aborted. A beat
is routed by its slot alone, so beats of different bursts may arrive in any
order and interleave.

Landing
~~~~~~~

Data beats of manager 0 land through write lane 0 and those of manager 1
through write lane 1. Each lane has a queue of eight beats, because the two
DMA lanes now and then ask for the same bank and the lane that loses has to
catch up in the cycles where its manager has nothing to deliver.

A beat taken by the scratchpad is not yet written: it waits in the lane's
request stage until its bank grants it (see "Lane protocol" in :doc:`spad`).
So each write lane keeps the landing report of every beat it handed over
(context, unit, last-word and error bits) in a queue of four, and a beat marks
its unit only when the scratchpad's ``wr_done`` pulse for it comes, one cycle
after the write. At most three beats of a lane wait there. A stale beat, which
writes nothing, passes the lane only when no beat of that lane waits, so the
marks of a lane stay in order. The landed watermarks and the LD completions
therefore never run ahead of the data, and a reader that follows a watermark
reads written words.

Every burst is a unit in the landing order of its context (a K row is one
unit), entered at issue and marked when the scratchpad has reported its last
word written. The landing order holds 64 units per context. Units leave in issue order, one per
cycle. A unit that leaves raises the landed watermark of its ring by its word
count, and the last unit of a command posts the command's completion, unless
some burst of the command had an error response.

K rows
~~~~~~

The 128 slots of a K row can start at any byte of the ring, and the source
words may come back in any order on either manager. The realigner holds 32
rows. Each beat of a K row goes to a staging RAM (one per manager, 256 words
each) at row x 8 + source word, and the row becomes ready once all its source
words are there. The row table counts a word one cycle after the staging RAM
takes it, because the row and word of a beat come from the tracker of its
manager and their decode reaches every bit of the table. A reader then takes one ready row at a time, reads its
source words in order and writes each KVB word from the top of one source
word and the bottom of the next, one word per cycle, on write lane 1. The
realigner wins lane 1 over manager 1 when it has a word ready. An aligned row
needs only four source words. A beat of manager 1 that is already shown to
the scratchpad and waits keeps lane 1 until it is taken, because a shown
request stays unchanged until taken; the realigner takes the lane after it.

An abort can drop the later bursts of a row, so the row table also counts the
source words issued for each row. A stale row becomes ready as soon as every
word issued for it has arrived, and the reader takes it like any other row
with the write cleared, which frees the row and lands its unit. For example, a
row aborted after a first burst of two words is read out once those two words
are back, and none of its KVB words is written.

Program fetch and token history
-------------------------------

A program fetch is cut into bursts tagged with the program index of their
first beat, and every beat goes to ``prog_data_o`` with its index, so the
bursts may come back in any order. Program bursts carry no epoch and are never
dropped. When both managers return a program beat in the same cycle, manager 1
waits a cycle.

A history access covers up to eight 32-bit entries at a 4-byte address. It is
one single-beat burst per 32-byte word it touches (one or two), a read on the
read side or a write with byte strobes on the write side. The client takes
one access at a time and answers once every burst is back, with the error bit
set when any of them failed.

Write side
----------

Each context has a store generator. STORE2D is rows of whole words cut like
the loads. A V append writes n rows of head_dim bytes at ext + ((P + i) mod C)
x head_dim from TB words tb_addr + i x head_dim / 32. A K append writes, for
every channel d, the n new bytes at ext + d x C + ((P + i) mod C). Their source
is the 8-byte row d mod 4 of TB word tb_addr + d / 4, and lanes at or above n
are left out by the strobes. The bytes of one channel are one beat when they
sit in one 32-byte word, and two beats otherwise (the second beat starts a
word, possibly at the start of the ring).

The two generators and history writes share the write manager, one AW a cycle,
with 16 bursts in flight. W beats follow in AW order. For each beat that needs
TB data the write side reads one TB word on the DMA read lane, under a credit
of eight words, so the answer always finds room and the scratchpad never has
to hold a response. The beat is then shaped (a whole word, the bytes of a K
row moved to their slot offset, or history entries) and sent. A store
completes once each of its bursts has had an OKAY response, in command order
per context. A store with an error response never completes.

Abort and errors
----------------

An abort of context c (``abort_i[c]``) does the following in the same cycle:

* The generators of c drop their command and their unissued burst, and the
  issue stage takes no burst of c in that cycle.
* Every tracker, K row and landing unit of c is marked stale. A stale beat is
  not written to the scratchpad, a stale unit moves no watermark and posts no
  completion.
* Write bursts of c whose address has been issued are finished: their data is
  sent and their responses are awaited.

Words that were current when they arrived can still be on their way to the
scratchpad at the abort, in a lane FIFO, in the realigner's read pipeline or
in its output FIFO. Each of these words carries the epoch of its burst, and
the write flag is checked against ``epoch_i`` once more as the word leaves.
An old word then leaves without asking for a bank and only reports its unit,
so the queued words of c are gone within a few cycles even when the banks are
busy. The one exception is a word that was already shown to the scratchpad
when the abort came. A shown request must stay until it is taken, so that word
keeps its write and is written, and c stays busy until the scratchpad reports
it. For example, a lane FIFO that holds eight beats of c at the abort, with its
head already shown to a busy bank, empties in about eight cycles, and only the
head is written.

``rd_busy_o[c]`` is high while c has a command in its generator, a landing
unit of the current epoch, a word queued for writing in a lane FIFO, the
realigner's pipeline or its output FIFO, or a beat taken by the scratchpad and
not yet written. After an abort it stays high only until the words that were
queued have left, and bursts still on their way back from LPDDR do not hold
it, because their beats are stale and write nothing. The words of c in a lane
FIFO or in the realigner's output FIFO, and its beats taken by the scratchpad
and not yet reported written, are counted by ``fn_dma_ctx_count``, which
asserts that a count never drops below zero and never passes its limit: 8 for
a lane FIFO, 4 for the output FIFO and 8 for the beats awaiting their report
on both lanes. ``fn_npu`` counts ``rd_busy_o`` among the engines' busy flags,
so squash done comes only after the last queued word has left.
``wr_busy_o[c]`` is high while c has a store in its generator, a store unit of
the current epoch, or any write burst without its response, and so stays high
after an abort until the last response of c has returned.

A beat whose tracker epoch differs from ``epoch_i`` is treated as stale as
well, but the stale mark alone is enough, so a burst that is still out when
the epoch has wrapped cannot write. The epoch check of queued words needs the
epoch to change only once while they wait, which holds because the context is
not aborted again before its squash done. This is why the scheduler never
holds an epoch bump.

A SLVERR or DECERR on a data burst that is not stale raises ``fault_o`` with
the context, the burst's epoch, cause 10 or 11 and the burst's address. The
first fault of each epoch of a context is kept until shown, one context per
cycle, and later faults of the same epoch are not shown again. An error on a
stale burst only pulses ``stale_error_o``. Errors on program and history
bursts are reported to their clients in the error bits and fault nothing. The
data of a failed read beat is still written.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``m_axi_lpr0/1_*``, ``m_axi_lpw_*``
     - LPDDR read managers and write manager
   * - ``ctx_cfg_i``, ``step_i``
     - KV capacity, token count, position, floor, token ids and the region's
       base and lane offsets, taken when a command is accepted
   * - ``epoch_i``, ``abort_i``
     - current epochs, abort pulses
   * - ``rd_busy_o``, ``wr_busy_o``
     - activity of each context, as described under `Abort and errors`_
   * - ``ld_cmd_*``, ``ld_cpl_*``, ``st_cmd_*``, ``st_cpl_*``
     - one command per context accepted at a time, completions in order with
       the command's epoch
   * - ``prog_rd_*``, ``prog_data_*``
     - program fetch (one request at a time), program words with their index
   * - ``hist_req_*``, ``hist_rsp_*``
     - token history, one access at a time
   * - ``wb_landed_o``, ``kvb_landed_o``, ``wb_release_i``, ``kvb_release_i``,
       ``ring_reset_i``
     - ring watermarks and release pointers in words since the ring reset.
       ``ring_reset_i[0]`` resets the WB and the KVB half of context 0.
   * - ``spad_wr_*``, ``spad_rd_*``
     - write lanes 0 and 1 with their ``spad_wr_done_i`` reports, and the
       read lane
   * - ``fault_*``, ``stale_error_o``
     - errors

While ``rst_ni`` is low every valid and ready output is low. The readies of
the command, program, history and LPDDR response ports are gated by a
registered out-of-reset flag, set on the first clock edge after reset, so a
command offered in the first cycle after reset is taken in the second. No
ready or valid is gated by the reset net itself.

Verification
------------

``dv/dma/tb_fn_dma.sv`` runs the DMA with the scratchpad and the shared LPDDR
model (latency 154 cycles on average, spread 40, refresh stalls, 10% random
backpressure on every channel, out-of-order and interleaved responses). The
expected scratchpad and LPDDR contents are computed in the testbench from the
move rules above. Ring streams are read back by a consumer that follows the
landed watermark on the four tensor weight lanes, which serve the three rings
in turn, checks every word and releases whole halves, and no ring may land
more than its size past its release pointer. Other lanes read and write the
TB at random meanwhile, and a checker follows the bank arbitration of the
scratchpad (see :doc:`spad`). Every DMA write taken by the scratchpad is
followed to its ``wr_done`` report, and no landed watermark may cover a word
before its report.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Checks
   * - moves
     - LOAD2D across 4 KB pages and with one-word rows, GATHER by token and by
       position, WLOAD, both contexts at once
   * - history
     - writes and reads of 8 entries across a 32-byte word and 3 within one
   * - kv
     - K and V windows at C = 64 (the K tile wraps the ring twice) and C =
       1,024 (the stream passes the end of the KVB ring), a window floor above
       P - W + 1, K and V appends across a word and across the ring end,
       STORE2D across pages, then an append read back by a window
   * - abort
     - abort of the draft during a load and a store with write bursts
       started, program fetch across the abort, no old-epoch word written,
       ``rd_busy_o`` low within 16 cycles (it takes one), ``wr_busy_o`` low
       only after the last response, no old completion, a normal load
       afterwards, the target's stream running throughout
   * - errors
     - SLVERR on a load and DECERR on a store fault their context with epoch,
       cause and address and do not complete, an error on an aborted load only
       raises ``stale_error_o``
   * - reset
     - reset during a stream, a load and a store, and a load offered in the
       first cycle after reset, which must wait for the second
   * - throughput
     - a 2 MB WLOAD with the consumer releasing halves, no refresh stalls
   * - s1 (``tb_fn_dma_s1``, run alone)
     - a 4 MB WLOAD whose consumer stops, so the WB fills and the stream
       waits, while the draft's K and V windows and a LOAD2D complete with
       the right data. The stream must not move until the consumer resumes,
       and then completes. The same with the draft's V window stalled on a
       full KVB ring while the target's KV windows, a LOAD2D and a WLOAD
       longer than the WB complete
   * - region (``tb_fn_dma_region``, run alone)
     - tree regions on both contexts: the lanes of a target verify (pending
       lanes, root, nodes at root + depth), a draft level step with its base
       below P, and a step whose lowest lane is not lane 0 and whose lane n
       has a still lower offset, which must be ignored.
       GATHER by position must read each lane's row, and K and V windows
       must start at max(F, p_min - W + 1), once with the floor above it

The weight stream of the throughput test runs at 57.6 to 57.8 B per cycle
while it flows, from the first landed words to the last, and at 57.0 to 57.1
over the whole command with its fill and drain (``make test``, ``tb_fn_dma``,
three seeds), against 57 required and 57.6 that 10% R backpressure leaves.
With the model's refresh stalls (30 cycles in 1,498) on, the ceiling falls to
about 56.5 B per cycle.

Known limits
------------

* Rows of one or two words (LOAD2D with small ``row_words``) move at half a
  word per cycle, because each row takes a set-up cycle.
* A K append takes one or two single-beat bursts per channel, so its speed is
  set by the write latency and the 16 bursts in flight.
* A K row reserves its four KVB words at once. A consumer that releases
  only whole halves could stall a K row that straddles a half behind it;
  the tensor engine also releases at the end of each stream, which avoids
  it.
* An error on a K row is carried to its unit and blocks the completion, but
  the testbench injects errors only on plain loads and stores.
