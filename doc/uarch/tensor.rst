Tensor engine
=============

The tensor engine (``fn_tensor``) runs MATMUL. Its array holds 128 weight lanes
by 8 token lanes of INT32 accumulators and takes one input channel k per cycle,
which is 1,024 multiply-accumulates. It works output-stationary on tiles of 128
output channels. Within a tile it walks the groups of input channels (128, or
all of K), and at the end of each group the accumulators move to a hold bank
while the next group starts at once. The drain empties the hold bank one weight
lane (eight tokens) per cycle through the FP32 chain of :doc:`../numerics` into
a partial sum per lane, and after the last group of a tile sends the sums to
the TB or to the argmax of the command's context.

An accepted command waits in one of four slots. Four walkers visit the slots in
acceptance order, each at its own pace: the weight fetch, the activation fetch,
the issue stage and the drain. So the weight stream of the next matmul is read
ahead while the last one still drains, and completions leave in acceptance
order.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_tensor.sv``
     - command intake, slots, completions, busy
   * - ``fn_tensor_wfetch.sv``
     - ring reads on the four weight lanes and the lane FIFOs
   * - ``fn_tensor_afetch.sv``
     - activation rows, token scales and scale-table words on the activation lane
   * - ``fn_tensor_scales.sv``
     - queue of group scales for the drain
   * - ``fn_tensor_issue.sv``
     - stream walk, operand unpacking, release pointers
   * - ``fn_tensor_array.sv``
     - MAC cells, hold bank scales and the array control register
   * - ``fn_tensor_mac.sv``
     - one MAC cell: product, accumulator and hold word
   * - ``fn_tensor_drain.sv``
     - FP32 drain, partial sum RAM, output queue, argmax port
   * - ``fn_tensor_pkg.sv``
     - private types and sizes

Commands
--------

The engine takes only MATMUL. It reads K from ``size_a`` and N from ``size_b``,
the sizes that decode has resolved, and ignores the size operands. In table
mode the 16-bit ``scale`` operand holds the TB word address of the scale table
(bits 14:0), and in immediate mode the FP16 scale itself. Five intake stages
derive the counts that the walkers need (the stream length is a multiply split
into slices over two of them), so a command takes a slot five cycles after it
is accepted. ``cmd_ready_o`` is high while the slots and the
intake stages together hold fewer than four commands.

.. list-table:: Counts derived at intake
   :header-rows: 1

   * - Count
     - Value
   * - tiles
     - ceil(N / 128)
   * - groups per tile
     - ceil(K / 128) in 128-channel mode, 1 in whole-K mode
   * - ring words per input channel
     - WB: 2 at INT4, 4 at INT8. KVB K tiles: 4. KVB V rows: ceil(N / 32). Draft: none
   * - ring words per tile
     - K x words per channel, plus 8 x groups for WB
   * - stream length
     - tiles x words per tile (V rows take one tile, N is at most 128)

The WB stream always carries the eight scale words ahead of each group, as the
layout in LPDDR does. A command in table or immediate mode skips them. The KVB
and draft streams carry no scales, and stream mode on those sources takes the
immediate instead.

Weight supply
-------------

Ring words are counted from the ring's last reset, so word q lies at WB word
q mod 16,384 or at word q mod 4,096 of the context's KVB half. The weight
fetch reads word q on lane q mod 4, which lets each lane follow its own bank
grants. Each lane keeps only the row of its next word (the word number without
its two low bits), because the low bits always equal the lane number, and the
full pointer is formed from the row and the lane where it is compared and sent
out. A lane asks for its next word when that word is below the landed
pointer, inside the command's stream, and its FIFO of eight words has room for
the answer. The issue stage takes the words back in order by rotating the four
FIFO heads by the stream position. The fetch moves on to the next slot only
when all its lanes' answers are home, so every FIFO entry can carry the slot
that asked for it.

The issue stage owns the release pointers. When its read position leaves a WB
half (8,192 words) or a KVB slot (2,048 words), the release pointer moves to
the start of the new half, and when a command's stream ends it moves to the
end of the stream. A ring reset sets the fetch position, the read position and
the release pointer of that ring to zero. ``ring_reset_i[0]`` resets WB and the
KVB half of context 0, and ``ring_reset_i[1]`` the KVB half of context 1.

The draft source needs no fetch. The issue stage takes one ``draft_beat_t``
per input channel straight from the port, and ``last`` must mark the final
beat of the matrix.

Activations and scales
----------------------

One lane serves three kinds of TB reads, in this priority:

1. the per-token scale word of each command, once, before any of its rows,
2. scale-table words, eight per group, for the command at the issue stage only,
3. activation rows, one word of four rows every four input channels, read
   again for every tile.

Rows run ahead of the issue stage by up to eight words, into later commands.
The token scales are converted to FP32 as they arrive and kept in the slot.
Table words wait for the command to reach the issue stage, because they share
the group scale queue with the stream scales, and the queue must stay in group
order. The queue holds two groups of 128 FP16 scales. A group leaves it when
its last channel is captured, and its scales then travel with the hold bank.

Issue and array
---------------

For each input channel the issue stage unpacks 128 weights (INT4 nibbles
sign-extended, or INT8 bytes, with lanes past 32 per word zero for V rows of
fewer than 128 channels) and the activation row of channel k, and registers
them. The array is built from 1,024 copies of one MAC cell (``fn_tensor_mac``),
one per weight lane and token. A cell multiplies its weight and activation into
a 16-bit product register and, in the next stage, adds the product into its
INT32 accumulator, which a group's first channel starts from zero. The array
itself holds only the control register, the hold bank's scales and the wiring
that chains each cell's hold word to the cell of the same token one lane up.
``mac_busy_o`` is high in exactly the cycles in which that add takes a valid
channel. A group's last channel also writes the finished sums into the hold
bank, two cycles after it issues. The two scale-word cycles of each WB group
issue no channel, so a long INT4 or INT8 matrix with 128-channel groups reaches
128 of every 130 cycles at best.

The hold bank is a shift register that the drain empties lane 0 first. A last
channel therefore issues only when no other capture is in flight, at most three
lanes remain in the hold bank, and the drain is sure to take them in time. The
drain can be held up only by output credits, so when the held group is the last
of its tile the credits must cover the remaining lanes. In table and stream
mode the group's scales must also be complete at the head of the queue. In
steady state a group of 128 channels finds the hold bank empty just in time,
and the array never waits for the drain.

Drain
-----

Every lane of every group goes through the same pipeline. All eight tokens of a
lane move together, through eight copies of each FP32 unit.

.. list-table:: Drain stages, in cycles after a lane leaves the hold bank
   :header-rows: 1

   * - Cycle
     - Step
   * - 0 to 1
     - FP16 group scale to FP32 (immediate in immediate mode)
   * - 0 to 3
     - accumulator to FP32
   * - 1 to 4
     - s = group scale x token scale
   * - 4 to 7
     - p = v x s
   * - 6
     - partial sum read, except at a tile's first group
   * - 7 to 12
     - sum = partial sum + p, from +0 at a tile's first group
   * - 12
     - partial sum write, or the output of the tile's last group

The partial sums live in a 128 x 256-bit RAM (``fn_ram_1r1w``), one word per
weight lane. Every group drains all 128 lanes, even in a partly filled tile.
That keeps a lane's read of one group at least 128 cycles behind its write of
the last one, which the 12-cycle pipeline needs.

After the last group of a tile, lanes below N go either to the argmax port as
one ``argmax_upd_t`` per output channel, or into an output queue of 16 entries
that feeds the drain write lane, one FP32 row per output channel at
``dest_addr + j``. Argmax updates need no handshake. A lane of a tile's last
group leaves the hold bank only with an output credit, and the credit returns
when its entry leaves the queue or when it turns out to carry nothing.

Completion, abort and busy
--------------------------

The last lane of a command's last group carries a retire mark into the output
queue. A TB write taken by the write lane is not yet written: it may wait in
the lane's request stage (see "Lane protocol" in :doc:`spad`), and the
scratchpad reports it with ``spad_out_done_i`` one cycle after the bank takes
it. So when the retire mark leaves the queue it waits in a register with the
count of writes taken and not yet reported (at most three), which each report
lowers, and the slot is freed when the count is zero. The completion is posted
one cycle later, so it always follows every TB write of the command into its
bank. A second retire mark waits in the queue until the first has gone.

``abort_i[c]`` marks every slot of context c as aborted, and so does a command
that arrives with an epoch other than ``epoch_i`` of its context. From then on
the fetches skip the command and the issue stage flushes it at its next cycle.
The flush waits until the fetches have left the slot and their answers are
home, drops the slot's words from the lane and row FIFOs, clears the scale
queue and then issues a marker into the hold bank, which retires the slot
through the drain without a completion. A tile of an aborted command that is
already in the hold bank is dropped in one cycle, all but its last lane, which
goes down the drain pipeline because it may carry the retire mark. Emptying
the bank lane by lane would keep the context busy for up to 128 cycles after
the abort, which is a large share of the restart budget of a squash. Drain
output of an aborted command is dropped, except a TB write already shown on the write lane, which stays until
it is taken and is written; the slot retires only after its report, so
``busy_o`` covers it. The engine does not reset the aborted context's ring pointers
itself, because the owner's ring reset follows the abort. ``busy_o[c]`` is high
while any slot or intake stage holds a command of context c. A completion is
never posted for a command that retires in the cycle its context aborts.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Ports
     - Use
   * - ``cmd_*``, ``cpl_*``
     - MATMUL commands in, completions out in acceptance order
   * - ``epoch_i``, ``abort_i``, ``busy_o``
     - abort and squash, per context
   * - ``wb_*``, ``kvb_*``, ``ring_reset_i``
     - landed pointers in, release pointers out, in words since ring reset
   * - ``draft_*``
     - 128 INT4 weights per beat from the decompressor
   * - ``spad_act_*``
     - TB reads of rows, token scales and scale tables
   * - ``spad_w_*``
     - four ring read lanes, word q on lane q mod 4
   * - ``spad_out_*``
     - TB writes of output rows
   * - ``argmax_*``
     - one update per output channel, no back pressure
   * - ``mac_busy_o``
     - array adds a valid input channel in this cycle

Floorplan
---------

The partial sum RAM is four ``fakeregfile_128x64`` register files side by side
in the word, 64 bits each. They are placed by ``syn/fn_tensor/macros.tcl``,
which the flow runs as ``MACRO_PLACEMENT_TCL``, and the macro placer is then
left with nothing to do. The four stand in one column, 12 um apart and centred
in height, with their backs 30 um from the left edge of the core. Every one is
mirrored (MY), so its pin edge faces the logic on the right.

The script puts each RAM where its M4 pins lie on M4 tracks and its pin edge on
an M5 track. Rows stop 10 um short of every RAM edge (``MACRO_ROWS_HALO_X``),
which leaves a channel on the pin side with no cells and no rail vias. Hold
is repaired with 90 ps in hand and a second pass after global routing, as in
the other units laid out against the insertion budget ("Layout" in
Microarchitecture), and the core is sized for 45% utilization at a placement
density of 0.55 to leave room for the hold buffers.

Results
-------

The synthesis, layout and part-by-part proof figures below are of the RTL
with the drain's value delay as one register. The layout is made against the
insertion budget of "Layout" in Microarchitecture (L\ :sub:`in` = 30 ps,
L\ :sub:`out` = 300 ps). ``make pnr-fn_tensor`` took 14 minutes on the
shared machine without synthesis and 9.0 GB at most. A later run of the same
RTL gave the same figures in 27 minutes on two threads and 8.5 GB.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
     - Measured by
   * - MAC busy, 512 x 4,096 INT4 WB matrix, no stalls, from command
       acceptance to completion
     - 0.9753
     - ``make test-one T=tb_fn_tensor_long``
   * - MAC busy over the verify layer of the whole NPU (0.85 at least)
     - 0.8554
     - ``make test-one T=tb_fn_npu_perf_verify_layer``
   * - Synthesis at the slow corner, 2,604 ps clock
     - 518,653 cells, 113,283 of them registers, area 79,063 um\ :sup:`2`,
       worst slack 81 ps before layout repair and 231 ps by the layout
       estimate
     - ``make synth-fn_tensor``
   * - Layout at 2,604 ps, WC (slow cells, 0.63 V, 100 °C)
     - setup worst slack 89.0 ps, hold 58.8 ps, no failing endpoint,
       109 mW
     - ``make pnr-fn_tensor``
   * - Layout at 2,604 ps, BC (fast cells, 0.77 V, 25 °C)
     - setup worst slack 888.8 ps, hold 12.4 ps, no failing endpoint,
       171 mW
     - ``make pnr-fn_tensor``
   * - Layout size and routing
     - 963,175 cells with the four RAMs, 380,659 of them hold buffers,
       115,874 um\ :sup:`2`, 66.0% utilization, no DRC fault, earliest clock
       arrival at BC 265.5 ps
     - ``make pnr-fn_tensor``
   * - Equivalence part by part, 600 s a part
     - 48 of the 49 modules of the kept-hierarchy netlist proved, the MAC
       cell (1 s), the array with the cells as boxes (3 s), the drain (3 s)
       and the top (4 s) among them. The weight fetch gave no answer within
       the budget, with the hints of its own synthesis (its search for a
       relation between the registers used up its share at 501 s), so this
       run does not prove the unit. The target took 625 s with its two
       synthesis runs.
     - ``make eq-parts-fn_tensor EQ_BUDGET=600``
   * - Equivalence of the whole synthesized netlist, with the packed
       synthesis stages as hints
     - proved in 447 s
     - ``make eq-fn_tensor``
   * - Equivalence of the routed netlist with the RTL, 1,800 s
     - no answer within the budget on an earlier layout, so not proved, and
       not run on the layout above
     - ``make eq-routed-fn_tensor EQ_BUDGET=1800``
   * - Testbench, three random seeds, the limits suite and the long run
     - pass
     - ``make test-one T=tb_fn_tensor``, ``T=tb_fn_tensor_limits`` and
       ``T=tb_fn_tensor_long``

Testbench
---------

``dv/tensor/tb_fn_tensor.sv`` checks the engine against a C model
(``dv/tensor/model.c``) that generates every weight, activation and scale from
a hash and computes each expected row in the order of :doc:`../numerics`. The
testbench holds the TB, WB and KVB contents, produces each ring stream as a
DMA would (writing only into released words, with random bursts and random
landed progress) and serves the five read lanes with random grant stalls and
latencies of three to six cycles. The write lane is served as the scratchpad
serves it: a stage of two entries, ready while it holds at most one, whose
head is written at random, and a report one cycle after the write. A row counts
as written only once the engine has seen its report, so a completion that came
before the report of its last row would fail. It checks every TB write and argmax update bit for bit, the order
and epoch of completions, that every ring read is of a landed and unreleased
word on the right lane, that release pointers never move back or pass the
landed pointer, and that no valid or ready output is high in reset.

The random run draws about 45 commands of every source, format, group mode,
scale mode and output mode, with K and N across tile and group boundaries, and
aborts some of them at random points. Halfway it resets the engine in the
middle of work, so the second half starts from whatever the unreset datapath
registers hold. The long run (``+long``) covers K = 14,336 from WB, a V-row
matrix over a window of 8,183 positions and a draft matrix, and then measures
MAC busy on a matrix with no stalls and prints ``MEASURE tensor_mac_busy``.

``tb_fn_tensor_limits`` (``+suite=limits``) runs V rows of 1 to 128 channels,
so one to four ring words per input channel (65 to 96 channels give three),
K tiles of 64 and 128 channels and INT8 WB rows in every scale mode. Then, in
eight rounds, a long WB command of context 0 lets the rows of the next command
be read ahead, and that command, a short V-row matrix of context 1 in table
mode, has its scale-table reads held back on the activation lane. Once a held
read has waited 4 to 40 cycles, context 1 is aborted, and a further V-row
command of context 1 must run as usual. The testbench fails if no abort came
while the command's rows were all read and its stream had landed, so that
only the scales were missing. Six more rounds hold back the WB stream of a
command of context 0 in every format and scale mode. Some 4 to 40 cycles after
the command's activation scales have been answered, while the issue stage waits
for the stream's first scale words, context 0 is aborted, and a V-row command
of context 1 follows. The testbench fails if no abort came before any word of
the held stream was written.
