Rotation unit
=============

The rotation unit (``fn_rot``) runs ROTATE with the numerics of the Rotation
section of :doc:`../numerics`. It works on channel rows of eight tokens, two
rows per cycle, and keeps every value in the 20-fraction-bit integers of the
block floating-point format from the input conversion to the FP32 conversion,
so the result is exact. It reads and writes the TB on its own two read and two
write lanes and runs one command at a time for either context.

A command runs as three kinds of sweep over the rows:

1. The copy sweep reads the FP16 rows at src and writes them to the work rows
   as FP32. On the way out it finds each token's block exponent for the first
   pass, and for the part of the lower pass that the upper pass does not
   cover.
2. Each active pass (upper, then lower) runs block by block. A block is read
   back from work, turned into integers with the pass's block exponents, sent
   through the FWHT into the block buffer, combined by the order-m stage and
   written back to work as FP32. The upper pass also finishes the lower pass's
   block exponents on its way out, and the last writer of every channel
   updates the per-token absolute maxima.
3. The quantize sweep reads the work rows, multiplies them by each token's
   reciprocal scale and writes INT8 rows to dest, then the scale word.

Work is left holding the rotated FP32 rows, which is what the interface
specification promises after a ROTATE. The sweeps wait for each other's last
write to land, because the lower pass reads the upper pass's rows and the
quantize sweep reads everything.

.. list-table:: Blocks of the unit
   :header-rows: 1

   * - Module
     - Function
   * - ``fn_rot``
     - command sequence, read issue, INT8 packing, abort
   * - ``fn_rot_convert``
     - loaded rows to block floating point, three register steps
   * - ``fn_rot_fwht``
     - streaming FWHT over runs of 2^k rows
   * - ``fn_rot_mix``
     - block buffer and order-m stage
   * - ``fn_rot_post``
     - sixteen output lanes: integer to FP32, multiply, power-of-two scale or
       INT8
   * - ``fn_rot_track``
     - block exponents of the next pass and per-token absolute maxima
   * - ``fn_vec_reader``, ``fn_vec_writer``, ``fn_vec_qscale``
     - the vector unit's read side, write queue and quantization scale
       pipeline (scale, FP16 round trip and fixed-point reciprocal, one token
       per cycle), used unchanged

Input conversion and FWHT
-------------------------

A loaded row is converted per token with the pass's block exponent e in three
register steps. The first finds the shift e - E + 3 (E the value's exponent),
the second shifts the 24-bit significand right with round to nearest even,
which gives a magnitude of at most 2^21, and the third applies the sign.

The FWHT takes the rows in channel order, two rows (16 values) per step, and
has one stage per bit of the run index. Stage 0 combines the two rows of a
step. Stage s pairs rows 2^s apart through a delay line of 2^(s-1) steps: the
first half of each group of 2^(s+1) rows is stored, the second half leaves the
sums at once and stores the differences, and those leave while the next group's
first half is stored. Stages at or above k pass their input through, so one
array serves k = 1 to 6. Every stage has its own output register, and a
stage knows its place in the group from a count of pipeline advances since the
block started. Its half of the group and whether it is active are registered a
cycle ahead, from the next count and the next k, so the selects in front of the
stage adders come straight from flip-flops. The pipeline advances only with input, so a stall anywhere
upstream freezes it, and after a block's last step it advances 4 + 2^(k-1)
more times to flush the delay lines.

The FWHT has 176 adders of 29 bits and 31 steps of delay line (14,400
flip-flops). It keeps up with the read lanes at two rows per cycle.

Block buffer and order-m stage
------------------------------

The FWHT output of a block (at most 2,048 rows) is collected in words of
sixteen rows of eight tokens and written to the block buffer, 128 words of
3,712 bits in register-file macros. The order-m stage then builds each output
row as the signed sum over the m runs a of the rows at the same place in run
a. A group of sixteen output rows reads one buffer word per run, so it takes m
cycles with 128 adders of 34 bits, and then moves to an output buffer that
leaves two rows per cycle while the next group accumulates. Each sum is kept in
two halves of 17 bits. The carry out of the lower half is registered and enters
the upper half with the next term, and the last such carry is added as the row
leaves the output buffer, so no carry runs through all 34 bits in one cycle. A
term with a negative sign is complemented and takes the sign as its carry in. When k is below 4
a run is shorter than a word, and a group packs 16 / 2^k output runs: every
run a is read once from its place in the word and added into all of them, each
row with the sign of its own run.

A group's last term waits while the output buffer still holds the previous
group, so a group takes max(m, 8) cycles. The order-m stage therefore turns out
128 / max(m, 8) values per cycle, which is 2 / max(m, 8) blocks of 64 channels
of one token per cycle (0.071 for m = 28, 0.25 for m up to 8). One 64-channel block of one token per cycle in each
pass would take 64 m adders (1,792 at m = 28). The output side could not use
it anyway, because the two write lanes take at most 16 FP32 values (a quarter
of a block) per cycle.

The block buffer has a single copy, so a block is loaded only after the
previous block's last group has read it. Loading and the order-m work of one
block do not overlap, while the output buffer of one block drains during the
next block's load.

Output lanes
------------

Sixteen lanes, one per token of two rows, convert, multiply and scale. An
order-m sum has up to 34 bits. A sum of 2^30 or more is shifted right by two
with the lost bits ORed into the lowest bit, which rounds to the same 24 bits,
and goes through the common 32-bit integer converter. The scale then adds the
two back. The FP32 multiplier takes the residual factor
fp32(1 / sqrt(m 2^(k mod 2))) from a generated 64-entry table, and the power of
two is applied with the flush and overflow rules of the vector unit's
``scale_pow2``. The same lanes convert FP16 rows in the copy sweep (a multiply
by one) and multiply by the reciprocal scale and convert to INT8 in the
quantize sweep, so the unit has one set of sixteen multipliers. The lane
latency is 10 cycles, and a beat enters only when the write queue has room for
it.

Quantization
------------

The quantization is the vector unit's QUANTIZE step for step. The maximum is
taken over the magnitude bits of the final FP32 values from +0, and
the vector unit's ``fn_vec_qscale`` computes sc = amax x INV_127,
h = fp16(sc) and inv = rcp(fp32(h)) with the common multiplier and
conversions and the fixed-point ``fn_vec_rcp``, one token per cycle. The
vector unit's token unit runs QUANTIZE through the same module. The INT8 conversion is the common
``fn_fp32_to_int8``. Four INT8 rows make a word, and the scale word follows at
dest + n / 4 with the eight FP16 scales in its low half.

Rate
----

Every sweep runs at two rows per cycle with full grants, except that the copy
sweep reads one word of two FP16 rows per cycle (its writes are the limit). The
read side keeps up to eight reads in flight on each lane, because a read
returns three cycles after the scratchpad takes it. The ROTATE of 1,792
channels for eight tokens with one k = 6, m = 28 block (the input of the
512 x 1,792 down projection) takes 5,976 cycles against the budget of 8,000
(``make test``, ``tb_fn_rot``). More than half of that is the order-m stage,
112 groups of 28 cycles. Each block also costs about 25 cycles of read latency, FWHT flush
and start, so passes of many small blocks are slower than their row count
suggests.

Area and timing
---------------

In the whole design's synthesis (``make synth``) the unit's latest paths ran
from k through the half selects of the fifth FWHT stage into its adders, and
from the sign of an order-m term through all 34 bits of its sum. Both selects
now start at registers, and an order-m carry crosses 17 bits at most, so
neither family is near the clock in the unit's own synthesis. It has 67 register-file macros (58
for the block buffer, 9 for the write queue). The order-m stage is the largest
part, and its 128 adders set the rate of a pass: halving them would halve the
rate for m of 16 and more, and the 1,792-channel case would then take about
9,100 cycles, over its budget. The order-m sums and the magnitude step of the
output lanes carry 34 bits, two more than the usual limit, because a sum of 32
runs of 29-bit values needs them. The buffer's address and write-enable
registers drive all its macro columns, so they load every cycle and have
nothing in front of them.

Laid out alone (``make pnr-fn_rot``) against the insertion budget of "Layout"
in Microarchitecture (L\ :sub:`in` = 30 ps, L\ :sub:`out` = 230 ps), the RTL
before the reciprocal's radix-4 change missed hold at BC by 1.5 ps on one
path, so that layout does not pass sign-off.

.. list-table:: ``make pnr-fn_rot``, routed, 2.6 ns, before the reciprocal's radix-4 change
   :header-rows: 1

   * - Corner
     - Setup worst slack (ps)
     - Hold worst slack (ps)
     - Failing endpoints
   * - WC
     - 171.1
     - 112.0
     - 0
   * - BC
     - 628.8
     - -1.5
     - 1

The failing path runs from the state register ``state_q[4]`` to the output
``busy_o[0]``, whose flop sees its clock at 238 ps at BC, 40 ps after the
earliest sink (197.8 ps), and it has no hold buffer. The routed unit has
477,313 cells and 67 macros in 74,098 um², with no DRC fault, and the layout
took 26 minutes on two threads. A second run with hold repaired to 80 ps in
hand met hold (+52.5 ps at BC) but missed setup at WC by 205.5 ps on the
magnitude register of the tracker, so it was not kept. Its routed netlist was
proved equal to the RTL in 4 minutes 50 s. Neither run has the reciprocal's
radix-4 digits, which the rotation unit shares with the vector unit, and no
layout of the current RTL was made. Synthesized alone on commit 8a6cd4a
(``make synth-fn_rot``), the unit has 238,713 cells and 54,372 um², and it
meets the clock with 1.5 ps before layout repair, at the carry-save register
of an output lane's multiplier, and with 269 ps by synthesis's layout
estimate.

The part proofs (``make eq-parts-fn_rot EQ_BUDGET=600``) proved all 75 parts
before the reciprocal change. The reciprocal is now synthesized alone for
hints (``EQ_HINTS_fn_rot``), with which its copies in the vector unit prove in
23 s.

Abort
-----

An abort of the command's context, or a change of its epoch, moves the unit to
its abort state at once. It stops issuing reads, drops the read data still
arriving, clears the FWHT and the order-m stage, empties the write queue
(writes already on a lane finish) and lets the output lanes and the scale
pipeline run dry. It then goes idle, with busy low, and posts no completion.
An abort in the completion cycle wins.

Verification
------------

``tb_fn_rot`` runs ROTATE cases written by a generator that calls the
reference model (``rotate_int`` and ``quantize``) and checks work and dest bit
for bit. It also compares the FP32 work rows of every token with a float64
rotation of the same input and fails below 70 dB. The scratchpad model serves
each lane through a stage of two entries whose head is granted at random (40%
to 100%), answers a read two cycles after its grant, makes a write at its grant
and reports it one cycle later, and a write outside work and dest fails. A
sweep that read back rows before the writes of the sweep before it were
reported would read old rows and fail.

The FP32 and conversion units of the output lanes and of the scale pipeline
check that their operands and results are known only in the token lanes of
the command's step. The unit takes ``step_i`` from the scheduler for this
alone, and it drives no logic in synthesis. Lanes at or above the token count
carry TB words that the step never wrote, and no kept result reads them.
``tb_fn_rot`` sets eight tokens, so every lane is checked there.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Cases
   * - ``tb_fn_rot`` (seeds 1 to 3)
     - n of 64, 512, 1,792 and 4,096, k from 1 to 6, m from the set 1, 2,
       12, 20, 28 and 32 and others, overlaps of 0, 2, 62 and 66 channels and
       full overlap, zero tokens, FP16 subnormals and the largest FP16 values,
       one abort and re-run, and the 1,792-channel rate case with full grants
       (fails above 8,000 cycles)
   * - ``tb_fn_rot_abort`` (seeds 4 and 5)
     - four aborts of a 1,792-channel ROTATE, from the first reads to the
       quantize sweep, each followed by a correct re-run
   * - ``tb_fn_rot_random_init`` (seed 6)
     - the cases of ``tb_fn_rot`` with every register of the unit starting
       from a random value, because no register may carry control out of
       reset
   * - ``tb_fn_npu_decode``
     - three decoding steps of the rotated target model at the top level,
       with the ROTATE instructions of its program
   * - ``tb_fn_rot_long`` (seeds 1 and 2)
     - n of 14,336 (2^9 x 28) and 16,384, one and two passes
   * - ``tb_fn_rot_held_writes`` (seeds 1 to 3)
     - six cases with fast order-m stages (m of 1, 2 and 8) and two overlaps,
       with both write lanes held back now and then for 40 to 400 cycles
   * - ``tb_fn_npu_rotate_busy``
     - three 1,792-channel ROTATEs at the top level with m = 2 while a DMA
       load writes the same TB banks

Pass widths are multiples of 2^k with k at least 1, so the overlap U + L - n
is always even. The odd overlaps of 1, 63 and 65 channels cannot be
configured and are replaced by 2, 62 and 66.

The worst signal-to-error figure over the cases of ``tb_fn_rot`` is 104.4 dB
(``make test``).
