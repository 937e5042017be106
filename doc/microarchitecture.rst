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
2.6 ns clock of the SDC, with the port budget of "Layout" below. RAM macros
are timed from their Liberty models, and area includes them. Synthesis builds
for 90% of the period by its own estimate of the layout, and the reports time
the netlist against the full period (the reason is given in Team tools,
Notes). The slacks are those of the netlist as synthesis writes it, with ideal
clocks, wire loads by fan-out and no sizing or buffering, so they bound what
placement and routing have to repair.

.. list-table:: Units synthesized alone at the slow corner, 2.6 ns, on commit 8a6cd4a
   :header-rows: 1

   * - Make target
     - Cells
     - Area (um²)
     - Worst slack (ps)
     - Failing endpoints
     - Layout estimate, spare (ps)
   * - ``make synth-fn_regs``
     - 42,454
     - 7,295
     - 206.8
     - 0
     - 302
   * - ``make synth-fn_sched``
     - 80,473
     - 34,325
     - 206.5
     - 0
     - 282
   * - ``make synth-fn_spec``
     - 189,077
     - 26,444
     - 145.8
     - 0
     - 273
   * - ``make synth-fn_dma``
     - 97,764
     - 19,073
     - 113.7
     - 0
     - 261
   * - ``make synth MAIN_BUILD=fn_spad SYN_UNITS=``
     - 185,437
     - 640,911
     - 274.0
     - 0
     - 295
   * - ``make synth-fn_vqdec``
     - 54,123
     - 23,854
     - 272.7
     - 0
     - 358
   * - ``make synth-fn_tensor``
     - 518,653
     - 79,063
     - 81.4
     - 0
     - 231
   * - ``make synth-fn_vec``
     - 344,685
     - 56,005
     - 20.7
     - 0
     - 269
   * - ``make synth-fn_rot``
     - 238,713
     - 54,372
     - 1.5
     - 0
     - 269
   * - ``make synth-fn_fault``
     - 1,161
     - 173
     - 345.9
     - 0
     - 304

The scratchpad's area includes its 224 RAM macros. The layout estimate is
synthesis's own estimate of the netlist after layout, with wires, a clock
tree and buffers at the ports, timed against the full period.

A few structures exist only to meet the clock:

* The FP32 multiplier forms the 24 partial product rows in its first stage and
  reduces them with a tree of 3:2 adders to a sum and a carry word, adding only
  the low halves. The second stage adds the high halves with the carry from
  below, and the third rounds both normalizations side by side and selects with
  the top product bit. Four 12 x 12 products, each with its own carry chain,
  did not fit a stage.
* In ``fn_sched`` an operand or window fault stops fetch from D3, never from
  D2, and the window counts of VECTOR rows are formed in D2 and registered with
  the instruction, so no path runs from the size resolution to the program
  counter.
* In ``fn_dma`` the realigner's row table is updated from a register, and the
  burst generators add the beats to the page offset only, with the page number
  incremented beside it.
* Every scratchpad lane enters a registered request stage of two entries, and
  the banks arbitrate among the stage heads, so no path runs from a client
  through the bank arbitration to the macro pins ("Lane protocol" in
  :doc:`uarch/spad`).
* The issue and lookup decisions of the decompressor are registers that drive
  a few loads each ("Timing and area" in :doc:`uarch/vqdec`).
* Each vector lane registers its own copy of the pass settings, marked to be
  kept (``keep`` on ``cfg_q``), because synthesis otherwise merges the sixteen
  equal copies into one flop that drives every lane.

The whole design is synthesized with every unit in it and each unit kept apart
(``make synth``, slow corner, 2.6 ns, built for 90% of the period). On commit
8a6cd4a it has 1,761,929 cells, of them 346,638 registers, and 942,203 um²
with the RAM macros, and it peaks at 11.0 GB. It meets the clock with 16.0 ps
to spare and no failing endpoint, the latest endpoints being the order
register of the FP32 adder in vector lane 6, and the layout estimate of
synthesis meets it with 278 ps to spare. The slack before repair moves by a
few tens of picoseconds from run to run, because synthesis trades spare time
for area, so 16.0 ps is a thin margin.

.. list-table:: Whole design, ``make synth``, instances kept apart, commit 8a6cd4a
   :header-rows: 1

   * - Instance
     - Cells
     - Failing endpoints
   * - ``u_vec``
     - 350,840
     - 0
   * - ``u_tensor``
     - 517,027
     - 0
   * - ``u_rot``
     - 240,347
     - 0
   * - ``u_spec``
     - 188,694
     - 0
   * - ``u_spad``
     - 185,000
     - 0
   * - ``u_dma``, ``u_vqdec``, ``u_regs``
     - 99,776, 54,814, 43,012
     - 0
   * - ``u_sched``, ``u_fault``
     - 80,997, 1,168
     - 0

Paths that failed in synthesis of earlier trees were mended in the RTL. The
planner forms its gaps from a four-bit difference and compares of four-bit
parts instead of a 33-bit borrow chain. The FWHT registers each stage's phase
and active flags a cycle ahead from the next count and order. The order-m
sums keep two halves with a registered carry. In the vector lanes the late
SWIGLU operands are loaded into operand registers that need no select, each
byte of the remaining operand muxes has its own select flop, exp's U C1 and
rsqrt's Y are carry-save or split over a stage, exp's stage 9 forms
Tj 2^20 + (Tj >> 9) P as a sum and a carry word that stage 10 adds, and the
reciprocal's last product takes R0 as radix-4 digits recoded a stage earlier.

The vector unit's table functions work in fixed point ("Table functions" in
the vector unit's numerics). Their multipliers are only as wide as the error
budget needs (the widest is 24 x 25, the reduced argument times ln 2 / 64 in
exp), and each result is rounded once. A lane keeps two FP32 multipliers and
one adder beside exp and the reciprocal, which is what SWIGLU needs at one
element per cycle, and the settings of a pass route them. The FP32 multipliers
are now the largest single part of the unit. Its area of 56,005 um² is below
the tensor engine's 79,063 um², as required, but above the aim of half.

Layout
------

``fn_npu`` holds no logic of its own beyond a few gates that join unit ports
(the context idle flags, the engine busy OR and the write response decode),
and no registers. The release's layout is therefore every unit laid out
alone, from the settings that all units share (``syn/layout.mk``) and each
unit's own ``syn/UNIT/config.mk``, and ``make synth`` times the paths between
units at full size. No whole-block layout is made.

Each unit is placed and routed by the stock OpenROAD-flow-scripts flow for
ASAP7, with the router in place of OpenROAD and the netlist of ``make
synth-UNIT`` as its input. The flow runs in ``build/pnr/UNIT``, and ``make
pnr-UNIT`` lays out one unit and fails unless it passes sign-off.

``make pnr`` takes every unit in ``PNR_DESIGNS``, with the scratchpad as its
reduced top ``fn_spad_reduced``. It removes their old run folders, synthesizes
the units one after another and then lays out ``PNR_JOBS`` of them at a time
with ``PNR_CORES`` threads each, the largest units first so that none of them
starts last. A unit whose synthesis misses timing is still laid out, and a
unit whose synthesis or layout fails does not stop the others. At the end
``make pnr`` prints the sign-off table of every unit, with a FAILED line for a
unit whose run is missing or incomplete, and fails if any unit failed or
missed sign-off. ``PNR_JOBS`` is 3 and ``PNR_CORES`` 2 unless the command
line sets them.

Every unit's ``constraint.sdc`` and the whole design's ``syn/fn_npu.sdc`` give
one clock, ``clk_i``, at 2,604 ps (384 MHz) with 50 ps of setup and 20 ps of
hold uncertainty, and the same port budget:

.. list-table:: Port delays of every unit, 2,604 ps clock
   :header-rows: 1

   * - Port
     - Maximum (setup)
     - Minimum (hold)
   * - Input delay
     - 0.30 T, 781.2 ps
     - 0.05 T + L\ :sub:`in`, 160.2 ps (L\ :sub:`in` = 30 ps), 380.2 ps in
       the scratchpad (L\ :sub:`in` = 250 ps)
   * - Output delay
     - 0.30 T, 781.2 ps
     - -(0.05 T + L\ :sub:`out`), with L\ :sub:`out` per unit from the table
       below

A unit may spend the period less the delay on its side of a port, 1,822.8 ps
after its last flop or before its first one. On a path between two units the
driving unit's output delay stands for the receiving unit's logic and the
receiving unit's input delay for the driving unit's logic, so the two budgets
add to 0.60 of the period and leave 0.40 (1,041.6 ps) for the wires between
units and for either side running past its share. The budgets do not bound a
path whose two halves both use their full 1,822.8 ps, which is why ``make
synth`` times the whole design with every path between units as it is.
Inputs are driven by a ``BUFx2`` cell and outputs carry 2 fF.

For hold, the clock at a unit's own flops is propagated from its clock tree,
but the port delays are given against the clock at the unit's ``clk_i`` pin.
We take the block's clock tree to bring the clock to the earliest flop of
every unit at the same time. For a unit u, let E\ :sub:`u` be the earliest
clock arrival at a sink at BC, so the clock reaches the unit's pin
E\ :sub:`u` before its earliest flop. A receiving unit credits its inputs with
a minimum delay of 0.05 T + L\ :sub:`in`, which is valid when
L\ :sub:`in` ≤ E\ :sub:`u`. A driving unit holds its outputs against a minimum
output delay of -(0.05 T + L\ :sub:`out`), with L\ :sub:`out` ≥ E\ :sub:`u`:
its hold check asks every output to change no earlier than
0.05 T + L\ :sub:`out` after the edge at its pin, plus the hold uncertainty.
The port has no clock pin, so the timer puts no insertion on the capture side
of that check, and ``signoff_BC_output_hold.rpt`` of a run shows it with a
capture clock network delay of 0. On a path from a driving unit d to a
receiving unit r, a change then reaches r, counted from the edge at r's pin, no
earlier than E\ :sub:`r` - E\ :sub:`d` + 0.05 T + L\ :sub:`out,d`, which is at
least 0.05 T + E\ :sub:`r` because L\ :sub:`out,d` ≥ E\ :sub:`d`, and so at
least the 0.05 T + L\ :sub:`in,r` that r credits. The two budgets therefore
meet with no further assumption. At WC every delay is longer, so the BC case
covers it. Setup leaves both insertions out and is timed as before.

Every unit takes L\ :sub:`in` = 30 ps, just below the earliest arrival at BC
in ``fn_fault``, the smallest unit and so the shallowest tree. The scratchpad
takes L\ :sub:`in` = 250 ps: its first reduced layout had the clock at its
request stage flops 470 ps after the pin at WC, and ASAP7 buffers take about
0.55 times as long at BC, which gives about 260 ps there. Without that credit
a unit with a deep tree has to delay every input bit by its whole insertion.
Each unit's L\ :sub:`out` is its earliest arrival at BC plus about 30 ps of
margin, rounded up to 5 ps, so that a new tree may start a little later
without leaving the range. The SDC names the two values ``input_insertion``
and ``output_insertion``.

.. list-table:: Insertion budget per unit (ps)
   :header-rows: 1

   * - Unit
     - L\ :sub:`in`
     - L\ :sub:`out`
   * - ``fn_fault``
     - 30
     - 65
   * - ``fn_sched``
     - 30
     - 135
   * - ``fn_regs``
     - 30
     - 155
   * - ``fn_spec``
     - 30
     - 185
   * - ``fn_vqdec``
     - 30
     - 190
   * - ``fn_dma``
     - 30
     - 210
   * - ``fn_rot``
     - 30
     - 230
   * - ``fn_vec``
     - 30
     - 265
   * - ``fn_tensor``
     - 30
     - 300
   * - ``fn_spad``, ``fn_spad_reduced``
     - 250
     - 320

``scripts/layout_report.py`` reads both values from the copy of the SDC that
the run keeps (``1_2_yosys.sdc`` in its results) and prints them beside the
earliest and latest arrival at a sink for each corner. With ``--signoff`` it
fails a layout unless L\ :sub:`in` ≤ E\ :sub:`u` ≤ L\ :sub:`out` at BC, and it
fails one whose SDC does not set them. ``syn/fn_npu.sdc`` takes the same
budget with ideal clocks, so both insertions are 0 there (a minimum input
delay of 0.05 T and a minimum output delay of -0.05 T), and synthesis times
setup only.

Synthesis leaves the reset net without buffers, so the SDC cuts the paths from
``rst_ni`` and only the data pins are timed up to placement. A hook of the
flow (``syn/layout/reset_timing.tcl``) takes the cut back from clock tree
synthesis on, and from then the recovery and removal checks of the reset pins
count.

Timing is analysed at two corners, WC (slow cells, 0.63 V, 100 °C), which
drives the repair, and BC (fast cells, 0.77 V, 25 °C), which matters for hold.
The RAM macros are the PDK's ``fakeram7_256x256`` (program banks of
``fn_sched``) and ``fakeregfile_128x64`` (every other RAM), placed with a
halo of 2 um and without layout in the GDS. The abstract of
``fakeregfile_128x64`` leaves M4 open inside its pin edge, beside the ends of
its power stripes, and the router put pin access metal there, too close to the
stripes. The flow therefore routes against a copy that blocks M4 over the
whole macro, as the ``fakeram7`` abstracts do (``syn/layout/full_obstruction.py``,
called from ``syn/layout.mk``). ``fn_regs`` and ``fn_dma`` need 5,877 and
9,820 port pins, which set their die size, so their utilization is lower than
elsewhere.

Hold repair delays every input by the unit's latest clock arrival less
L\ :sub:`in` and every output to 0.05 T + L\ :sub:`out`, so a unit takes tens
of thousands of hold buffers. The global route estimate, by which the flow
repairs hold, gives the launching flops about a quarter more clock insertion
than the routed tree has (227 ps against 182 ps at one flop of ``fn_dma`` at
BC). A path between two flops loses little hold slack to that, because both of
its clocks move together, but an output check has no clock of its own on the
capture side, and outputs lost 31 to 97 ps after detailed routing, more where
they carry more hold buffers. The units laid out against the insertion budget
therefore repair hold with more in hand (``HOLD_SLACK_MARGIN``: 60 ps in
``fn_regs``, ``fn_sched``, ``fn_dma``, ``fn_spec``, ``fn_vqdec``, ``fn_rot``
and ``fn_vec``, 90 ps in ``fn_tensor``), and ``fn_fault`` needs only the
flow's own repair. The flow's own repair stops at 20% new buffers, so a hook after
global routing (``syn/layout/hold_repair.tcl``) repairs hold once more to the
same margin with the cap that the unit sets in ``HOLD_BUFFER_PERCENT``. The
flow repairs slew and load only before its hold repair, and hold repair does
not keep to the library's slew limit. In ``fn_vqdec`` it put ``BUFx2`` cells
ahead of nets with eight loads, and 8 of them drove slews of up to 482.7 ps
against the limit of 320 ps at WC. The same hook therefore repairs slew and
load once more in every unit, with ``SLEW_MARGIN`` and ``CAP_MARGIN`` where a
unit sets them, and then places and routes the new and resized cells. In
``fn_vqdec`` it resized 29 cells and added 24 buffers, and hold at BC went
from 18.3 to 16.1 ps. The same estimate error pads input paths
beyond need, so a larger margin takes setup from them. In ``fn_sched`` the
hold buffers left a path from the D2 register of the decoder through an adder
chain to a base register in fetch 9.6 ps short at WC, so its repair also
keeps 20 ps of setup in hand (``SETUP_SLACK_MARGIN``). In ``fn_dma`` the worst
setup path at WC ends at a token-history response output, whose hold buffers
take from its output budget. Hold repair after detailed routing has not been
tried. The scratchpad repairs hold with 20 ps in hand, because detailed
routing takes a few picoseconds from the RAM write data pins.

``scripts/layout_report.py`` reads the reports of each run and prints the
worst slack, total negative slack and failing endpoints of setup and hold at
both corners, the pins past the library's slew and capacitance limits at each
corner, the clock insertion and the insertion budget, the cells, area and
utilization, the router's DRC count, the unrouted nets, the power at each
corner, and the wall time and peak memory of the flow call. It fails on a
missing report or a line it cannot read, and with ``--signoff`` (as ``make
pnr`` and ``make pnr-UNIT`` call it) also on a negative slack, a slew or
capacitance violation, a DRC fault, an unrouted net or the insertion check
above.

The sign-off hook of the flow (``syn/layout/signoff_report.tcl``) writes the
limit checks of each corner twice, the worst pin of each limit and every
violating pin, and the report script fails a run unless both reports list
both limits and agree. The flow's metrics give no count of open nets, and its
own check after detailed routing only stops the run, so the hook counts every
signal net with two or more pins and no wire, names each one, and adds the
flow's own verdict on the routed design (``signoff_routing.rpt``). Power is at the flow's default switching activity, not that of a
test, and the cell count includes tap cells, buffers and the clock tree.

.. list-table:: ``make pnr-UNIT``, routed, 2.6 ns, insertion budget
   :header-rows: 1

   * - Unit
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Earliest clock at BC (ps)
     - Cells (hold buffers)
     - Area (um²)
     - Power WC, BC (mW)
     - Run time (min)
     - Sign-off
   * - ``fn_regs``
     - 386.9, 700.8
     - 119.8, 13.9
     - 125.8
     - 117,702
     - 14,179
     - 7.80, 12.40
     - not recorded
     - met, before the checks of slew, load and unrouted nets
   * - ``fn_fault``
     - 241.5, 622.8
     - 65.5, 11.8
     - 37.9
     - 2,389
     - 272
     - 0.31, 0.51
     - 0.75
     - passes
   * - ``fn_sched``
     - 42.6, 557.1
     - 93.8, 5.4
     - 102.0
     - 183,028
     - 43,021
     - 26.1, 36.2
     - 4 with synthesis
     - met, before the checks of slew, load and unrouted nets
   * - ``fn_dma``
     - 50.1, 595.2
     - 117.8, 18.6
     - 145.4
     - 217,083
     - 29,162
     - 65.2, 83.7
     - not recorded
     - met, before the checks of slew, load and unrouted nets
   * - ``fn_spec``
     - 143.2, 1,005.6
     - 113.2, 22.6
     - 154.1
     - 294,871 (91,906)
     - 35,278
     - not recorded
     - 9.6 with synthesis
     - met, before the checks of slew, load and unrouted nets
   * - ``fn_vqdec``
     - 568.9, 1,194.7
     - 111.5, 16.1
     - 158.0
     - 132,015
     - 30,410
     - not recorded
     - 8.6
     - passes
   * - ``fn_rot``
     - 171.1, 628.8
     - 112.0, -1.5
     - 197.8
     - 477,313
     - 74,098
     - not recorded
     - 26
     - fails: hold at BC on ``busy_o[0]``; RTL before the reciprocal's
       radix-4 change
   * - ``fn_vec``
     - 100.2, 603.9
     - 100.9, 12.6
     - 162.2
     - 527,242 (146,739)
     - 70,716
     - not recorded
     - 18 with synthesis
     - fails: 6 pins past the slew limit at WC
   * - ``fn_tensor``
     - 89.0, 888.8
     - 58.8, 12.4
     - 265.5
     - 963,175 (380,659)
     - 115,874
     - 109, 171
     - 14 and 27
     - met, before the checks of slew, load and unrouted nets
   * - ``fn_spad_reduced``
     - -659.7, 485.5
     - 66.6, 19.7
     - 538.6
     - 472,050
     - 268,411
     - not recorded
     - 89
     - fails: setup at WC over 841 endpoints, 824 and 773 pins past the slew
       limit, earliest clock past L\ :sub:`out`

Every row but ``fn_rot`` is a layout of the unit's RTL in this tree, with no
DRC fault. The ``fn_rot`` row is a layout of its RTL before the reciprocal's
radix-4 digits, which the rotation unit shares with the vector unit, and no
layout of its current RTL was made. "Passes" means the whole check of
``layout_report.py --signoff``: no negative slack at either corner, reset
recovery and removal included, no slew, capacitance or DRC fault, no unrouted
net, and the earliest clock arrival at BC inside L\ :sub:`in` to
L\ :sub:`out`. "Met" means a run made before that check read slew, load and
unrouted nets and before the flow repaired slew and load after its last hold
repair: it has no negative slack and no DRC fault, and its earliest clock
arrival lies inside the budget, but the rest was not checked. ``fn_tensor``
is placed at 45% core utilization and a placement density of 0.55, which
leaves room for its hold buffers. ``fn_rot`` is placed at 35% core
utilization. At 40% a run of the same logic stopped in global routing with
16,267 tracks over 115%. Hold buffers are the cells that hold repair added,
counted in the routed netlist where the run's records give them. Run times
are those of the target on the shared machine, with synthesis where the table
says so. Power is not recorded for the runs whose reports are no longer
kept.

The routed netlists of ``fn_fault`` (4 s), ``fn_vqdec`` (about 3 minutes) and
``fn_spec`` (9.9 minutes) are proved equal to the RTL on the layouts of the
table, and those of ``fn_regs`` (86 s), ``fn_sched`` (35 s) and ``fn_dma``
(57 s) on earlier layouts of the same RTL (``make eq-routed-UNIT``). The
routed ``fn_rot`` was proved (4 minutes 50 s, ``EQ_BUDGET=600``) on a second
layout of its RTL before the reciprocal change, with hold repaired to 80 ps
in hand, which missed setup at WC by 205.5 ps. Those of ``fn_vec`` and
``fn_tensor`` were not run on the layouts of the table, and
``fn_spad_reduced`` has no routed netlist that passes.

The scratchpad is laid out through a layout-only top with one macro per bank
(``make pnr-fn_spad_reduced``, 80 macros), which keeps every bank, lane,
request stage and arbiter. The full-size run, with 224 macros on a die of
1,141 um, was stopped in global placement for lack of time and memory. The
reduced top's three runs on this tree and the earlier one are described in
"Layout" of :doc:`uarch/spad`.

The four drain RAMs of ``fn_tensor`` are placed by a script
(``syn/fn_tensor/macros.tcl``, run as ``MACRO_PLACEMENT_TCL``) instead of the
macro placer. All four are mirrored with their pins facing the logic, in one
column near the core's left edge, each where its M4 pins fall on M4 tracks,
and ``MACRO_ROWS_HALO_X`` keeps a cell-free channel on the pin side. Placed by
the macro placer, three of them had landed in R0 and detailed routing left
hundreds of shorts at their pin edges.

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
