Microarchitecture
=================

Felting-NPU is one clock domain at 384 MHz (2.6 ns). At the ASAP7 slow corner a
stage holds about one 32-bit add or one 16 x 16 multiply, so every FP32
operation is a multi-stage pipeline from the common library and every unit is
built from fixed-latency pipelines joined by valid/ready handshakes and FIFOs.
Each unit's own page below gives its pipeline and its budget. This page gives
the budgets that cross units and the scratchpad allocation for an 8B model.

The method comes from "A 14.08-to-135.69Token/s ReRAM-on-Logic Stacked
Outlier-Free Large-Language-Model Accelerator with Block-Clustered
Weight-Compression and Adaptive Parallel-Speculative-Decoding" (paper 31.1):
the local rotation with overlapped upper and lower passes (its Figure
31.1.3), the blockwise vector-quantized draft weights with one codebook read
per block (Figure 31.1.4), and adaptive parallel draft-and-verify run by
instruction queues joined by a counter matrix (Figure 31.1.5). Its stacked
memory, multi-chip system and clocks are not part of this design.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``fn_regs``
     - AXI4-Lite register port, shadow and active sets, arming, interrupts,
       performance counters
   * - ``fn_sched``
     - program banks, fetch and decode, eight queues, counter matrices, issue,
       epochs and squash
   * - ``fn_dma``
     - two LPDDR read managers, the write manager, moves, streams, KV
       appends, program and token-history clients
   * - ``fn_spad``
     - TB, WB and KVB banks with per-bank arbitration among 21 lanes
   * - ``fn_tensor``
     - 128 x 8 INT8 x INT4/INT8 MAC array, hold bank and FP32 drain
   * - ``fn_vec``
     - 16-lane FP32 vector unit
   * - ``fn_spec``
     - argmax per context, step launch, verification, commit, squash and
       relaunch
   * - ``fn_vqdec``
     - NMS read manager, NMSCOPY, codebook slots and the 32-lane lookup
   * - ``fn_rot``
     - block floating-point FWHT and order-m rotation
   * - ``fn_fault``
     - fault collection, watchdogs and retry budget

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Weight supply
     - Two LPDDR read ports of 32 B give 64 B, or 128 INT4 weights, per cycle.
       An 8-token verify uses each weight eight times, which feeds 128 x 8
       MACs.
   * - Read latency cover
     - 400 ns is 154 cycles, or 4.9 KB in flight per port, against 16 bursts
       of 512 B (8 KB) per port.
   * - MAC busy on the 1,024 x 4,096 W4 verify layer
     - 10% R-channel backpressure leaves 57.6 B per cycle and the group scales
       add 3% to the stream, so the layer needs about 37,500 cycles for 32,768
       MAC cycles (87%). Start-up (about 160 cycles) and the final drain (about
       150) fit in what is left above the 85% target.
   * - WB bank conflicts
     - DMA writes win every bank, and the tensor engine reads ahead at up to
       128 B per cycle against 64 B consumed, so a lost grant costs no MAC
       cycle.
   * - NMS traffic of a 1,024 x 1,024 draft layer
     - Indices take 32 B per cycle at full rate and codebooks under 1 B per
       cycle at G = 32, against 64 B per cycle.
   * - NMS latency
     - The decompressor's index FIFO and 16 bursts of 1 KB cover 256 cycles
       (667 ns) at 90% of full rate.
   * - Restart after a squash
     - Squash done, relaunch, prologue, program-bank read, decode and issue
       take about 12 cycles against 100.
   * - Rotation precision
     - 70 dB allows a total relative error of 3.2e-4. Twenty fraction bits in
       the block floating-point integers and an FP32 residual factor leave a
       wide margin.

Scratchpad allocation for an 8B verify
--------------------------------------

The table is for a LLaMA-3-8B target (hidden 4,096, 32 heads of 128, 8 KV
heads, FFN 14,336, KV capacity 8,192) verifying eight tokens. Buffers of the
attention phase are dead during the FFN phase, so the two phases share the
same TB range. The target's window is the first 912 KB and the draft has the
last 112 KB, which holds a draft of hidden 1,024 with a KV capacity of at most
2,048 (its scores then take 64 KB).

.. list-table::
   :header-rows: 1

   * - Buffer
     - Phase
     - Size
   * - residual stream, FP32
     - both
     - 128 KB
   * - normalized input, INT8 and scales
     - both
     - 32 KB
   * - Q, K and V projections, FP32
     - attention
     - 192 KB
   * - Q of all heads, INT8
     - attention
     - 32 KB
   * - scores of one head, FP32 (window of at most 8,176)
     - attention
     - 256 KB
   * - probabilities of one head, INT8
     - attention
     - 64 KB
   * - attention output, FP32
     - attention
     - 128 KB
   * - gate and up slices of 3,584 channels, FP32
     - FFN
     - 224 KB
   * - SwiGLU output of 14,336 channels, FP16
     - FFN
     - 224 KB
   * - rotation work area, FP32 (14,336 channels)
     - FFN
     - 448 KB, over the gate and up slices and the attention buffers
   * - down-projection input, INT8 and scales
     - FFN
     - 112 KB

The attention phase peaks at 832 KB and the FFN phase at 912 KB (residual,
SwiGLU output, rotation work area and the INT8 result). Weight group scales
travel in the weight stream and never occupy the TB.

Timing and area
---------------

Each unit is synthesized on its own at the ASAP7 slow corner against the
2.6 ns clock of the SDC, which leaves 0.3 of the period outside the unit on
every input and output. RAM macros are timed from their Liberty models, and
area includes them. Synthesis builds for 90% of the period by its own estimate
of the layout, and the reports time the netlist against the full period (the
reason is given in Team tools, Notes). The table gives the final runs, each
made with the target in its first column.

.. list-table:: Units synthesized alone at the slow corner, 2.6 ns
   :header-rows: 1

   * - Make target
     - Cells
     - Area (um²)
     - Worst slack (ps)
     - Failing endpoints
   * - ``make synth-fn_regs``
     - 41,865
     - 7,189
     - 274
     - 0
   * - ``make synth MAIN_BUILD=fn_sched SYN_UNITS=``
     - 79,821
     - 34,096
     - 249
     - 0
   * - ``make synth MAIN_BUILD=fn_dma SYN_UNITS=``
     - 96,408
     - 18,636
     - 158
     - 0
   * - ``make synth MAIN_BUILD=fn_tensor SYN_UNITS=``
     - 522,727
     - 79,503
     - 135
     - 0
   * - ``make synth MAIN_BUILD=fn_vec SYN_UNITS=``, FP32 table functions
     - 891,561
     - 136,024
     - 122
     - 0
   * - ``make synth MAIN_BUILD=fn_vec SYN_UNITS=``, fixed-point table
       functions
     - 337,140
     - 54,548
     - 84
     - 0

The slacks are those of the netlist as synthesis writes it, with ideal
clocks, wire loads by fan-out and no sizing or buffering by the layout flow, so
they bound what placement and routing have to repair. They move by some
tens of picoseconds between runs after unrelated changes in the text.

Built for the full period and before the changes below, the same runs gave
-88 ps in ``fn_sched`` (3 failing endpoints), -168 ps in ``fn_dma`` (189),
-155 ps in ``fn_vec`` (434), 33 ps in ``fn_tensor`` and 133 ps in
``fn_regs``. The failing paths and what was done about them:

* The FP32 multiplier of the vector unit and the tensor drain formed four
  12 x 12 products in its first stage, and synthesis built each with a carry
  chain of its own, which missed the clock by up to 87 ps. The first stage now
  forms the 24 partial product rows and reduces them with a tree of 3:2 adders
  to a sum and a carry word, and adds only the low halves of the two. The
  second stage adds the high halves with the carry from below. The third
  stage rounds both normalizations side by side and selects with the top
  product bit, because the chain from that bit through the rounding increment
  to the overflow test also missed (by 41 ps). The latency stays at three
  cycles. The tree costs area: built for the full period, ``fn_vec`` grew
  from 127,492 um² to 135,990 um² and ``fn_tensor`` from 78,697 um² to
  79,385 um².
* In ``fn_sched`` an operand check in D2 stopped fetch in the same cycle, so
  a path ran from the active set through the size resolution and the check to
  the program counter. Such a fault now stops fetch from D3, as a TB window
  fault always did. The window length is picked from two lengths formed a
  stage earlier, and the fault record selects between the decode and the
  overflow index after its register, which took the abort input off the
  select of every index bit.
* The TB window check of VECTOR rows (every row a function reads or
  writes, where it had held each operand by its first word) is staged the
  same way. D1 picks each range's kind from the function and element type, D2
  forms the counts of the resolved size side by side (K + 1, K + 3, K + 7,
  K + 15 and K + 31 shifted, and ``(K + h + 1) / 2`` against ``K >= h`` for
  the ROPE tables) and registers the picked one with the instruction, and D3
  compares the same three ranges as before. The path from D3 to the program
  counter is unchanged. ``make synth MAIN_BUILD=fn_sched SYN_UNITS=`` gave
  79,821 cells, 34,096 um² and a worst slack of 249 ps, from the abort input
  to the program counter, against 78,647 cells, 33,988 um² and 167 ps (the
  D2 address add into the base registers) for the text before the change
  with the same tools. No path through the new counts is among the 20 worst
  endpoints. The CTX_STATUS drain bits leave ``fn_sched`` from a register.
* In ``fn_dma`` the row and word of a staged K beat come from the read
  tracker, and their decode reached every bit of the realigner's row table
  through an unbuffered net of fan-out 11 and 45 fF (about 15 cells in all).
  The table update now starts from a register. The burst generators added
  the burst length to the whole 40-bit address and computed row steps and
  the gather base behind wide selects. They now add the beats to the page
  offset only, with the page number incremented beside the length, keep row
  steps in a register and register the gather row index.
* The other failing paths of ``fn_vec`` were short selects in front of sums
  that synthesis had built as ripple chains: the transpose select behind a
  16-bit sum of the feed descriptor (-155 ps), the position sums of the
  vector control (-123 ps) and the maxima of the token unit. Once the paths
  above were shorter, synthesis spent the freed time on area as well, and
  built the final add of the multiplier (then still 48 bits wide) and the
  40-bit address add of decode as ripple chains that met its layout estimate
  and failed the report by up to 240 ps. Building for 90% of the period
  removed all of these, for at most 0.15% of area against the same text
  built for the full period.

Built for the full period, the changed text still met the clock in
``fn_sched`` (101 ps) and ``fn_tensor`` (45 ps), and no multiplier path
failed. ``fn_vec`` missed by 118 ps on 91 endpoints: the three-operand
position sum of the vector control (-109 ps), the read address of the delay
line macros (-17 ps) and the transpose select (-1 ps). The position sum now
adds two terms, with the token lane folded into the span register. The read
address was the write pointer less a constant and drove the address pins of
all sixteen macros, and one build for 90% of the period missed by 94 ps there
alone, through two unbuffered nets of 87 and 89 fF in an 8-cell path. The
read pointer is now a register of its own. The vector unit was not built
again for the full period after these two changes. ``fn_dma`` missed by
224 ps on 3,176 endpoints, from the abort input to the tracker write enables
of a read port. Those paths are about 20 cells deep and pass three
unbuffered nets with fan-outs of 89, 52 and 104, which take about half of
the time and which layout buffers.

The whole design is also synthesized with every unit in it and each unit kept
apart (``make synth``, slow corner, 2.6 ns, built for 90% of the period). The
run after the vector unit's table functions moved to fixed point had 1,667,384
cells, of them 305,473 registers, and 929,769 um² with the RAM macros. It
missed the clock by 128 ps on 441 endpoints (-20,263 ps in total), while the
layout estimate of synthesis met it with 264 ps to spare. The failing
endpoints were 220 in the decompressor, 162 in the DMA, 44 in the rotation
unit, 10 in the vector unit, 4 in the scratchpad and 1 in the tensor engine.
The run before that, with the FP32 table functions, had 2,249,568 cells and
5,432 failing endpoints with -227 ps worst.

Most of the 441 failing paths fell into two groups:

* The scratchpad grant. Every failing endpoint of ``u_dma``, ``u_spad`` and
  ``u_vec`` started at the read pointer of a DMA read port's lane FIFO. The
  DMA write request went through the bank arbitration in the same cycle, and
  the grant reached the macro address pins, the vector writer's staging
  registers and the DMA write trackers. This was logic depth across three
  units, not load. Each lane now enters a registered request stage of two
  entries, and the banks arbitrate among the stage heads, so the path ends at
  the stage flops. The stage makes a read one cycle longer and lets a write
  wait behind a contended bank, so the scratchpad reports every write on
  ``wr_done_o`` and the clients count a word as written only on that report
  ("Lane protocol" in :doc:`uarch/spad`).
* Unbuffered fan-out in the decompressor. The worst path, from the stream's
  read register to the codebook end position of the read manager, spent
  657 ps in one inverter driving 25 loads (96 fF) and about 300 ps more in two
  nets of fan-out 75 and 89, which layout buffers. Its logic alone fit the
  period. The issue and lookup decisions of the decompressor are now
  registers that drive only a few loads each ("Timing and area" in
  :doc:`uarch/vqdec`).

Synthesized alone with the same constraints, both units then met the clock
with no failing endpoint.

.. list-table:: Units synthesized alone after the changes
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Area (um²)
     - Worst slack (ps)
   * - Scratchpad
     - ``make synth MAIN_BUILD=fn_spad SYN_UNITS=``
     - 172,952
     - 640,016
     - +364
   * - Decompressor
     - ``make synth MAIN_BUILD=fn_vqdec SYN_UNITS=``
     - 54,915
     - 23,836
     - +260

The whole design was synthesized again after both changes (``make synth
NPROC=2``, on a machine at a load of up to 30). It has 1,567,250 cells, of
them 312,921 registers, and 915,351 um² with the RAM macros. The scratchpad
alone is about 119,000 cells smaller than in the run before. The worst slack
is -174 ps over 78 failing endpoints (-2,714 ps in total), and the layout
estimate of synthesis meets the clock with 191 ps to spare. The run took 31
minutes, 1,239 s of CPU time and at most 9,652 MB of memory.

.. list-table:: Whole design, ``make synth``, instances kept apart
   :header-rows: 1

   * - Instance
     - Cells
     - Failing endpoints
     - Worst slack (ps)
     - Failing endpoints in the run before
   * - ``u_vec``
     - 333,324
     - 53
     - -174
     - 10
   * - ``u_regs``
     - 41,930
     - 25
     - -20
     - 0
   * - ``u_vqdec``
     - 54,678
     - 0
     - 265
     - 220
   * - ``u_dma``
     - 99,101
     - 0
     - 82
     - 162
   * - ``u_rot``
     - 244,409
     - 0
     - 89
     - 44
   * - ``u_spad``
     - 171,282
     - 0
     - 469
     - 4
   * - ``u_tensor``
     - 519,483
     - 0
     - 90
     - 1
   * - ``u_sched``, ``u_spec``, ``u_fault``
     - 79,062, 22,523, 1,204
     - 0
     - 236, 107, 910
     - 0

The grant and decompressor paths are gone. The 78 failing endpoints form three
new groups:

* Lane settings in the vector unit (36 endpoints, -174 ps worst). Each path
  starts at bit 2 of lane 0's settings register (``g_lane[0].u_lane.cfg_q``,
  the low bit of the tap field) and ends in the carry-save registers of the
  first multiplier (``u_mul_a.carry_save_q``) in 13 of the 16 lanes. Each
  lane registers its own copy of the settings to keep their fan-out off the
  operand muxes, but the copies hold equal values and synthesis merged them.
  Only lane 0's five bits and bit 0 of lane 8 are left in the netlist, so
  lane 0's flops drive every lane. The worst path (into lane 13) is 42 cells
  deep. The select reaches the operand muxes after 735 ps, about 510 ps of
  it in an INVx1 with 37 loads and the buffers behind it, which reach 245
  loads. The operand mux and the carry-save tree take the other 1,960 ps.
  After this run the copies were marked to be kept (``keep`` on ``cfg_q``).
  Synthesized alone (``make synth-fn_vec``), the vector unit then keeps all
  80 settings flops of its 16 lanes and meets the clock with 25.6 ps to spare
  (330,863 cells, 53,749 um²). The whole design was not synthesized again
  after that change.
* The exp polynomial of the vector lanes (17 endpoints in 9 lanes, -26 ps
  worst). They run from the cube register ``uc_q`` to the polynomial sum
  ``p_q`` and from ``p_q`` to its product with the table entry (``tp_q``),
  about 42 cells deep. The worst starts at ``p_q[18]`` in lane 7, whose flop
  drives 26 loads, among them an INVx1 with 32 loads, and those two stages
  take about 475 ps.
* A shadow register word in ``fn_regs`` (25 endpoints, -20 ps). Every
  endpoint is in bits 448 to 479 of context 0's shadow registers, and every
  path starts at the AXI-Lite access address (``access_addr_q[3]``). The path
  is 21 cells deep, and four unbuffered nets of the write enable with fan-outs
  of 32 to 76 take about 975 ps of it. After this run the register port
  decodes the bank and the shadow register of an access from the request as
  it is taken and registers them with it, so the shadow word enables start
  from flops. In the layout estimate of ``make synth-fn_regs`` a shadow word
  path had been the worst, with 127 ps to spare, and now none is among the
  16 paths it lists, the worst of which has 220 ps. The whole design was not
  synthesized again after that change.

In all three groups the logic alone fits the period and the nets of high
fan-out, which layout buffers, make up the rest. Whether layout repair closes
them is not known, because the whole design has not been laid out
("Layout"). The depth of the exp paths was counted by timing the vector
unit's netlist on its own. That gives slacks 40 to 60 ps better than the
whole-design run for the same paths (-135 ps instead of -174 ps for the worst
lane settings path), so only the depth is taken from it.

The vector unit was the largest logic block, 891,561 cells and 136,024 um²
(the row above), against 522,727 cells and 79,503 um² for the tensor engine.
A lane then took about 42,000 cells, with 15 FP32 multipliers (about 1,610
cells each) and 13 adders (about 1,140 cells each), because exp and the
reciprocal were chains of FP32 operations (7 multiplies and 7 adds for exp, 4
of each for the reciprocal). The table functions now work in fixed point
("Table functions" in the vector unit's numerics). Their multipliers are only
as wide as the error budget needs (the widest is 24 x 25, the reduced
argument times the constant ln 2 / 64 in exp), and each result is rounded once. A lane keeps two FP32 multipliers and one adder
beside exp and the reciprocal, which is what SWIGLU needs at one element per
cycle, and the settings of a pass route them. The token unit's single
reciprocal square root is fixed point too, and the quantization scale
pipeline is one module that the rotation unit shares.

Synthesized alone after the change (``make synth MAIN_BUILD=fn_vec
SYN_UNITS=``, NPROC=1), the unit takes 337,140 cells, of them 58,310
registers, and 54,548 um², 62% fewer cells and 60% less area than before. That
is 69% of the tensor engine's area, below it as required but above the aim of
half. The clock is met with 84 ps in the report (0 failing endpoints) and
316 ps by the layout estimate. The worst path runs from the cube operand of
exp (fan-out 21) through the cube and the sum of the polynomial, and the
latest path of the layout estimate through the reciprocal's last product
into Y. The FP32 multipliers are now the largest single part, about a fifth
of the gates in 34 copies (two per lane, the token unit's and the
quantization scale's). The tests of the change are ``tb_fn_vec``,
``tb_fn_vec_random_init``, ``tb_fn_rot``, ``tb_fn_npu_rotate_full``,
``tb_fn_npu_decode`` and ``tb_fn_npu_decode_seq_random``, which passed.

Layout
------

Each unit is placed and routed on its own by the stock OpenROAD-flow-scripts
flow for ASAP7, with the router in place of OpenROAD and the netlist of
``make synth-UNIT`` as the flow's input (``make pnr-UNIT``, or ``make pnr``
for the list in ``PNR_DESIGNS``). Every unit has a ``config.mk`` and a
``constraint.sdc`` under ``syn/UNIT``, and the settings they share are in
``syn/layout.mk``. The flow runs in ``build/pnr/UNIT``.

The SDC has one clock, ``clk_i``, at 2,604 ps (384 MHz) with 50 ps of setup
and 20 ps of hold uncertainty. Every data input has a maximum delay of 30% of
the period and a minimum of 5%, and every output a maximum of 30% and a
minimum of 2%. Inputs are driven by a ``BUFx2`` cell and outputs carry 2 fF.
Synthesis leaves the reset net without buffers, so the SDC cuts the paths from
``rst_ni`` and only the data pins are timed up to placement. A hook of the flow
(``syn/layout/reset_timing.tcl``) takes the cut back from clock tree synthesis
on, and from then the recovery and removal checks of the reset pins count.

Timing is analysed at two corners, WC (slow cells, 0.63 V, 100 °C), which
drives the repair, and BC (fast cells, 0.77 V, 25 °C), which matters for hold.
The RAM macros are the PDK's ``fakeram7_256x256`` (program banks of
``fn_sched``) and ``fakeregfile_128x64`` (lane RAMs of ``fn_vqdec``, staging
RAMs of ``fn_dma``, the block buffer of ``fn_rot``, the delay and writer
buffers of ``fn_vec`` and the drain RAMs of ``fn_tensor``). They are placed by
the flow with a halo of 2 um and have no layout in the GDS. ``fn_regs`` and
``fn_dma`` need 5,739 and 9,527 port pins, which set the die size, so their
utilization is 30% and 25%, against 40% to 50% elsewhere.

The abstract of ``fakeregfile_128x64`` blocks M4 only from 100 nm inside its
pin edge, while its 96 nm wide power stripes start 48 nm from that edge. The
router used the open strip for pin access metal, which came within 24 nm of
the stripes where wide M4 needs 72 nm. The first run of ``fn_vqdec`` still
had 4,152 violations after five passes of detailed routing, 3,552 of them M4
spacing at the RAM pin edges, and was stopped after 18 minutes. The earlier
``fn_rot`` run showed the same pattern. The flow now routes against a copy of
the abstract that blocks M4 over the whole macro, as the ``fakeram7``
abstracts do (``syn/layout/full_obstruction.py``, written into the run folder
by ``syn/layout.mk``). With it ``fn_vqdec`` routed with no violation.

``scripts/layout_report.py`` reads the reports of each run and prints the
worst slack, total negative slack and failing endpoints of setup and hold at
both corners, the cells, area and utilization, the router's DRC count and the
power at each corner. It fails on a missing report or a line it cannot read,
and with ``--signoff`` (as ``make pnr`` calls it) also on a negative slack or a
DRC fault.

The table gives the units that reached GDS, at both corners. Power is at the
flow's default switching activity, not that of a test, and the cell count
includes tap cells, buffers and the clock tree. Total negative slack is zero
wherever the worst slack is positive, so it is left out.

.. list-table:: ``make pnr-UNIT``, routed, 2.6 ns
   :header-rows: 1

   * - Unit
     - Corner
     - Setup worst slack (ps)
     - Hold worst slack (ps)
     - Failing endpoints
     - Power (mW)
   * - ``fn_sched``
     - WC
     - 190.0
     - 13.7
     - 0
     - 24.40
   * - ``fn_sched``
     - BC
     - 726.6
     - 7.2
     - 0
     - 33.80
   * - ``fn_spec``
     - WC
     - 537.0
     - 37.7
     - 0
     - 3.66
   * - ``fn_spec``
     - BC
     - 1,245.0
     - 8.8
     - 0
     - 5.94
   * - ``fn_regs``
     - WC
     - 391.1
     - 61.0
     - 0
     - 7.31
   * - ``fn_regs``
     - BC
     - 804.6
     - 17.3
     - 0
     - 11.80
   * - ``fn_fault``
     - WC
     - 700.4
     - 60.0
     - 0
     - 0.23
   * - ``fn_fault``
     - BC
     - 848.1
     - 17.2
     - 0
     - 0.38
   * - ``fn_vqdec``
     - WC
     - 788.1
     - 57.9
     - 0
     - 134.00
   * - ``fn_vqdec``
     - BC
     - 1,323.7
     - 3.1
     - 0
     - 140.00
   * - ``fn_dma``
     - WC
     - 257.3
     - 38.7
     - 0
     - 59.60
   * - ``fn_dma``
     - BC
     - 691.5
     - 8.6
     - 0
     - 74.80
   * - ``fn_vec``
     - WC
     - 417.0
     - 21.0
     - 0
     - 98.80
   * - ``fn_vec``
     - BC
     - 764.6
     - 13.9
     - 0
     - 126.00
   * - ``fn_rot``
     - WC
     - 394.3
     - 42.7
     - 0
     - 194.00
   * - ``fn_rot``
     - BC
     - 720.9
     - 15.3
     - 0
     - 223.00

.. list-table:: ``make pnr-UNIT``, size and routing
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um²)
     - Utilization
     - DRC faults
     - Run time
     - Load
   * - ``fn_sched``
     - 133,720
     - 8
     - 38,607
     - 44.9%
     - 0
     - 32 min
     - 25 to 35
   * - ``fn_spec``
     - 26,739
     - 0
     - 3,554
     - 49.6%
     - 0
     - 9 min
     - 25 to 35
   * - ``fn_regs``
     - 57,261
     - 0
     - 8,256
     - 34.5%
     - 0
     - 4 min
     - 11 to 17
   * - ``fn_fault``
     - 1,817
     - 0
     - 220
     - 56.1%
     - 0
     - 29 min
     - 90 to 120
   * - ``fn_vqdec``
     - 84,999
     - 56
     - 26,210
     - 43.5%
     - 0
     - 21 min
     - 14 to 21
   * - ``fn_dma``
     - 141,607
     - 16
     - 22,607
     - 29.6%
     - 0
     - 28 min
     - 16 to 21
   * - ``fn_vec``
     - 412,204
     - 25
     - 60,084
     - 55.3%
     - 0
     - 33 min
     - 9 to 63
   * - ``fn_rot``
     - 346,793
     - 67
     - 62,838
     - 45.7%
     - 0
     - 34 min
     - 1 to 58

Every unit in the table meets the clock at both corners with no failing
endpoint, reset recovery and removal included. All but ``fn_vqdec`` did so on
the first run of their settings. Routed against the corrected abstract,
``fn_vqdec`` first missed hold at BC on three write data pins of two codebook
RAMs (``u_books.u_fifo``, ``wdata_in[23]`` and ``wdata_in[62]`` of column 1
and ``wdata_in[62]`` of column 7), by 5.3 ps at worst and 8.8 ps in all, in
24 minutes at a load of 17 to 34. Those pins had met after global routing,
where hold was repaired with no margin, and the detailed routes took the last
few picoseconds. The units with RAMs that had not yet been laid out
(``fn_vqdec``, ``fn_vec``, ``fn_rot`` and ``fn_spad``) now repair hold with
20 ps in hand (``HOLD_SLACK_MARGIN``), and the second run of ``fn_vqdec``,
whose figures are in the tables, met. Its tightest hold path is again a RAM
write data pin (``u_stream.u_fifo``, 3.1 ps at BC), so detailed routing still
took most of the margin, and its tightest setup path ends on the index
address registers (``u_gen.index_addr_q``, 788.1 ps at WC).

``fn_vec`` met on its first run, with the hold margin. Its tightest setup path
ends in a lane's reciprocal stage (``g_lane[8].u_lane.u_rcp.y_q``, 417.0 ps at
WC) and its tightest hold path on a write data pin of the feed's delay RAM
(``u_feed.u_delay_ram``, 13.9 ps at BC).

``fn_rot`` met on its first run against the corrected abstract, with the hold
margin. Detailed routing left 3,222 violations after its first pass (11,917
in the earlier run against the PDK's abstract, which was stopped for lack of
time) and none at the end. Its tightest setup path ends in the scale
reciprocal (``u_scale.u_rcp.y_q``, 394.3 ps at WC) and its tightest hold path
in a lane's float delay line (``u_post.g_lane[3].u_float_delay``, 15.3 ps at
BC). A try earlier in the same round stopped in floorplan when the shared
disk ran full.
``fn_dma`` was the first unit routed against the corrected register-file
abstract from its start. Its tightest paths are the read programmer's address
registers at WC (``u_rd.u_prog.addr_q``, 257.3 ps) and the K realigner's
combine registers for hold at BC (``u_rd.u_align.combine_q``, 8.6 ps). The run time is that of the flow alone, synthesis not
counted, and the load is the machine's one-minute load average while the flow
ran. All runs shared an 8-core machine with other jobs and used three
threads, so the times mostly measure the load. The
tightest paths in ``fn_sched`` are the fetch base registers at WC
(``u_fetch.base_q``, 20.4 ps) and the write data pins of the program bank
macros for hold (3.8 ps). After clock tree synthesis the scheduler's
``cmp_cmd_o`` outputs still missed by 18 ps, and the later repair closed them.

``fn_regs`` was laid out again after the shadow decode moved to the cycle
in which the port takes an access. Its worst setup path at WC ends on a
performance counter (``u_perf.low_q``, 391.1 ps) and its worst hold path at
BC on the counter snapshot (``u_perf.snapshot_q``, 17.3 ps). ``fn_fault`` has not changed since its
layout.

The tensor engine was laid out a second time once the machine had 17 GB
free (``make pnr-fn_tensor NPROC=2 PNR_CORES=4``). Synthesis of the unit
alone, which the target runs first, gave 522,520 cells, 79,465 um² and
237 ps of slack with no failing endpoint. The flow passed floorplan,
placement, clock tree synthesis and global routing, and the timing before
detailed routing is in the table below. Detailed routing then stopped with
847 DRC faults, 181 of them shorts, once their count no longer fell over its
rounds. Every fault lies at the pin edge of one of the four drain RAMs,
which the flow placed side by side near the top of the die: 342 at column
0, 175 at column 1 and 330 at column 2, all three in R0 orientation. Column
3, placed mirrored, has none. Parasitic extraction refuses a layout with
shorts, so the final report and the GDS were not written, and
``scripts/layout_report.py`` fails for want of the sign-off reports. The
flow took 66 minutes and synthesis 6 more, at a load of 13 to 34. The peak
memory was 7.5 GB, in detailed routing, and the machine never had less than
9.8 GB free during the run.

.. list-table:: ``make pnr-fn_tensor`` before detailed routing, WC
   :header-rows: 1

   * - Stage
     - Setup worst slack (ps)
     - Hold worst slack (ps)
     - Cells
     - Area (um²)
     - Utilization
   * - Clock tree synthesis
     - 36.9
     - 6.1
     - 638,947
     - 88,394
     - 55.6%
   * - Global routing
     - 121.8
     - 0.003
     - 642,262
     - 88,709
     - 55.8%

The cell counts include tap cells, buffers and the clock tree, and the
area includes the four macros (1,124 um²). The hold repair after global
routing added 3,224 buffers. WC has no failing endpoint at either stage.
BC figures come only from the final report, which did not run.

To see whether the 2 um halo of ``syn/layout.mk`` was the cause, the same
netlist was run once more with the platform's halo of 10 um on every side,
from a copy of the settings outside the repository. The RAMs were placed
elsewhere, and detailed routing again stopped with 637 faults. All but one
lie at the pin edges of two RAMs (319 at column 0 in R0 and 317 at column 3
mirrored), while the other two RAMs, one in each orientation, were clean.
So neither the halo nor the orientation decides it, and the cause has not
been found. After global routing this run met setup at WC with 68.9 ps and
hold with 0.02 ps. It stopped after the fill cells, 37 minutes into the
flow, when the shared disk ran full, and its settings were not kept.

The other units did not reach GDS:

.. list-table:: Units not laid out
   :header-rows: 1

   * - Unit
     - Stage reached
   * - ``fn_spad``
     - not laid out for lack of time, because the layouts run one at a time
       and it comes last. Its first synthesis for the layout stopped when the
       shared disk ran full, and the second started after ``fn_rot`` ended,
       too late for these figures
   * - ``fn_tensor`` (522,520 cells)
     - routed with 847 DRC faults at the drain RAM pins, so no final report
       and no GDS (see above). The first run was stopped by the kernel for
       lack of memory in floorplan after 12 minutes (peak 2.4 GB), when the
       machine had only 7 to 9 GB free
   * - ``fn_npu``
     - not run. Its netlist from ``make synth`` has 1,567,250 cells, three
       times the tensor engine's, whose layout alone took 66 minutes of flow
       and 7.5 GB without closing its routing. The whole block would hold
       every unit and all of the scratchpad's macros in one run on a machine
       that six jobs share, so it was not started, and no variant with a
       smaller scratchpad was made

Unit pages
----------

.. toctree::
   :maxdepth: 1

   uarch/sched
   uarch/squash_model
   uarch/dma
   uarch/spad
   uarch/tensor
   uarch/vqdec
   uarch/vec
   uarch/rot
   uarch/spec
   uarch/fault
