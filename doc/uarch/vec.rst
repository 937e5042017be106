Vector unit
===========

The vector unit (``fn_vec``) runs VECTOR with the numerics of :doc:`../numerics`.
It has sixteen FP32 lanes, one per token lane of two channel rows, so it takes
two TB rows per cycle. It reads up to four words and writes up to two words per
cycle on its scratchpad lanes, and runs one command at a time for either
context.

A command runs as a short list of passes over its rows. A pass turns the rows
into read groups of up to four words, pushes each group through the lanes and
either writes the results or folds them into per-token reductions. Between two
passes the unit waits until the lanes and the output queue are empty, and the
token unit turns the reductions into the per-token factor that the next pass
multiplies by. The token unit has one multiplier and one reciprocal square
root, which take the eight tokens one per cycle, the quantization scale
pipeline that the rotation unit uses too, and it borrows the reciprocal of
the first eight lanes. Each step that uses them takes eight cycles longer
than it would with a unit per token, which is small against a pass, and saves
seven of each. Reciprocal square root runs once per token and command
(RMSNORM), so the unit has exactly one.

.. list-table:: Passes of each function
   :header-rows: 1

   * - Function
     - Passes
     - Per-token work between passes
   * - RMSNORM
     - sum of squares, then (x r) gamma
     - tree, rcp(K), mean, epsilon, rsqrt
   * - SOFTMAX
     - maximum, exp written to dest, then scaling of dest
     - maximum of both halves, later tree and rcp(sum)
   * - QUANTIZE
     - absolute maximum, INT8 rows, scale word
     - scale, FP16 round trip, rcp
   * - TRANSPOSE, COPY
     - one move pass without the lanes
     - none
   * - every other function
     - one pass
     - none

Lanes
-----

A lane has two FP32 multipliers, one FP32 adder, the fixed-point exp and
reciprocal, and the FP16 and INT8 output conversions. These are the units
that the busiest function needs at one element per cycle: SWIGLU needs exp,
an add, a reciprocal and two multiplies per element, softmax's exp pass a
multiply, an add and exp, and ROPE two multiplies and an add. The settings of
a pass route the units into one chain and tap it at one point, so every
result of a pass has the same latency and results leave in order. The write
side therefore counts rows instead of carrying addresses through the
pipeline. SWIGLU runs exp on -g straight from the operand, then the adder for
1 + e, the reciprocal and both multipliers ((g s) u). Every other function
starts with the multipliers, and softmax's exp pass feeds the adder's output
(z - m) to exp. Each lane registers its own copy of the pass settings, with
the operand selects already decoded, so the decode and its fan-out stay off
the paths into the multipliers. The copies are marked to be kept, because
synthesis would otherwise merge the equal registers of the sixteen lanes.

The multiplier inputs feed the partial products of their first stage
directly, so we keep selects off them where we can. Three operand muxes are
left (the reciprocal or a1, a2 or the first product, b2 or the delayed side
operand), and each byte of each of them has its own select register, so one
register drives eight bits. The late g and u of SWIGLU pass no mux in the
lane, because the feed loads them into b1 and side, which SWIGLU does not use
otherwise. TOFP32 needs no select either. The feed converts zero for every
other function and loads zero into a1 for TOFP32, so it hands the lane the OR
of the converted value and a1.

.. list-table:: Result taps
   :header-rows: 1

   * - Tap
     - Functions
     - Chain
     - Latency from the operand stage (cycles)
   * - first multiplier
     - SCALE, REQUANT, TOFP16, TOFP32, QUANTIZE, softmax maximum and scaling,
       RMSNORM sum of squares
     - multiplier
     - 3
   * - second multiplier after the first
     - RMSNORM output
     - multiplier, multiplier
     - 6
   * - adder
     - ADD, ROPE
     - both multipliers, adder
     - 8
   * - exp
     - softmax exp pass
     - multipliers, adder, exp
     - 19
   * - second multiplier after the reciprocal
     - SWIGLU
     - exp, adder, reciprocal, multiplier, multiplier
     - 28

The table functions follow "Table functions" of the numerics: they compute
in integers and round once at the end (``fn_vec_round``), instead of chaining
FP32 operators. Exp takes 11 cycles and reciprocal 6, and reciprocal square
root 8, in the token unit. Each stage holds at most about one 16 x 16 multiply
or one wide add, which is what fits the period at the slow corner, so exp
splits its wider products in two halves, or leaves them as a sum and a carry
word, and adds them up in the next stage.

.. list-table:: Exp pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register and special cases
   * - 2
     - the 24-bit significand times the 36-bit INV_LN2, as two 24 x 18
       products
   * - 3
     - sum of the two halves
   * - 4
     - shift by the exponent (A)
   * - 5
     - n and U from one 39-bit add
   * - 6
     - U C1 as a sum and a carry word, from a carry-save tree over one row of U
       for each of the ten set bits of C1, the squares of U >> 8 (16 bits) and
       U >> 14 (10 bits), and (U >> 14) C3
   * - 7
     - U C1 as one 50-bit add, us^2 C2, and the cube term as a 20 x 15 product
   * - 8
     - P as the sum of its three terms, and the table entry Tj
   * - 9
     - Tj 2^20 + (Tj >> 9) P as a sum and a carry word, from a carry-save tree
       over one row of Tj >> 9 for each of the 25 bits of P and a row of Tj
   * - 10
     - Y as one 51-bit add of the two words
   * - 11
     - rounding

Exp leaves the carries of U C1 to the add of stage 7, which has to add two
words anyway, so stage 6 holds no carry chain for it. Stage 9 works the same
way for Y, so the product of Tj and P has no carry chain of its own and stage
10 adds just two words. P is signed, and its sign bit weighs -2^24. We
subtract that row as the complement of Tj >> 9 and add the 1 of the negation
as one more row.

Reciprocal takes D = 2^32 - M R0 from a 24 x 9 product, a 16-bit square,
an 11 x 10 product and a 9 x 26 product. The last one uses R0 as radix-4
digits (five rows of 0, +-delta or +-2 delta), recoded and registered a stage
earlier, so the product starts from the digit selects. Reciprocal square root
reads R0^2 from a second table in its first stage, then takes M R0^2 as two
25 x 10 products, a 17-bit square and a 16 x 11 product. The stage saved on
R0^2 goes to the 10 x 25 product, formed as two 5 x 25 halves of R0 and
added up with R0 2^30 in the next stage.

The tables and constants are ROMs in ``fn_vec_table_pkg.sv``, which
``fn_vec_table_gen.py`` writes. Run the script again after any change of the
table rules and commit both files.

SWIGLU needs g and u again 22 cycles after the lane entry, when the
reciprocal is done. We write them into a 128 x 1,024-bit RAM every cycle and
read them back at a fixed address offset, so the delay costs 16 register file
macros (8.36 x 33.6 um each) instead of about 1,400 flops per lane. The read
runs a cycle ahead, and the feed registers g into b1 and u into side, so u
reaches the second multiplier through the delay line of the side operand.

Masked softmax rows are forced to -inf at the exp input, which gives the +0 of
the numerics without a separate path. The maximum pass drops masked rows with
the same mask, delayed to the first multiplier's output.

Softmax rows and partial sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Softmax keeps its partial sums by position, and in a tree step several slots
can hold one position. The feed works out, for each of the two rows of a
group, the mask of every token and the partial the row goes to, in a register
stage after the operand stage. The lanes only need the mask at the exp input
and at the first multiplier's output, so the stage costs no latency, and the
region compares stay off the operand registers. Setup gives the row
``region_row`` at which the region base lies, counted from the window start,
and the row ``region_end`` eight rows later. A row r below ``region_row`` is
kept by token t from ``keep_low[t]`` on and goes to partial
``(s0 + r) mod 16``. A row inside the region is region slot
``j = (r - region_row) mod 8``, found with a 3-bit subtract, and is kept where
``visible[t][j]`` is set and goes to partial ``(B + so[j]) mod 16``, which
setup forms for all eight slots. A row from ``region_end`` on is masked.

The mask and the partial numbers travel beside the lanes in a delay line of
18 stages to the exp output. A token writes its partial only for the rows it
keeps. A masked row would add +0, which leaves the partial as it is, so
skipping the write gives the same bits in every step, and it keeps the
region's shared positions apart.

The accumulation adders take five cycles and have no interlock. Rows arrive
in slot order, two per cycle, so without a region each partial is read once
every eight cycles. With a region, take nodes 1 to 4 of a verify, which are
siblings at slots B + 1 to B + 4 and all at position B + 1. They reach the
partial of B + 1 in two consecutive cycles. Token 3 keeps only slot B + 3,
so it reads and writes the partial once and the three other rows do not
touch it. Had every row written, the write of B + 4 would have come last and
dropped the term of B + 3. The previous kept row of the same partial sits at
least 16 slots earlier, as long as no region slot holds a position above its
slot (``so[j] <= j``), which every region of the interface meets. Its write
has then landed eight cycles before. Where a token keeps two slots of one
position, which no legal region does, both read the partial within four
cycles, before either write lands, and the later slot's write is the one
that stays, as the numerics define it. Within one cycle the second row's
write wins. ``fn_vec_ctrl`` asserts ``so[j] <= j`` for the
slots below P + n and P + n <= B + 8 at the setup of every SOFTMAX, and
``fn_vec`` asserts that the delay line lines up with the exp output.

The maximum pass needs no such care, because ``max`` has no order.

Reads and writes
----------------

Each read lane holds one request until the scratchpad takes it and counts its
outstanding reads against an 8-entry response FIFO, so a response always has
room. A group descriptor waits in order until all the lanes it used have
returned their words.

The lanes cannot stall, so a group enters them only after it has reserved room
in the 128-entry output queue, which is larger than the longest lane latency.
An INT8 pass reserves one entry per group and returns the unused half, and a
transpose block reserves four entries for its two groups. The queue sits in a
1R1W RAM behind a four-entry staging FIFO that covers its read latency, and its
entries leave on both write lanes at once.

The softmax scaling pass reads the words that the exp pass wrote. The unit
starts it only after the scratchpad has reported every write of the exp pass on
``spad_wr_done_i``. An accepted write can still wait in the scratchpad's request
stage, so acceptance alone would not order it before the reads.

Transpose works on blocks of eight words. One word from each of the eight token
rows, or the eight channel words that hold the same channels, is a fixed
permutation of 2,048 bits in all three element types. Two read groups fill a
block and four entries of two words write it.

Control
-------

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Use
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - VECTOR commands. The resolved ``length`` is taken from ``size_a``.
       Ready is high only while the unit is idle.
   * - ``cpl_valid_o``, ``cpl_o``
     - one-cycle completion with the command's context and epoch, after the
       scratchpad has reported every output word written
   * - ``epoch_i``, ``abort_i``
     - the running command stops when its context is aborted or its epoch
       changes
   * - ``busy_o``
     - set for the context of the command in the unit, from acceptance to
       completion or the end of an abort
   * - ``step_i``, ``ctx_cfg_i``
     - P, n, F, the step region and the KV capacity of the softmax window
   * - ``spad_rd_*``
     - four read lanes (LaneVecRead0 to 3)
   * - ``spad_wr_*``
     - two write lanes (LaneVecWrite0 and 1)

The window start and each token's kept range are computed in four setup cycles
after acceptance, relative to the window start, so the mask needs only small
compares per row. The first cycle folds the lowest lane offset of the n
lanes, like each token's own offset, into a span ``17 + offset - C``, so the
window start ``max(F, B + span)`` and each token's low end take one add and
one compare, as they did from P before. It also forms the partial numbers of
the eight region slots and registers the visibility matrix. The lowest offset
of each context is found from ``step_i`` and registered in every cycle, since
the step arrives late and finding it in front of the add left the setup path
with 12 ps to spare in synthesis. A step is set long before any of its
commands arrives, and an assertion checks that the register agrees at
setup.

An abort stops the read groups, drops what is still in the output queue and the
results still in the lanes, and lets requests already presented to the
scratchpad finish. The unit reports idle once every outstanding read has
returned and every word taken on the write lanes has been reported written,
and it posts no completion. An abort in the cycle of the completion wins.

Implementation
--------------

Synthesized alone at the slow corner on commit 8a6cd4a (``make
synth-fn_vec``), the unit takes 344,685 cells and 56,005 um². It meets the
clock with 20.7 ps to spare and no failing endpoint. The latest endpoints are
the lane-offset minimum of the control (``min_offset_q``, from the step input)
and the reciprocal's Y. Exp's stage 9 and 10 endpoints have more than 240 ps,
and the multiplier inputs more than 190 ps.

The layout below is of this RTL, with the insertion budget of "Layout" in
Microarchitecture (L\ :sub:`in` = 30 ps, L\ :sub:`out` = 265 ps). It was made
before the sign-off flow repaired slew and load after its last hold repair.

.. list-table:: ``make pnr-fn_vec``, routed, 2.6 ns
   :header-rows: 1

   * - Corner
     - Setup worst slack (ps)
     - Hold worst slack (ps)
     - Failing endpoints
     - Pins past the slew limit
   * - WC
     - 100.2
     - 100.9
     - 0
     - 6
   * - BC
     - 603.9
     - 12.6
     - 0
     - 0

The routed unit has 527,242 cells, 146,739 of them hold buffers, and 25
macros in 70,716 um² (63.3% utilization), with no DRC fault and no unrouted
net. The six slew faults at WC fail the sign-off check, so this layout does
not pass it, and the unit was not laid out again with the repair. The
earliest clock arrival at a sink is 162.2 ps at BC, inside 30 to 265 ps. The
target took 18 minutes with its synthesis on three threads.

The equivalence of the synthesized netlist is proved part by part
(``make eq-parts-fn_vec EQ_BUDGET=600``). On this RTL 51 of the 53 modules
of the netlist with the parts kept proved without hints, and the two copies of
the reciprocal had no answer. The reciprocal is therefore also synthesized
alone, and with its stages as hints (``EQ_HINTS_fn_vec``) both copies proved
in 23 s each, in a run on the RTL before exp's stage 9 change that proved all
53 parts.

The routed netlist is not proved, and its proof was not run on this layout. On
an earlier layout ``make eq-routed-fn_vec EQ_BUDGET=1500`` ended without an
answer when its budget ran out, which fails the target. The checker could read
none of the synthesis stages that guide it ("Notes" in "Team tools"), so it
searched without them. For that reason ``fn_vec`` stays out of
``EQ_ROUTED_UNITS``.

Verification
------------

``dv/vec/tb_fn_vec.sv`` runs directed sweeps of the table functions (see
:doc:`../verification`), then 160 random commands per seed, and aborts every
tenth random one. Its scratchpad model serves each lane as the scratchpad does:
a request stage of two entries, ready while it holds at most one, whose head is
granted at random. A read is made at its grant and answered two cycles later,
and a write is made at its grant and reported on ``spad_wr_done_i`` one cycle
later. It checks every write address. The write queue counts as empty, for the
end of a pass or of the command, only once every word it handed to a lane has
been reported written. The expected TB image comes
from ``dv/vec/model.c``, a C model written from the numerics in C float with the
flush rule and with the table functions in 64-bit integers, and every one of the 2,048 modelled words is compared bit for bit
after each command. The model also checks every exp, reciprocal and reciprocal
square root it evaluates against double precision with the bound of the
numerics.

``tb_fn_vec_region`` (``+region``) runs SOFTMAX only, with the model's region
rule. It starts with a verify whose nodes 1 to 4 share a position, at four
window starts so that the four slots fall on both halves of the lanes, then
runs 200 random commands: verifies of random trees with up to three pending
lanes, draft level steps with their base below P, and chain steps. Lanes at
or above n get random offsets and visibility, which the unit computes too.
The run fails if no region had four slots of one position.

.. list-table:: Source files
   :header-rows: 1

   * - File
     - Contents
   * - ``fn_vec.sv``
     - lanes, lane occupancy and reductions, connecting the parts below
   * - ``fn_vec_ctrl.sv``
     - command intake, setup, pass order, abort and completion
   * - ``fn_vec_feed.sv``
     - read groups, output queue reservation, operand stage and the SWIGLU delay RAM
   * - ``fn_vec_output.sv``
     - packing of lane results, direct entries and the output queue feed
   * - ``fn_vec_lane.sv``
     - one FP32 lane
   * - ``fn_vec_exp.sv``, ``fn_vec_rcp.sv``, ``fn_vec_rsqrt.sv``,
       ``fn_vec_round.sv``
     - table functions in fixed point and their final rounding
   * - ``fn_vec_qscale.sv``
     - quantization scale and its reciprocal, one token per cycle, also used
       by the rotation unit
   * - ``fn_vec_token.sv``
     - partial sums, maxima, tree and per-token factors
   * - ``fn_vec_reader.sv``, ``fn_vec_writer.sv``
     - read lanes, output queue and write lanes
   * - ``fn_vec_transpose.sv``
     - block transpose
   * - ``fn_vec_delay.sv``
     - side data delay lines
   * - ``fn_vec_pkg.sv``, ``fn_vec_table_pkg.sv``
     - constants, the types passed between the parts, and the generated tables
