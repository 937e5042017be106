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
     - Squash done, launch, program-bank read, decode and issue take about 20
       cycles against 100.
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

``make synth`` synthesizes the whole design at the ASAP7 slow corner against
the 2.6 ns clock, with the RAM macros timed from their Liberty models and each
unit kept as a module of its own. The table gives one such run. Area includes
the macros: the 224 scratchpad macros take 616,422 um², the eight program bank
macros 22,015 um² and the 45 register file macros 12,383 um².

.. list-table:: Synthesis at the slow corner, 2.6 ns (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Worst slack (ps)
     - Failing endpoints
   * - ``fn_regs``
     - 41,936
     - 7,249
     - -608
     - 5,566
   * - ``fn_sched``
     - 77,232
     - 33,730
     - -112
     - 63
   * - ``fn_dma``
     - 96,160
     - 18,699
     - -537
     - 2,116
   * - ``fn_spad``
     - 275,790
     - 656,108
     - -73
     - 47
   * - ``fn_tensor``
     - 509,132
     - 78,139
     - -358
     - 162
   * - ``fn_vec``
     - 821,584
     - 127,178
     - -410
     - 3,997
   * - ``fn_spec``
     - 18,964
     - 2,768
     - -235
     - 492
   * - ``fn_fault``
     - 1,122
     - 170
     - 414
     - 0
   * - ``fn_npu`` (whole design)
     - 1,842,224
     - 924,082
     - -608
     - 12,443 (total negative slack -2,042,740 ps)

The slacks are those of the netlist as synthesis writes it, with ideal clocks,
wire loads by fan-out and no sizing or buffering by the layout flow. By its
own estimate of the layout, which assumes that repair, synthesis meets the
clock with 9 ps to spare, and it spends any further margin on area. The figures
above are therefore a bound on what placement and routing have to repair, not a
verdict, and they move by up to 150 ps between runs after unrelated changes
elsewhere in the text.

The failing paths fall into these groups:

* In this run the first stage of the FP32 multiplier formed two 24 x 12
  partial products, which synthesis built as arrays with a ripple-carry end,
  about 2.6 to 2.9 ns from register to register. This was the worst path of
  the vector unit and of the tensor drain. The stage now forms four 12 x 12
  products and reduces them to a sum and a carry word, and the second stage
  adds the two, so the latency stays at three cycles.
* The register port decoded an AXI4-Lite request in the cycle it arrived,
  after the 0.3-period input delay, and the decoded write enables fanned out
  to thousands of shadow register bits. The accepted request is now
  registered before decode, at one cycle more on every register access, and
  ``fn_regs`` synthesized alone with the same constraints has 198 ps of slack
  (``make synth MAIN_BUILD=fn_regs``). The table above predates this change.
* In this run the step planning of ``fn_spec`` formed the gap from the prompt
  length and Lt with an add followed by a compare in one cycle. The planner
  now registers the gaps together with the lengths they came from, and a
  context plans one cycle later after those lengths change. Synthesized alone
  with the same constraints, ``fn_spec`` had -210 ps of slack before this
  change and has 147 ps after it (``make synth MAIN_BUILD=fn_spec
  SYN_UNITS=``).
* A queue pointer of ``fn_sched`` reached the fault record through the issue
  arbitration and the counter overflow of the same cycle. The faults of decode
  and the counters are now registered before the record, so a context turns
  faulted one cycle later. Synthesized alone (``make synth MAIN_BUILD=fn_sched
  SYN_UNITS=``), the fault record has 592 ps of slack where it had 63 ps, but
  the unit's worst slack went from 12 ps to -88 ps, on a path from
  ``ctx_cfg_i`` through the operand check in D2 to the fetch address that
  synthesis built more slowly in this run.
* Selects with a large fan-out that the netlist leaves unbuffered, such as the
  alignment select of the DMA read data.
* The scratchpad grant depends on the requests of all lanes in the same
  cycle, so a DMA pointer reaches the macro enables of a bank through the
  arbiter (-73 ps). Only a registered request stage in front of the banks
  breaks this chain, and that changes the lane protocol and its write-to-read
  ordering.

The vector unit is the largest logic block. Synthesized alone, a lane takes
42,254 cells (6,232 um²), which for sixteen lanes is about 676,000 cells. A
lane holds 15 FP32 multipliers (about 1,610 cells each) and 13 adders (about
1,140 cells each). Exp takes 46% of a lane (7 multiplies and 7 adds) and the
reciprocal 32% (4 of each), and the rest is the lane's own 4 multipliers and
2 adders and some 3,600 bits of delay lines. Softmax needs an exp per element
and SWIGLU an exp and a reciprocal per element, at 16 elements per cycle, so a
lane can shed operators only if exp and the reciprocal are evaluated with
other steps than the numerics prescribe. The token unit, on the other hand,
does work that runs once or twice per command. With a multiplier and a
reciprocal square root per token it takes 189,364 cells alone, and with one of
each shared by the eight tokens 67,099. The vector unit as a whole takes
944,898 cells and 145,180 um² in the first form and 821,584 cells and
127,178 um² in the second (which also registers the lane settings).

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
