Scratchpad
==========

The scratchpad (``fn_spad``) holds the TB, the WB and the KVB in 80 banks of
single-port RAM, and connects them to the 21 client lanes of ``spad_lane_e``.
Words of 32 bytes are interleaved across the banks of each region on their low
address bits, so a lane that walks consecutive words visits every bank in
turn. Each bank grants one lane per cycle, and a lane asks one bank per cycle.
Every lane enters through a request stage of its own, so the bank arbitration
starts from flops (see "Lane protocol").

.. list-table:: Regions
   :header-rows: 1

   * - Region
     - Word addresses
     - Banks
     - Words per bank
     - Bank of word a
   * - TB
     - 0x0000 to 0x7FFF
     - 32
     - 1,024
     - a[4:0]
   * - WB
     - 0x8000 to 0xBFFF
     - 2 halves of 16
     - 512
     - half a[13], bank a[3:0]
   * - KVB
     - 0xC000 to 0xDFFF
     - 2 halves of 8, one per context
     - 512
     - half a[12], bank a[2:0]

Each bank is an ``fn_ram_1p`` of 256-bit words, built from ``fakeram7_256x256``
macros (four per TB bank and two per WB or KVB bank, 224 in all). The row
inside a bank is the rest of the word address above the bank bits.

Lanes and regions
-----------------

Nine lanes write (the two DMA write lanes, the two draft write lanes, the
tensor output, two vector writes and two rotation writes) and the other twelve
read. Writes take whole words and get no data back. The four tensor weight
lanes read only the WB and KVB, the two DMA write lanes reach every region,
and every other lane works in the TB only. A bank takes requests only from the
lanes that reach it, so a TB bank arbitrates among 17 lanes and a WB or KVB
bank among six, and each read lane selects its answer among 32 or 48 banks
instead of 80.

Lane protocol
-------------

A lane offers a request with ``req_valid_i`` and ``req_i`` and holds it,
unchanged, until ``req_ready_o`` is high, as in any valid/ready handshake. The
request is then taken: it enters the lane's request stage, and the lane may
offer its next request in the next cycle.

* ``req_ready_o`` comes from flops of the scratchpad. It does not depend on
  ``req_valid_i`` or on any other lane in the same cycle, and it says only
  that the lane's stage has room, not that a bank has been won.
* The stage of a lane holds two requests, a head and a second one behind it.
  The head takes part in its bank's arbitration from the cycle after it was
  taken. When the head is granted, the second request (or the one taken in
  that cycle) becomes the head in the same cycle, so a lane that wins its bank
  every cycle moves one request a cycle with ``req_ready_o`` high throughout:
  the stage costs latency, not rate. ``req_ready_o`` falls only after the head
  lost its bank while a second request waited, and rises again in the cycle
  after the head is granted.
* Requests of one lane are performed in the order they were taken, at most one
  a cycle. A request is performed in the cycle its bank grants it.
* A read granted in cycle g returns in cycle g + 2 on ``rsp_valid_o``: the bank
  is read at the end of cycle g and the word is registered into the lane's
  response in cycle g + 1. A read taken in cycle t therefore returns in cycle
  t + 3 at the earliest, and later when its bank is contended. Answers come in
  request order and the lane has to take them, so a lane asks only for reads
  it has room for, counting from the cycle a request is taken.
* A write granted in cycle g is in the bank at the end of cycle g, and
  ``wr_done_o`` of its lane pulses in cycle g + 1. Every write of a lane gets
  one pulse, in the order the writes were taken. At most three writes of a
  lane are taken and not yet reported: two in the stage and one granted in the
  cycle before its pulse. ``wr_done_o`` of a read lane stays low.
* ``req_ready_o`` is low in reset and in the first cycle after it, from a
  registered out-of-reset flag, so nothing is taken while the banks are in
  reset.

Write-to-read ordering
~~~~~~~~~~~~~~~~~~~~~~

A read taken in or after the cycle of a write's ``wr_done_o`` pulse returns the
written word, unless a later write changed it. A read taken before that cycle
may return the old or the new word, because the write may still wait in its
stage behind a contended bank. Two lanes are therefore ordered only through the
pulse: a client counts a write as written, for anything another lane may
read after it, only once its pulse has come.

The clients follow this rule:

.. list-table::
   :header-rows: 1

   * - Client
     - What waits for ``wr_done_o``
   * - DMA write lanes
     - the landing mark of a beat (and so the landed watermarks of the rings
       and the LD completions); ``rd_busy_o`` of a context while any beat of
       it is taken and not yet written
   * - draft write lanes
     - the NMSCOPY word count behind the completion, and ``busy_o`` of a
       context while a copy word of it is taken and not yet written
   * - tensor output
     - the retirement of a MATMUL, and with it the completion and the busy of
       its context
   * - vector and rotation writes
     - the writer's empty flag, which ends a pass or a sweep, the command and
       the busy of its context

Two writes of different lanes to one word, or a write and a read in one cycle,
are still not ordered by the scratchpad; a bank grants one lane a cycle, so
they never meet in a bank.

Arbitration
-----------

A bank's request vector is every stage head that reaches it and names it. In
the WB and KVB the DMA write lanes win (lane 0 before lane 1), because DMA
read data has nowhere to wait, and the other lanes share what is left in
round-robin order. In the TB all its lanes are served round robin. The
arbiter (``fn_spad_arb``) gives the grant of ``fn_arb_rr`` but finds the
lowest request at or above the round-robin pointer with prefix ORs of
logarithmic depth instead of a subtraction, because the grant sits between
the stage flops and the macro pins of every bank. The bank and row of a
request are decoded before the stage, so each bank compares flops only.

Read responses
--------------

Each bank registers its grant of a read (``answer_q``), which in the next
cycle selects the lane that its output word goes to. The word is gated with
that select beside the bank, and the gated words of a lane are ORed first over
a group of eight neighbouring banks, then over the two groups of a column and
then over the columns, and the result is registered into the lane's response.
The group and column answers are kept through synthesis, because it would
otherwise regroup each OR across the floorplan. A bank's read data is
therefore used only beside its macro, and one partial answer per lane leaves a
group. Every lane gets its answers in request order, two cycles after the
grant.

A DMA lane always wins a ring bank that it asks for, lane 0 before lane 1, so
its ring grants are also decoded from the two DMA stage heads beside the
stages, and an assertion checks them against the arbiters. Only the TB
arbiters then lie on the loop from a DMA head back to its stage.

Timing and area
---------------

Before the request stage a bank arbitrated the requests of its lanes as they
came, so the slowest path of the whole design ran from the read pointer of a
DMA read port's lane FIFO, through the address decode, the bank arbitration
and the grant, to the macro address pins, the vector writer's staging
registers and the DMA landing state: -203 ps over 2,015 endpoints of the DMA,
80 of the scratchpad and 1,930 of the vector unit. The stage cuts it in two:
a client's request logic ends at the stage flops, and the arbitration starts
from them and ends at the macro pins and the stage's own registers, while
``req_ready_o`` and ``wr_done_o`` come from flops. With the stage alone, the
subtraction-based round-robin arbiter of 21 lanes was a carry chain of 1.4 ns
and the scratchpad still missed by 102 ps on its own; the prefix arbiter and
the lane regions removed that.

.. list-table:: Scratchpad synthesized alone, slow corner, 2.6 ns, on commit
   8a6cd4a (``make synth MAIN_BUILD=fn_spad SYN_UNITS=``)
   :header-rows: 1

   * - Cells
     - Registers
     - Area (um², with the 224 macros)
     - Worst slack
     - Failing endpoints
     - Layout estimate
   * - 185,437
     - 9,758
     - 640,911
     - +274.0 ps
     - 0
     - 295 ps to spare

Before the stage and the lane regions the scratchpad had 289,336 cells in the
whole design. Most of that was the answer select of every read lane over 80
banks and the write data select of every bank over nine lanes.

Cost at the top level
---------------------

The stage adds a cycle to every read and lets a write finish a few cycles
after it was taken, but the top-level runs do not get slower. The table
compares the cycle counts of seed 1 with and without the stage, both on the
same main line (``make test-one T=<test>``). In ``tb_fn_npu_random_changes``
the random configuration changes follow the run's own timing, so the two runs
do different work (14 and 16 steps), and its cycles are compared per step.

.. list-table::
   :header-rows: 1

   * - Test
     - Without the stage
     - With the stage
     - Change
   * - ``tb_fn_npu_decode_seq_vq`` (three target steps)
     - 2,284,460
     - 2,230,541
     - -2.4%
   * - ``tb_fn_npu_parallel_vq``
     - 1,477,765
     - 1,451,603
     - -1.8%
   * - ``tb_fn_npu_reject0_inflight``
     - 1,538,634
     - 1,512,231
     - -1.7%
   * - ``tb_fn_npu_random_changes``, per step
     - 191,552
     - 185,321
     - -3.3%
   * - ``tb_fn_npu_parallel_random``
     - 1,853,689
     - 1,819,226
     - -1.9%
   * - ``tb_fn_npu_parallel_wrap_kv64``
     - 2,532,174
     - 2,481,776
     - -2.0%
   * - ``tb_fn_npu_rotate_full``
     - 79,524
     - 79,443
     - -0.1%

Layout
------

The scratchpad is laid out through a reduced top (``make
pnr-fn_spad_reduced``), which ``make pnr`` takes in place of the full size.
Its top in ``syn/fn_spad_reduced`` sets the ``BANK_DEPTH_MAX`` parameter of
``fn_spad`` to 256, so every bank holds 256 words in one ``fakeram7_256x256``
macro, 80 macros instead of 224. A TB bank keeps a quarter of its 1,024 words
and a WB or KVB bank half of its 512, and the rows above 256 alias. Every
bank, lane, request stage and arbiter, and the write data and answer selects,
are those of the product. Only the row bits above the eighth and the select
between the macros of a bank are gone. The product's default keeps the full
depth, and nothing outside layout sets the parameter.

Floorplan
~~~~~~~~~

The banks are placed by ``syn/fn_spad_reduced/macros.tcl`` in ten groups of
eight, five group columns across and two groups high, with a street of 140 um
between the two rows of groups. A group is two columns of four macros, the
left one mirrored, so both pin edges face a channel between them where the
gates and ORs of those banks sit. From left to right the group columns hold
WB half 0, WB half 1, the KVB (context 0 above, context 1 below), TB banks 0
to 15 and TB banks 16 to 31, the groups of a column being those whose answers
are ORed first. The WB and KVB channels are 70 um wide and the TB channels
260 um, because a TB bank takes the write data of nine lanes and answers
eight. Stacked macros stand 1 um apart and neighbouring group columns 2 um
apart, and every macro sits with its pins on tracks. The lane pins are kept
off the side edges, so their wires reach the street vertically over the
macros, where M5 and M7 run, instead of crossing the macro columns on M6
alone. The die is 1,139 by 879 um, and placement density is 0.45.

Results
~~~~~~~

.. list-table:: ``make pnr-fn_spad_reduced``
   :header-rows: 1

   * - Run
     - Structure and floorplan
     - Result
   * - Earlier tree
     - one answer select per lane over its banks, 60 um channels, 60 um street,
       798 by 822 um
     - global routing overflowed by 822,431 tracks after 10 rounds
   * - First on this tree
     - gated words ORed by group and column, 70 and 120 um channels, 140 um
       street, 849 by 879 um
     - global routing overflowed by 95,339 tracks after 10 rounds, nearly all
       in the TB channels and the lower TB groups, and none left in the rings
   * - Second
     - DMA ring grants decoded at the stages, lane pins off the side edges,
       TB channels 220 um, 1,049 by 879 um
     - routed in 40 minutes on four threads (detailed routing 11.0 GB at
       most), but 840 DRC faults were left: 438 spacing faults between
       abutted macros, 290 at the lowest read pin of stacked macros, where
       the macro below abuts, and 112 shorts and end-of-line faults on M6 in
       the TB channels. The final report stopped on the shorts, so there are
       no sign-off figures
   * - Third
     - 1 um between stacked macros, 2 um between group columns, TB channels
       260 um, 1,139 by 879 um
     - routed with 0 DRC faults and no unrouted net in 89 minutes on a shared
       machine, but misses sign-off: setup -659.7 ps at WC over 841
       endpoints, 824 and 773 pins past the slew limit at WC and BC, and the
       earliest clock arrival at BC of 538.6 ps is past the output insertion
       of 320 ps. Hold meets (+66.6 ps WC, +19.7 ps BC), setup at BC meets
       (+485.5 ps); 472,050 cells, 268,411 um². The netlist of this top is
       proved equal to its RTL (``make eq-fn_spad_reduced``, about 4 minutes)

Checks
------

An access to an address at or above 0xE000 fails an assertion, as does a
write on a read lane, a read on a write lane, or an access to a region the lane
does not reach. Each bank checks that at most one lane is granted and that a
requested bank grants someone, and every granted lane has a head.

Verification
------------

``dv/spad/tb_fn_spad.sv`` drives all 21 lanes at random into a small window
of each region they reach, so the banks are contended, and keeps a model of
every word. A read may return the value of the last write reported on
``wr_done_o`` when the read was taken, a value reported since, or the value of
a write to that word still open when the answer comes, and anything else
fails. A checker bound to the request stages (``dv/spad/fn_spad_arb_check.sv``)
computes each bank's winner from the stage heads every cycle (DMA first in the
rings, then round robin) and compares it with the grant. On seed 1 it checks
471,064 reads and 144,410 contended grants.

``dv/spad/tb_fn_spad_xbar.sv`` checks the crossbar at the ports alone, so it
holds whatever the inner structure of the selects. It first writes 14 rows of
every bank (both ends, one row for each row bit and rows drawn from the seed).
Then every lane gets a bank of its own, which moves on every four cycles until
each lane has met every bank it reaches, and after that all 21 lanes run
uniform, boundary, hot-word and streaming traffic and three resets in
mid-traffic. The boundary traffic aims at the banks on either side of each
group edge (7 and 8, 15 and 16, 23 and 24, 31 and 32, and the edges of the WB
and KVB halves). Each written word is made from the number of its write, its
address and its lane, so an error names the write that a wrong bank, row or
lane, or a stale word, came from.

The testbench knows the grant of every request from its answer (two cycles
later) or its report (one cycle later). From the grants it rebuilds, three
cycles behind, the stage of every lane and the heads that ask each bank, and
it checks the following:

* A bank with a head grants exactly one of them, the DMA write lanes first in
  the WB and KVB, and in the TB no lane twice while another waits.
* ``req_ready_o`` is high exactly when the stage holds fewer than two
  requests, and it is low in reset and in the first cycle after.
* A lane alone on its bank answers a read three cycles after taking it and
  reports a write two cycles after.
* A read returns the last word written before its grant, and never a word
  older than the last write reported when the read was taken.

At the end every read lane must have read a checked word from every bank it
reaches (448 pairs) and a word of every write lane must have been read back
from every bank it reaches (384 pairs). Seed 1 runs 42,493 cycles and checks
264,250 reads, 19,991 exact latencies and 111,029 contended grants.

The DMA testbench (see :doc:`dma`) runs the scratchpad with real traffic. All
DMA data passes through it, the ring consumers read the WB and KVB behind the
DMA writes on the four tensor weight lanes, a checker lane reads back every TB
word of the loads, and a write lane fills the sources of the stores and waits
for each write's ``wr_done_o`` before the stores read them.

The unit testbenches of the clients (tensor, vector, rotation, decompressor)
model a lane the same way: a stage of two entries that is ready while it holds
at most one, whose head is granted at random, a read answered two cycles after
its grant and a write made at its grant and reported one cycle later. Their
memory models change only at the grant, so a client that completed or read
back before the report would see old words and fail.
