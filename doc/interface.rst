Felting-NPU interface specification
===================================

Felting-NPU runs speculative decoding of one W4A8 target model and one
vector-quantized draft model. Two hardware contexts run step programs from
on-chip program banks: context 0 is the target and context 1 is the draft. The
speculation controller launches steps, checks the target's tokens against the
draft's, commits tokens and KV lengths, and squashes the draft when its work is
wrong. This document defines everything that can be seen at the ports and
registers. The reference model and the tests are written from it, and where the
RTL disagrees with it, this document decides which one is fixed.

The numerics of every datapath operation are in :doc:`numerics`, which is part
of this specification.

Ports
-----

There is one clock and one reset. AXI channels are packed structs from
``fn_axi_pkg``, bundled per direction (``*_req_t`` from the manager,
``*_rsp_t`` to it).

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk_i``
     - logic
     - 384 MHz clock
   * - ``rst_ni``
     - logic
     - asynchronous active-low reset, released synchronously inside
   * - ``s_axil_req_i`` / ``s_axil_rsp_o``
     - ``lite_req_t`` / ``lite_rsp_t``
     - AXI4-Lite subordinate, 32-bit data, 12-bit address
   * - ``m_axi_lpr0_req_o`` / ``m_axi_lpr0_rsp_i``
     - ``lp_rd_req_t`` / ``lp_rd_rsp_t``
     - LPDDR read manager 0, 256-bit data, 40-bit address
   * - ``m_axi_lpr1_req_o`` / ``m_axi_lpr1_rsp_i``
     - ``lp_rd_req_t`` / ``lp_rd_rsp_t``
     - LPDDR read manager 1
   * - ``m_axi_lpw_req_o`` / ``m_axi_lpw_rsp_i``
     - ``lp_wr_req_t`` / ``lp_wr_rsp_t``
     - LPDDR write manager, 256-bit data with byte strobes
   * - ``m_axi_nm_req_o`` / ``m_axi_nm_rsp_i``
     - ``nm_rd_req_t`` / ``nm_rd_rsp_t``
     - near-memory store (NMS) read manager, 512-bit data
   * - ``irq_o``
     - logic
     - level interrupt, the OR of the enabled bits of IRQ_STATUS

Reset
-----

While ``rst_ni`` is low every valid and ready output is low, so no port
accepts or starts a transfer. The reset is released through a two-stage
synchronizer, so the block takes its first transfer on the third rising edge
after ``rst_ni`` rises. A register access presented in that first cycle is
accepted and answered normally. Inside the block no ready or valid is gated by
the reset net itself, which feeds only the reset pins of the registers: the
register port's readies are gated by an out-of-reset flag held in a register
beside the synchronizer's last stage, which rises on the same edge as the
synchronized reset, and each unit that could otherwise take a transfer in
reset gates its readies with a flag register of its own, set on the first edge
after its reset. After reset every register holds its reset
value, both contexts are idle, both program banks of each context are invalid,
every counter is zero and every epoch is zero.

Reset is the only whole-block reset. A context abort (a squash, a fault or a
host abort through CTX_ABORT) resets one context only: its queues are emptied,
its unissued work is dropped, its epoch is incremented, and once its issued
writes have drained its counters are cleared. The other context keeps running
throughout. The abort sequence is given under `Squash and abort`_.

AXI managers
------------

Every manager uses INCR bursts of whole 32-byte (LPDDR) or 64-byte (NMS) beats,
AxSIZE equal to the bus width, AxCACHE 4'b0011 and AxPROT 3'b000. No burst
crosses a 4 KB boundary. Each manager has at most 16 bursts outstanding.

.. list-table::
   :header-rows: 1

   * - Manager
     - Bursts
     - IDs
     - Order
   * - LPDDR read 0 and 1
     - 1 to 16 beats (at most 512 B), aligned to 32 B
     - ``lp_id_t``: context, client (data, program, history) and tracker slot
     - responses may return in any order across IDs, and beats of
       different IDs may interleave
   * - LPDDR write
     - 1 to 16 beats, byte strobes for partial rows
     - ``lp_id_t`` with client data or history
     - W beats are sent in AW order, B responses may return in any order
   * - NMS read
     - 1 to 16 beats (at most 1 KB), aligned to 64 B
     - tracker slot in the low 4 bits, bit 4 zero
     - responses in any order across IDs

Each outstanding burst of a manager has an ID unique on that manager, so the
block never relies on the order of responses. A read request is split into bursts that are issued on
whichever LPDDR read manager has a free tracker slot, so one stream uses both
ports. Read data is written straight into the scratchpad as it returns.

An SLVERR or DECERR on a burst of the current epoch of its context faults that
context (cause 10 or 11) and no other. The data of a failed read beat is still
written to the scratchpad, so the owner must not use it, and the fault stops
the owner before it can. A response carrying an old epoch is dropped: its data
touches no buffer, its completion touches no counter and an error only counts
in the fault log. Program fetches and token-history accesses are tagged with
their own client and are exempt from epochs (see `Program banks`_).

Registers
---------

The register port is AXI4-Lite with 32-bit registers on 4-byte addresses. A
write with a strobe other than 4'b1111 is refused. Reads of write-only bits
return zero. Bits outside the listed fields must be written as zero, and the
outcome of a non-zero value is free. Each access gets one of these responses:

* OKAY for a legal access.
* SLVERR for an unmapped address, a write to a read-only register, a partial
  strobe, an out-of-range value, a shadow write while the context's arm is
  pending, or a stopped-only register written while the run is active.
  A refused write changes nothing.

Reads and writes are handled one at a time in arrival order. When a read and a
write arrive in the same cycle the write is performed first.

Every register resets to zero unless its table gives another reset value. A
shadow register reads back the value last written to it, whether or not that
value is armed or active yet. A value is out of range, and gets SLVERR, when a
field is outside the range its table gives, or when an address register is
not aligned as its table says (PROG_BASE_LO to 32 bytes, HIST_BASE_LO to 4
bytes).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields and meaning
   * - 0x000
     - ID
     - RO
     - 0x464E5055
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - RUN_CTRL
     - WO
     - bit 0 START starts a run if none is active (ignored otherwise). Bit 1
       STOP ends the run after the steps in flight. START with STOP in one
       write starts a run that ends at once, with no step.
   * - 0x00C
     - RUN_CFG
     - RW
     - [1:0] mode (0 target-only, 1 sequential, 2 adaptive parallel, 3
       tree), [6:4] draft depth k, 1 to 7 (0 refused), [7] EOS enable.
       Read at every step launch. Reset 0x10 (target-only, k = 1).
   * - 0x010
     - MAX_TOKENS
     - RW
     - number of generated tokens after which the run ends, 0 means no limit
   * - 0x014
     - EOS_ID
     - RW
     - [16:0] end-of-sequence token id
   * - 0x018, 0x01C
     - HIST_BASE_LO, HIST_BASE_HI
     - RW, stopped only
     - byte address of the token-history ring (HI holds bits 39:32), 4-byte
       aligned
   * - 0x020
     - HIST_SIZE_LOG2
     - RW, stopped only
     - [4:0] log2 of the ring's entry count, 6 to 24. Reset 6.
   * - 0x024
     - PROMPT_LEN
     - RW, stopped only
     - [31:0] number of prompt tokens in the history, 1 or more. Reset 1.
   * - 0x028
     - COMMITTED
     - RO
     - committed target KV length Lt
   * - 0x02C
     - GENERATED
     - RO
     - tokens generated in this run
   * - 0x030
     - STATUS
     - RO
     - [0] run active, [1] run done, [6:4] context 0 state, [10:8] context
       1 state (0 idle, 1 running, 2 squashing, 3 faulted, 4 parked).
       A context reads running (1) while a step of it is planned or runs,
       and idle (0) between steps. Run done is set when a run ends and
       cleared when the next run starts. Clearing IRQ_STATUS bit 0 leaves it
       set.
   * - 0x034
     - IRQ_STATUS
     - RW1C
     - [0] done, [1] fault 0, [2] fault 1, [3] parked 0, [4] parked 1, [5]
       token committed, [6] arm taken 0, [7] arm taken 1
   * - 0x038
     - IRQ_ENABLE
     - RW
     - one enable per IRQ_STATUS bit
   * - 0x03C
     - CTX_ABORT
     - WO
     - bit c aborts context c (host abort, cause 13). Written while no run
       is active it increments the context's epoch and records cause 13, and
       the next START runs the context as usual.
   * - 0x040
     - PERF_CTRL
     - RW
     - bit 0 clear (write 1, reads 0), bit 1 freeze
   * - 0x044
     - LAST_RESTART
     - RO
     - [15:0] cycles from the last data write response of the last squash
       to the first issue of a queue instruction of the restarted step, or
       from the abort when no write response came after it, saturating at
       65,535. History write responses do not count.
   * - 0x050 to 0x06C
     - CYCLES, MAC_BUSY, WEIGHTS, CB_READS
     - RO
     - 64-bit counters as LO, HI pairs. Reading LO captures HI, so a LO then
       HI read pair is consistent.
   * - 0x070 to 0x07C
     - ACCEPTED, REJECTED, SQUASHES, STEPS
     - RO
     - 32-bit counters
   * - 0x0A0
     - SAMPLE_CTRL
     - RW, stopped only
     - [0] stochastic enable (see `Sampling`_). Bits 31:1 are ignored on
       write and read as zero.
   * - 0x0A4, 0x0A8
     - SAMPLE_SEED_LO, SAMPLE_SEED_HI
     - RW, stopped only
     - bits 31:0 and 63:32 of the 64-bit sampling seed
   * - 0x0AC
     - SAMPLE_INV_TEMP
     - RW, stopped only
     - 1/T as FP32. Only a positive normal number (bit 31 clear, exponent
       field 1 to 254) is taken, others are refused. Reset 0x3F800000 (1.0).
   * - 0x0B0
     - TREE_SHAPE
     - RW
     - [2:0] node count n, 1 to 7, [4i+2:4i] parent of node i for i = 1 to
       7. Other bits are ignored on write and read as zero. Reset 0x00000001
       (n = 1, every parent 0). See `Tree shape`_.

The performance counters count while the run is active and not frozen:
CYCLES every cycle, MAC_BUSY every cycle in which the tensor engine adds
products of a valid input channel, WEIGHTS the weights produced by the
decompressor, CB_READS the codebooks read from the NMS (one for each
512-byte codebook fetched, so one per block and DLOAD), ACCEPTED and
REJECTED the draft tokens accepted and rejected by verification, SQUASHES
every squash request of the speculation controller (faults and host aborts
are not counted) and STEPS every retired step. Only reset and PERF_CTRL bit 0
clear them, so a new run's START does not, and a run's counts are the
difference across it.

Tree shape
~~~~~~~~~~

TREE_SHAPE gives the shape of the draft tree for tree mode. Node 0 is the
tree's root and nodes 1 to n are its draft tokens, each numbered after its
parent, so a parent always has a smaller number than its children. The
speculation controller reads the register at the start of each tree, and the
host can write it at any time, also during a run.

A write is refused with SLVERR, and the old shape kept, when n is 0, when a
node i with i <= n has a parent of i or more, or when a node has more than four
children among nodes 1 to n. The parent fields of nodes above n are neither
checked nor used, and read back as written. For example, 0x11100007 (nodes 1
to 4 under the root, nodes 5 to 7 under node 1) is taken, while 0x00000005
(five children of the root) is refused, and so is 0x00000011 (node 1 its own
parent). 0x00000003 is taken although nodes 4 to 7 name the root too, because
only nodes 1 to 3 are in use.

Context registers
~~~~~~~~~~~~~~~~~

Context c has a bank at 0x200 (context 0) or 0x400 (context 1). The class
column says when a shadow register takes effect (see `Arming`_).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Class
     - Fields and meaning
   * - 0x000, 0x004
     - PROG_BASE_LO, PROG_BASE_HI
     - program
     - byte address of the program, 32-byte aligned
   * - 0x008
     - PROG_LEN
     - program
     - [10:0] instructions, 1 to 1,024. Reset 1.
   * - 0x00C
     - ARM
     - WO bit 0, RO 3:0
     - write bit 0 to arm. Read: [0] pending, [1] program loading, [2] a
       runnable program: the active bank is valid or a loaded program waits
       for the next launch, [3] active bank, which changes at that launch
   * - 0x010 to 0x01C
     - LSIZE0 to LSIZE3
     - layer
     - [17:0] layer sizes, used by size operands
   * - 0x020, 0x024
     - KV_BASE_LO, KV_BASE_HI
     - step
     - base register 1 at every step start
   * - 0x028
     - KV_CAP_LOG2
     - step
     - [3:0] log2 of the KV capacity C, 6 to 13. Reset 6.
   * - 0x02C
     - KV_SEED_LEN
     - stopped only
     - [31:0] KV length the context starts the run from (normally 0)
   * - 0x030
     - KV_LEN
     - RO
     - running KV length
   * - 0x034
     - TB_WIN_BASE
     - step
     - [14:0] first TB word the context may touch
   * - 0x038
     - TB_WIN_LIMIT
     - step
     - [15:0] TB word after the last one the context may touch, at most
       32,768. Reset 32,768.
   * - 0x040 to 0x06C
     - BASE2 to BASE7
     - step
     - LO at 0x040 + 8 (n - 2), HI at 0x044 + 8 (n - 2). Base register n at
       every step start.
   * - 0x070
     - WDOG_LIMIT
     - direct
     - [31:0] cycles without issue or completion before a watchdog fault, 0
       off
   * - 0x074
     - RETRY_BUDGET
     - direct
     - [7:0] relaunches allowed after faults before the context is parked.
       An abort that holds no fault relaunches the context whatever the
       budget.
   * - 0x078
     - FAULT_INFO
     - RO
     - [3:0] cause of the last fault, [15:8] its epoch, [31] valid
   * - 0x07C, 0x080
     - FAULT_ADDR_LO, FAULT_ADDR_HI
     - RO
     - address of the failing burst, or a program index (see `Faults`_)
   * - 0x084
     - CTX_STATUS
     - RO
     - [2:0] state, [15:8] epoch, [16] active bank, [17] runnable
       program, both as ARM bits 3 and 2 read, [18] drained: every counter
       ``cnt[p][q]`` of the context is zero and its four queues are empty,
       [22:19] queue empty: bit 19 + q set while queue q (0 LD, 1 DWL, 2
       CMP, 3 ST) holds no instruction. Reset 0x007C0000. See `Drain
       status`_.
   * - 0x088
     - SQUASH_FAULTS
     - RO
     - [15:0] faults of the context dropped for an old epoch, saturating at
       65,535. Reset 0. Cleared only by reset and PERF_CTRL bit 0, and not
       stopped by the freeze bit. See `Faults`_.
   * - 0x090
     - ROT_N
     - step
     - [14:0] channels n of the rotated vector, 1 to 16,383, or 0 for
       16,384. A value of 16,384 or more is refused.
   * - 0x094
     - ROT_UPPER
     - step
     - [2:0] k (1 to 6), [12:8] m - 1, [23:16] blocks of the upper pass.
       Reset 1 (k = 1, m = 1, no blocks).
   * - 0x098
     - ROT_LOWER
     - step
     - the same for the lower pass. Reset 1.
   * - 0x100 to 0x17C
     - HMAT_UPPER
     - step
     - row r of the upper order-m matrix at 0x100 + 4r, bit j set for -1
   * - 0x180 to 0x1FC
     - HMAT_LOWER
     - step
     - the same for the lower pass

Drain status
~~~~~~~~~~~~

Bits 18 to 22 of CTX_STATUS show the command state of the context: bit 19 + q
is set while queue q is empty, and bit 18 (drained) while every counter of the
context's matrix is zero and all four queues are empty. A read returns them as
they were in the cycle before the one whose state and epoch it returns, and
every read returns a valid value. What they show depends on the state:

* Idle or parked (state 0 or 4): all five bits read 1, also right after reset.
* After a step's END retires: END retires only with every queue empty and
  every counter zero, so the five bits read 1 until the context's next step
  writes its first instruction into a queue. A read taken in that time with
  bit 18 clear shows a counter out of step. The first queue write of a step
  comes no earlier than eight cycles after its launch.
* While a step runs, and while a faulted context (state 3) waits for its
  abort to start: the bits follow the step's queue writes, issues and
  completions. A counter is non-zero from the completion that signals it to
  the issue that waits on it.
* During a squash or abort (state 2, or 3 once the abort has started): the
  queues are emptied when the abort starts, so bits 19 to 22 read 1 from the
  second cycle after it. The counters keep the values that the dropped work
  left, because completions of the old epoch are dropped, so bit 18 may read 0
  or 1 and shows nothing about the program. When the squash is done the
  counters are cleared, and from the cycle after squash done bit 18 reads 1
  until the restarted step writes its first queue entry, as after an END.

Arming
~~~~~~

Every register of class program, layer or step is a shadow register with its
own dirty bit. A write sets the value and the dirty bit. Writing ARM bit 0
takes the dirty registers into an armed set, clears the dirty bits and sets
the pending bit. While pending is set, a write to any shadow register of that
context, or to ARM, gets SLVERR. An ARM write with no dirty register changes
nothing. The armed set takes effect as follows:

* If the armed set holds PROG_BASE or PROG_LEN, the program is loaded into
  the context's idle program bank in the background. The whole armed set,
  layer sizes included, becomes active at the first step launch of the
  context after the load has completed, together with the bank switch.
* Otherwise, layer registers become active at the next layer-boundary marker
  or step start of the context, whichever comes first, and step registers at
  the next step start.
* While the context is idle (the run has not started or the context is
  parked), an armed set without program registers becomes active at once, and
  one with program registers when its load completes.

Pending clears, and IRQ bit 6 + c is set, when the last armed register has
become active. Because operands are resolved at decode, an instruction decoded
before a layer register becomes active uses the old value and every later one
the new value. The running KV length belongs to the speculation controller.
KV_SEED_LEN only seeds it at START.

Program banks
~~~~~~~~~~~~~

Each context has two program banks of 1,024 instructions. A program load
reads PROG_LEN instructions from PROG_BASE through the LPDDR read managers
with the program client. Program loads are not part of any step, so a squash
or abort of the context neither drops nor discards them, and their responses
carry no epoch. The bank becomes valid only when every burst of the load has
returned OKAY. A load with an error response leaves the bank invalid, records
cause 10 in the context's FAULT_INFO with PROG_BASE in FAULT_ADDR, sets IRQ
bit 1 + c and clears the pending bit without activating the armed set (so IRQ
bit 6 + c stays clear). The running program is not aborted and carries on
from its own bank. START requires a runnable program (ARM bit 2) for context
0, and for context 1 unless the mode is target-only. Otherwise START is
ignored.

A program whose armed set became active while the context was idle (armed
before START or while parked) still waits for the context's next launch to
switch banks. A program armed after that, before that launch (for example
between START and the draft's first launch, or in the cycle of that launch),
loads into the other bank and never into the waiting one, so the context
always has a runnable program. A launch before the new load has completed
runs the waiting program with its active set; the new armed set then becomes
active, with its bank switch, at the first launch after its load has
completed, as for any program arm. A launch after the new load has completed
runs the new program, and the waiting one is never run. A failed new load
leaves the waiting program in place. In every case a step runs wholly one
program.

Instruction set
---------------

Instructions are 128 bits wide, stored little-endian in memory (bits 7:0 at
the lowest byte address), two to a 32-byte word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127:122
     - opcode
   * - 121:118
     - wait mask: bit q names parent queue q (0 LD, 1 DWL, 2 CMP, 3 ST)
   * - 117:114
     - signal mask: bit q names child queue q
   * - 113:0
     - operands, laid out by opcode (see `Operand layouts`_)

The queue of an instruction follows from its opcode.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Queue
     - Operands
   * - 0x00
     - NOP
     - fetch
     - none
   * - 0x01
     - END
     - fetch
     - none
   * - 0x02
     - LOOP
     - fetch
     - level (0 outer, 1 inner), count 1 to 65,535
   * - 0x03
     - ENDLOOP
     - fetch
     - level
   * - 0x04
     - BASESET
     - fetch
     - br[dest] = value
   * - 0x05
     - BASEADD
     - fetch
     - br[dest] = br[source] + increment (40-bit two's complement,
       wrapping)
   * - 0x06
     - LAYER
     - fetch
     - layer-boundary marker, no operands
   * - 0x10
     - LOAD2D
     - LD
     - ext = br[base] + offset to TB
   * - 0x11
     - GATHER
     - LD
     - one row per step token
   * - 0x12
     - WLOAD
     - LD
     - weight stream into the WB ring
   * - 0x13
     - KVLOAD
     - LD
     - K or V window into the context's KVB ring
   * - 0x18
     - DLOAD
     - DWL
     - draft weight stream from the NMS
   * - 0x19
     - NMSCOPY
     - DWL
     - NMS words into the TB
   * - 0x20
     - MATMUL
     - CMP
     - tensor engine
   * - 0x21
     - VECTOR
     - CMP
     - vector unit
   * - 0x22
     - ROTATE
     - CMP
     - rotation unit
   * - 0x23
     - HANDOFF
     - CMP
     - hands the argmax results to the speculation controller
   * - 0x30
     - STORE2D
     - ST
     - TB to ext = br[base] + offset
   * - 0x31
     - KVAPPEND
     - ST
     - K or V rows of the step's tokens into the ring

Fetch-stage instructions are executed in the fetch stage and never reach a
queue. Their masks must be zero.

Operand layouts
~~~~~~~~~~~~~~~

The operands fill bits 113:0 of the instruction, and each layout below gives
its members from bit 113 down. Reserved members must be zero (cause 3, or
cause 5 for ``reserved_level``), and so must every operand bit of NOP, END and
LAYER. A size operand (``k``, ``n`` and ``length``) takes 19 bits as `Size
operands`_ gives. ``rows``, ``row_words`` and the ``words`` of WLOAD are plain
counts, not size operands. A zero count moves nothing and completes at once.

.. table:: LOOP and ENDLOOP

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:19   ``reserved``            95
   18       ``level``               1
   17:16    ``reserved_level``      2
   15:0     ``count``               16
   =======  ======================  =====

.. table:: BASESET

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:44   ``reserved``            70
   43:40    ``dest``                4
   39:0     ``value``               40
   =======  ======================  =====

.. table:: BASEADD

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:48   ``reserved``            66
   47:44    ``dest``                4
   43:40    ``source``              4
   39:0     ``increment``           40
   =======  ======================  =====

.. table:: LOAD2D and STORE2D

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:110  ``base``                4
   109:78   ``offset``              32
   77:63    ``tb_addr``             15
   62:51    ``row_words``           12
   50:39    ``rows``                12
   38:15    ``ext_stride``          24
   14:0     ``tb_stride``           15
   =======  ======================  =====

.. table:: GATHER

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:84   ``reserved``            30
   83:80    ``base``                4
   79:48    ``offset``              32
   47:33    ``tb_addr``             15
   32:21    ``row_words``           12
   20:6     ``tb_stride``           15
   5        ``index``               1
   4:0      ``pitch_log2``          5
   =======  ======================  =====

.. table:: WLOAD

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:60   ``reserved``            54
   59:56    ``base``                4
   55:24    ``offset``              32
   23:0     ``words``               24
   =======  ======================  =====

.. table:: KVLOAD

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:45   ``reserved``            69
   44:41    ``base``                4
   40:9     ``offset``              32
   8        ``kind``                1
   7:0      ``head_dim``            8
   =======  ======================  =====

.. table:: KVAPPEND

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:60   ``reserved``            54
   59:56    ``base``                4
   55:24    ``offset``              32
   23       ``kind``                1
   22:15    ``head_dim``            8
   14:0     ``tb_addr``             15
   =======  ======================  =====

.. table:: DLOAD

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:109  ``reserved``            5
   108:105  ``base``                4
   104:73   ``index_offset``        32
   72:49    ``codebook_offset``     24
   48:30    ``k``                   19
   29:11    ``n``                   19
   10:5     ``block_lanes``         6
   4:0      ``block_span_log2``     5
   =======  ======================  =====

.. table:: NMSCOPY

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:67   ``reserved``            47
   66:63    ``base``                4
   62:31    ``offset``              32
   30:16    ``tb_addr``             15
   15:0     ``words``               16
   =======  ======================  =====

.. table:: MATMUL

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:107  ``reserved``            7
   106:92   ``act_addr``            15
   91:77    ``act_scale_addr``      15
   76:62    ``dest_addr``           15
   61:46    ``scale``               16
   45:27    ``k``                   19
   26:8     ``n``                   19
   7:6      ``weight_src``          2
   5        ``weight_fmt``          1
   4        ``group_mode``          1
   3:2      ``scale_mode``          2
   1:0      ``out_mode``            2
   =======  ======================  =====

.. table:: VECTOR

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:103  ``reserved``            11
   102:98   ``func``                5
   97:83    ``src_a``               15
   82:68    ``src_b``               15
   67:53    ``dest``                15
   52:34    ``length``              19
   33:2     ``imm``                 32
   1:0      ``elem``                2
   =======  ======================  =====

.. table:: ROTATE

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:64   ``reserved``            50
   63:49    ``src``                 15
   48:34    ``dest``                15
   33:19    ``work``                15
   18:0     ``length``              19
   =======  ======================  =====

.. table:: HANDOFF

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   113:2    ``reserved``            112
   1:0      ``kind``                2
   =======  ======================  =====

The coded members take these codes:

.. list-table::
   :header-rows: 1

   * - Member
     - Codes
   * - MATMUL ``weight_src``
     - 0 WB ring, 1 KVB ring as K tiles, 2 KVB ring as V rows, 3 draft stream
   * - MATMUL ``weight_fmt``
     - 0 INT4, 1 INT8
   * - MATMUL ``group_mode``
     - 0 groups of 128 input channels, 1 one group of all K
   * - MATMUL ``scale_mode``
     - 0 weight scales from the stream, 1 from the TB table at
       ``scale[14:0]``, 2 the FP16 immediate ``scale``
   * - MATMUL ``out_mode``
     - 0 FP32 rows to the TB at ``dest_addr``, 1 the context's argmax
   * - VECTOR ``func``
     - 0 RMSNORM, 1 ROPE, 2 SWIGLU, 3 SOFTMAX, 4 ADD, 5 QUANTIZE, 6 REQUANT,
       7 TOFP16, 8 TOFP32, 9 TRANSPOSE, 10 COPY, 11 SCALE
   * - VECTOR ``elem``
     - 0 INT8, 1 FP16, 2 FP32
   * - KVLOAD and KVAPPEND ``kind``
     - 0 K, 1 V
   * - GATHER ``index``
     - 0 token id, 1 position
   * - HANDOFF ``kind``
     - 0 argmax results

Base registers
~~~~~~~~~~~~~~

Each context has 16 base registers of 40 bits. br0 always reads zero and
writes to it are ignored. At every step start br1 is loaded with the active
KV_BASE, br2 to br7 with the active BASE2 to BASE7, and br8 to br15 with
zero. BASESET and BASEADD change them in program order at fetch. An address
operand is ``br[base] + offset``, with the offset zero-extended, computed at
decode into the command.

Size operands
~~~~~~~~~~~~~

A size operand is an immediate when ``indirect`` is 0. When it is 1, bits 2:0
of ``value`` select LSIZE0 to LSIZE3 (0 to 3), the attention window length of
the step (4) or the step's token count n (5), and the other bits of ``value``
must be zero (cause 3). The window length is ``P + n - max(F, P - W + 1)``
with P, n and F the step's position, token count and window floor and
W = C - 16.

.. table:: Size operand

   =======  ======================  =====
   Bits     Member                  Width
   =======  ======================  =====
   18       ``indirect``            1
   17:0     ``value``               18
   =======  ======================  =====

Loops
~~~~~

LOOP level l with count c repeats the instructions up to the matching ENDLOOP
of level l, c times in all. Level 1 must nest inside level 0. Base-register
changes inside a loop body accumulate across iterations.

Legality
~~~~~~~~

Decode checks every instruction before it enters a queue. A failed check
faults the context with the cause shown and the instruction's index in
FAULT_ADDR.

.. list-table::
   :header-rows: 1

   * - Rule
     - Cause
   * - opcode is one of the table above
     - 1 illegal opcode
   * - fetch-stage instructions have zero masks, and no instruction waits on
       or signals its own queue
     - 2 illegal mask
   * - reserved operand bits are zero; every coded field holds a code listed
       in `Operand layouts`_; a size resolves to 1 or more;
       head_dim is 64 or 128; pitch_log2 is 5 or more; ext addresses and
       strides are 32-byte aligned (64-byte for NMS); WLOAD is in context 0 and
       DLOAD in context 1; MATMUL weight sources: WB only in context 0, draft
       only in context 1; block lanes a power of two from 1 to 32; NMSCOPY
       words at least 1; for ROTATE, length equal to n (ROT_N), n a multiple of
       64 and at most 16,384, and the active passes within n and covering it (a
       pass spans blocks x m x 2^k channels and one of no blocks is skipped, so
       U <= n, L <= n and U + L >= n)
     - 3 illegal operand
   * - every TB word that the instruction reads or writes lies in
       [TB_WIN_BASE, TB_WIN_LIMIT), for VECTOR every word of the rows its
       function reads and writes (see below)
     - 4 TB window
   * - LOOP and ENDLOOP levels nest, count is at least 1, no third level
     - 5 loop nesting
   * - fetch reaches PROG_LEN without END
     - 6 program end

The TB words of an instruction are those its operation reads or writes as
`Operations`_ and :doc:`numerics` lay them out, and an operand that the
operation does not use is not checked. For VECTOR, with K the resolved
``length``, they are the words that hold the rows below, from the first word
of each operand on. C is the number of words of K channel rows of ``elem``
(K for FP32, ceil(K / 2) for FP16, ceil(K / 4) for INT8) and R the words of one
token row of K elements, ceil(K x element size / 32), of which TRANSPOSE reads
or writes eight.

.. list-table::
   :header-rows: 1

   * - Function
     - ``src_a``
     - ``src_b``
     - ``dest``
   * - RMSNORM
     - K
     - ceil(K / 8) (gamma)
     - K
   * - ROPE
     - K
     - h / 2 + ceil(min(K, h) / 2), the cosine rows from ``src_b`` and the
       sine rows from ``src_b + h / 2``, with h the head_dim of ``imm``
     - K
   * - SWIGLU, ADD
     - K
     - K
     - K
   * - SOFTMAX, SCALE
     - K
     - unused
     - K
   * - QUANTIZE
     - K
     - unused
     - ceil(K / 4) + 1 (rows and scale word)
   * - REQUANT
     - K
     - unused
     - ceil(K / 4)
   * - TOFP16
     - K
     - unused
     - ceil(K / 2)
   * - TOFP32
     - ceil(K / 2)
     - unused
     - K
   * - TRANSPOSE, ``imm`` bit 0 = 0
     - 8 R
     - unused
     - C
   * - TRANSPOSE, ``imm`` bit 0 = 1
     - C
     - unused
     - 8 R
   * - COPY
     - C
     - unused
     - C

An operand that starts inside the window and runs past TB_WIN_LIMIT
therefore faults with cause 4 and the VECTOR's index, and nothing of the
instruction is executed.

Command model
-------------

Each context has four in-order queues (LD, DWL, CMP, ST) and a 4 x 4 matrix of
4-bit counters ``cnt[parent][child]``. An instruction at the head of its queue
issues when ``cnt[p][q]`` is non-zero for every parent p in its wait mask, and
issuing decrements each of those counters by one. When the instruction
completes, ``cnt[q][c]`` is incremented for every child c in its signal mask.
Completions are posted in program order within each queue. A completion that
would take a counter above 15 faults the context with cause 7. Each queue
holds eight instructions, and fetch stops in program order at an instruction
whose queue is full, so a producer must be fetched before the queues of the
instructions waiting on it fill. A program that breaks this stalls until the
watchdog fires (cause 9).

What completion means for each queue:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Completes when
   * - LOAD2D, GATHER, NMSCOPY
     - every word has been written to the TB
   * - WLOAD, KVLOAD
     - every word of the stream has been written into its ring
   * - DLOAD
     - every index and codebook of the matrix has arrived in the decompressor
   * - MATMUL
     - every output has been written to the TB or folded into the argmax
   * - VECTOR, ROTATE
     - every output word has been written to the TB
   * - HANDOFF
     - the speculation controller has taken the argmax results
   * - STORE2D, KVAPPEND
     - every write burst has had its response, all OKAY

A store therefore signals its children only after its data is in memory, so a
later load that waits on it reads the new data.

Issue rules:

* LD, DWL and ST instructions issue as soon as their counters allow and their
  engine accepts them, and each engine processes one context's instructions in
  order. The DMA read side holds one active LD instruction per context and
  interleaves the two contexts burst by burst. A burst is only issued when its
  destination has room, so a full ring of one context never blocks the other.
* The decompressor likewise holds one active DWL instruction per context and
  interleaves their NMS bursts, so an NMSCOPY of one context never waits for
  the other context's draft stream to be consumed.
* A CMP instruction issues only after the previous CMP instruction of its
  context has completed, except that a MATMUL may issue while the previous
  MATMUL drains. The two contexts' CMP queues share the engines, and each
  engine takes whole instructions from the two contexts in round-robin order.
* A MATMUL that reads a ring (WB, KVB or the draft stream) issues only after
  the paired stream instruction of its context has issued. Streams and
  matmuls pair in program order, one stream per matmul.

END retires when all four queues of the context are empty, every issued
instruction has completed, every write of the step has had an OKAY response
and every counter is zero. A non-zero counter at that point faults the
context with cause 8. A well-formed program therefore signals exactly as many
times as it waits, for every queue pair.

Rings
~~~~~

A stream fills a ring and the matmul paired with it reads the ring behind an
in-order landed watermark, releasing each half when its read pointer leaves it.
The DMA writes a half only after it has been released. Ring pointers restart
at zero at every step start and after an abort of the owning context.

.. list-table::
   :header-rows: 1

   * - Ring
     - Owner
     - Size
   * - WB
     - context 0
     - two halves of 256 KB
   * - KVB half c
     - context c
     - two slots of 64 KB
   * - draft weight FIFO
     - context 1
     - inside the decompressor

Scratchpad
~~~~~~~~~~

The scratchpad is addressed in 32-byte words. Instructions address the TB
only, with 15-bit word addresses. The WB and KVB are reached through the
rings. Every scratchpad write is a whole word. An engine counts a word as
written, for its completion, a landed watermark or its busy state, only once
the scratchpad has written it into its bank, so a completion and a watermark
always follow the data they announce. Two engines that touch the
same word are not ordered by the scratchpad. Their order is the program's,
through the counter matrix, and a program that lets two unordered
instructions write one word, or read a word that an unordered instruction
writes, gets an unspecified value in that word but no fault.

Memory layouts
--------------

Activations in the TB are channel rows of the eight token lanes: row c holds
channel c of tokens 0 to 7, least significant lane first. An INT8 row is 8
bytes (four rows to a word), an FP16 row 16 bytes (two rows to a word) and an
FP32 row 32 bytes (one word). A matrix of K channels starts at a word
boundary. Token lanes at or above the step's token count n hold don't-care
values that never reach a kept result. A per-token scale vector is one word
whose low 16 bytes hold the eight FP16 scales, lane 0 first.

Weights in LPDDR and in the WB stream
  The stream of an N x K weight matrix is a sequence of tiles of 128 output
  channels (the last tile is padded with zero weights). Within a tile, for
  each group of input channels (128, or all of K), come first eight words of
  FP16 group scales (one per output channel of the tile, channel 0 first) and
  then, for each input channel k of the group, the 128 weights of the tile:
  64 bytes at INT4 (two per byte, the lower channel in the low nibble) or 128
  bytes at INT8. The stream length in words is what WLOAD names.

K cache
  One ring of C slots per layer and KV head, stored transposed: row d (d
  from 0 to head_dim - 1) holds slots 0 to C - 1 of channel d, one INT8 each.
  Position p lives in slot ``p mod C``. The ring occupies ``head_dim x C``
  bytes from its base.

V cache
  One ring per layer and KV head: slot s is a row of head_dim INT8 values at
  ``base + s x head_dim``.

KVB stream of K
  KVLOAD K streams the window [s, e) with s = max(F, P - W + 1) and e = P +
  n, in tiles of 128 positions. For each tile and each channel d it writes
  four words: the 128 slots of positions s + 128t to s + 128t + 127 (positions
  at or past e are don't-care). The 32-byte beats read from memory are those
  that hold any of the tile's 128 positions, so in the last tile they may go
  past e, and a beat may hold slots outside the window, including rejected
  entries. Those bytes land in don't-care lanes and never reach a result,
  which is what "never read" means for a K entry. Reading whole tile rows
  keeps the stream's words in step with its reads. V rows are read exactly
  over the window.

KVB stream of V
  KVLOAD V streams the rows of the same window, one position after another,
  each position taking head_dim / 32 words.

Draft indices and codebooks in the NMS
  A draft matrix is split into tiles of 128 output channels like a weight
  stream. Each tile has 32 lookup lanes, and lane l produces output channels
  4l to 4l + 3 of the tile. The indices of tile t are at ``index base + 32 x
  (t x K + k) + l``, one byte for each input channel k and lane l. A block
  covers G consecutive lanes (G divides 32) and 2^span_log2 consecutive input
  channels, so block (t, kb, g) holds lanes gG to gG + G - 1 for input channels
  kb x 2^span_log2 onwards. Its codebook has 256 entries of four INT4 weights
  (16 bits, output channel 4l in the low nibble) and lies at ``index base +
  codebook_offset + 512 x ((t x KB + kb) x 32 / G + g)``, with KB the number
  of input-channel blocks of the matrix.

Token history
  A ring of 2^HIST_SIZE_LOG2 entries of 32 bits (token id in bits 16:0,
  upper bits zero) at HIST_BASE. Entry i holds token i of the sequence: the
  prompt in entries 0 to PROMPT_LEN - 1, written by the host, then every
  committed token.

Operations
----------

LOAD2D, STORE2D
  Move ``rows`` rows of ``row_words`` words. Row r is at ext + r x ext_stride
  and TB word tb_addr + r x tb_stride.

GATHER
  For each token lane i below n, reads ``row_words`` words at ext + idx_i x
  2^pitch_log2 to TB word tb_addr + i x tb_stride, where idx_i is the token
  id of lane i or its position (P + i in a chain step, see `Step region`_).

WLOAD
  Streams ``words`` words from ext into the WB ring.

KVLOAD
  Streams the K or V window of the step from the ring at ext (see the
  layouts). The slot of position p is ``p mod C`` and a window that wraps the
  ring is read in two pieces.

KVAPPEND
  Writes the step's n tokens at positions P to P + n - 1. For K the source is
  head_dim INT8 channel rows at tb_addr (8 bytes each, lanes at or above n
  masked off by strobes) and row d goes to ``ext + d x C + (p mod C)``. For V
  the source is n token rows of head_dim bytes (as written by the vector
  unit's transpose, one row every head_dim / 32 words) and token i goes to
  ``ext + ((P + i) mod C) x head_dim``.

DLOAD
  Streams the draft matrix of N output channels and K input channels from
  the NMS into the decompressor, which hands 128 INT4 weights per cycle to
  the tensor engine in the same order as a WB stream (no scales in the
  stream: the paired MATMUL takes its scales from a TB table or an
  immediate). Each codebook is read from the NMS once per DLOAD.

NMSCOPY
  Copies ``words`` words (1 to 65,535) from the NMS to the TB. Either context
  may use it.

MATMUL
  Computes ``out[j][t] = sum over k of w[j][k] x a[k][t]`` for output
  channels j below N and token lanes t, with signed two's-complement INT4
  (-8 to 7) or INT8 weights, INT8
  activations from the rows at act_addr and INT32 accumulation per group.
  Each group's sum is scaled at drain as :doc:`numerics` defines, with the
  group's weight scale (from the stream, from a TB table laid out like the
  stream's scale words whose word address is ``scale[14:0]``, or the FP16
  immediate ``scale``) and the per-token
  scale at act_scale_addr. Output goes to the TB as FP32 rows at dest_addr
  (row j for channel j) or to the argmax of the context. Weight sources: the
  WB ring, the KVB ring as K tiles (N is the window length) or V rows (K is
  the window length, N is head_dim), or the draft stream.

VECTOR
  The functions are defined in :doc:`numerics`.

ROTATE
  Rotates ``length`` FP16 channel rows at src with the context's active
  rotation settings (``length`` must equal ROT_N, or decode faults with cause
  3), using the ``length`` words from ``work`` as scratch (room for one FP32
  row per channel), and writes INT8 rows to dest followed by one word of
  per-token FP16 scales. When the instruction completes, work holds the
  rotated vector before quantization as FP32 rows (row c is channel c of the
  eight tokens), exactly the values that were quantized.

HANDOFF
  Passes the eight argmax results of the context to the speculation
  controller and clears the argmax state. In stochastic mode the results are
  those of the race (see `Sampling`_).

Argmax
  Each context has eight running maxima, one per token lane, each with its
  FP32 value and channel index. A logit replaces the running maximum if it is
  greater (a NaN is never greater, and +0 and -0 are equal). On a tie the
  lower channel index is kept. The state is cleared to -inf with index 0 at
  step start and by HANDOFF. One MATMUL covers a whole LM head, so channel
  indices are token ids. In stochastic mode each logit is first turned into
  the key of the race (see `Sampling`_), and the keys compete in the same
  way.

Steps and speculation
---------------------

Let Lt be the target's committed KV length. The history then holds Lt + 1
tokens and the last one, c, is the next input of the target at position Lt.

A run starts with prompt steps. A context starts from its KV_SEED_LEN, which
is taken as at most PROMPT_LEN - 1 so that the last prompt token always runs.
The target processes the PROMPT_LEN prompt tokens, read from the history, in steps of up to eight tokens at positions 0
onwards, and its argmax at the last prompt position is the first generated
token. It is appended to the history and Lt becomes PROMPT_LEN. While the
prompt runs, COMMITTED follows the end of each retired prompt step (8, 16 and
so on), which commits no token. In sequential and adaptive parallel mode the
draft processes the prompt in the same way. In tree mode it does so until
the target commits its first token, and the prompt tokens that it has not
planned by then go to the first tree's catch-up and level-0 steps.

Each step is launched by the speculation controller with its parameters:
token count n (1 to 8), start position P, window floor F and the n token ids.

Target-only mode
  Each target step takes [c] at position Lt and its result T1 is the next
  token b.

Sequential mode
  The draft runs catch-up steps over committed tokens it has not processed
  (up to eight per step), then k steps of one token, each drafting the next
  token from its argmax. The target then verifies [c, d1 .. dk] at positions
  Lt to Lt + k, giving T1 to Tk+1. The longest prefix with di = Ti is
  accepted (a tokens) and the bonus token is b = Ta+1.

Adaptive parallel mode
  The draft keeps drafting while the target verifies, at most one batch of k
  ahead. After a verify with a = k whose b equals the draft's first new
  token, the draft continues. Otherwise the draft is squashed and the next
  verify waits for k fresh drafts, drafted sequentially. While [c, d1 .. dk]
  is verified at Lt, the draft drafts its first new token from dk at Lt + k
  and then the next round from it at Lt + k + 1 onwards, and stops when that
  round has its k tokens. If the verify commits before the first new token
  is drafted, the draft continues from b. A squash stops only a draft step
  that is in flight and was drafted from a rejected token or one that
  differs from b, and a commit cut short by MAX_TOKENS or EOS stops the
  draft step in flight too.

When the target step's END retires, the controller appends d1 .. da and b to
the history at entries Lt + 1 onwards and, once that write has an OKAY
response, commits Lt + a + 1 and makes b the next input. Commits are cut short
so that GENERATED (which counts the first token generated from the prompt
too) never exceeds MAX_TOKENS and no token after an EOS (when
enabled) is committed. The run ends, with IRQ bit 0, when either limit is
reached or STOP was written and the steps in flight have retired.

The draft's valid length is kept in a register. Only a retired draft step
raises it, to the end of its inputs, and a verify that rejects a draft token,
whose b differs from the draft's next token, or whose commit is cut short by
MAX_TOKENS or EOS clamps it to the new Lt. A switch of draft program sets the
draft's window floor F to max(0, Lt - W) and its valid length to F. The draft
catches up from its valid length.

In adaptive parallel mode the ACCEPTED, REJECTED and SQUASHES counts depend
on the timing of the two contexts, while the token stream does not.

Mode, draft program and rotation settings are read at step launch, so a
change takes effect at the next step of each context. The draft depth k is
read when a draft round starts with its first draft step, so a change takes
effect at the next round. In adaptive parallel mode the next round starts
with the step at Lt + k + 1, while the current round is still being
verified.

The window floor applies to switches during a run. A program that is loaded
before START is the run's own program: the draft starts with F = 0 and its
KV_SEED_LEN whatever bank its first launch switches to. C in W = C - 16 is
the draft's KV capacity that the switch launch runs with, so a KV_CAP_LOG2
armed together with the program counts.

Tree mode
~~~~~~~~~

Tree mode (RUN_CFG mode 3) drafts several branches per step and verifies them
all in one target step. It works with greedy and stochastic sampling alike,
and the committed stream is the same as in every other mode.

A tree has a root, node 0, which is the target's next input c, and 1 to 7
draft nodes given by TREE_SHAPE: a node count n and the parent of each node i
(1 to n), with parent(i) < i and at most four children per node. The children
of a node are ranked by index, so its lowest-numbered child carries the
draft's best proposal, the next child the second best, and so on. Node 1 is
always the root's first child. The nodes 1 to k0 with parent(j) = j - 1 form
the main chain, and a shape whose n nodes are all on the main chain commits
the same stream, with the same ACCEPTED and REJECTED counts, as sequential
mode at depth n. Its draft steps differ, because each tree's level-0 step
recomputes the accepted path. The depth of node i is the
number of edges from the root.

A tree starts with its level-0 step and ends when its verify retires.
Catch-up steps before the level-0 step are not part of the tree.
Mode, TREE_SHAPE and the draft program are read when a tree starts and held
until it ends, so a change written during a tree takes effect at the next
one.

The draft builds the tree level by level:

* The level-0 step is a chain step over the committed tokens past the draft's
  valid length followed by the root. When more than seven committed tokens
  are behind, ordinary catch-up steps of eight run first. The result of the
  root's lane gives the root's children.
* The level-j step (j from 1) takes the nodes at depth j that have children,
  in index order, and its lanes' results give their children. A tree of
  height h therefore takes h draft steps.
* The draft's argmax keeps the best four entries of each lane, largest first
  and on a tie the lower channel index first, of the logits in greedy mode and
  of the race keys in stochastic mode. A node with b children gets the ranks 0
  to b - 1 in index order. A channel whose logit is a NaN never takes a rank,
  and any other channel, -inf included, takes a rank that is still empty. A
  rank that stays empty reads as channel 0, so the ranks are distinct tokens
  whenever at least four logits of the lane are not NaN.

The target then verifies the tree in one step whose lanes are the pending
tokens (below), the root and the nodes 1 to n in index order. With T(x) the
target's token at node x (its argmax, or its sample), the controller walks
from the root. At node x the lowest-numbered child whose token equals T(x) is
accepted, and the walk stops at a node where no child matches. The accepted
path n1 .. na is appended to the history after c, followed by the bonus b =
T(na), or T(root) when a = 0, which becomes the next input. ACCEPTED counts a
and REJECTED n - a, with n the node count of the verified tree after
trimming. A commit cut short by MAX_TOKENS or EOS keeps the first tokens of
the path and bonus as in the other modes.

Entries are never moved. The root and main-chain nodes sit at slots equal to
their positions, so the target's KV length becomes root + 1 + m, where m is
the number of path nodes on the main chain (the path's prefix along it) and
root is the root's position. The r = a - m accepted tokens off the main chain
are pending: they are committed, are in the history, but have no KV entry yet.
When a commit is cut short to its first t tokens, the last kept token is the
next input as usual and the KV length is root + 1 + min(m, t - 1).
COMMITTED and the target's KV_LEN show the KV length, and the history holds
COMMITTED + r + 1 entries. r is at most 6.

Pending tokens are target state in every mode. Every target step, whatever
the mode, leads with the pending tokens at positions Lt to Lt + r - 1 and then
c at Lt + r, and their K and V are written at slots equal to their positions.
The results of the pending lanes are not used. After such a step r is zero
unless it was a tree verify. The drafts that the next target step carries are
capped at 7 - r: a chain round drafts min(k, 7 - r) tokens, and a tree keeps
only the nodes numbered at most 7 - r, which is always a legal tree.

The draft's own tree entries are never reused. A tree starts from the root, so
a draft chain above it is dropped when the level-0 step is planned, and a
valid length above the root is set to the root's position. The level-0 step
sets the draft's valid length to root + 1 when it retires, and level steps
from level 1 on do not advance it. Unless the draft is aborted, the valid
length is still root + 1 after the verify commits, whatever mode comes next,
because the commit places the next input at root + 1 or above. A program
switch that waited for the tree then sets it to F with its catch-up. A draft
abort or park at any point of a tree, its verify included, leaves the valid
length at most at the root's position, as every draft abort does. So does a
tree that is lost by a failed history read of its level-0 step, or dropped by
the commit of a target step that ran while the draft was down. The next
level-0 step recomputes the accepted path as catch-up tokens.

A change of mode requests no squash. Sequential mode verifies the drafts
already made, and tree mode drops them when its level-0 step is planned.
Leaving tree mode by a host write, by a faulted or parked draft or by a draft
program switch keeps the pending tokens, and the draft catches up from its
valid length by the usual rule. A tree in
progress when the draft faults or is parked is dropped. A fault or abort in a
draft level step relaunches the draft from its committed state and rebuilds
the tree from level 0, whose new level-0 step computes the root again. A fault
in the verify relaunches the verify with the same tree, which the controller
keeps until the verify retires. Tree mode has no rejection squash, so the
restart target applies to the squashes of the other modes unchanged.

Step region
~~~~~~~~~~~

Every step carries a region that gives the position of each lane and what
each lane may see of the slots it appends. The appends themselves do not
change: a step of n lanes at position P (its first slot) writes its lanes' K
and V at slots P to P + n - 1. The region has a base slot B, the positions
``B + lane_offset[i]`` of the lanes, the positions ``B + slot_offset[j]`` of
the region slots B to B + 7, and an 8 x 8 visibility matrix of lanes by
region slots. A slot below B holds the position equal to its slot number.

* Lane i at position p sees the slots s below B with ``max(F, p - W + 1) <=
  s``, and the region slot B + j (below P + n) exactly where
  ``visible[i][j]`` is set, which is the lane's own slot and the slots of its
  ancestors.
* GATHER by position reads the table row of each lane's position.
* KVLOAD streams the slots ``[max(F, p_min - W + 1), P + n)``, with p_min the
  lowest lane position, and MATMUL and SOFTMAX take that window length. It
  spans at most C - 9 slots.
* SOFTMAX keeps its partial sums by the position of each row and never adds
  two rows of one position to each other (see :doc:`numerics`).
* In stochastic mode lane i samples history entry ``p_i + 1``, with p_i its
  position.

A chain step, which is every step outside tree mode and the level-0 step, has
B = P, both offsets equal to the index and visible[i][j] set for j <= i, which
is the window rule of the other modes. The tree steps have these regions:

* Target verify: B = P = Lt, the pending lanes and the root at consecutive
  positions (lane offsets 0 to r), node i at slot root + i with position root
  + depth(i). Each pending lane and the root see the lanes before them, and
  node i sees the pending lanes, the root, its ancestors and itself.
* Draft level-j step (j from 1): B is the root's slot. The root's position is
  B, and each level's nodes take the slots after the previous level's, so the
  level-1 nodes with children sit at B + 1 onwards. Lane i is a node at depth
  j and sees the root, the slots of its ancestors and its own slot.

Sampling
~~~~~~~~

The run settings SAMPLE_CTRL, SAMPLE_SEED and SAMPLE_INV_TEMP select how
tokens are chosen. With the enable clear every token is the argmax of its
logits, as described above. With it set every argmax of both contexts, the
target's and the draft's, samples its token from softmax(x / T) by a Gumbel
race whose noise depends only on the seed, the history entry of the sampled
token and the channel. :doc:`numerics` defines the race bit for bit under
"Sampling".

Nothing else changes. Verification, the bonus token, squashes, rollback, the
keep rule of adaptive parallel mode and restarts work on the sampled tokens
exactly as on greedy ones. Because the draft that proposes an entry and the
target that verifies it use the same noise, a draft token is accepted exactly
when it equals the target's sample, and the committed stream is the stream of
target-only sampling with the same settings in every mode. The stream depends
on the seed, so a run repeated with the same settings, prompt and program
commits the same tokens.

The settings are written only while no run is active (SLVERR otherwise), so
they hold for a whole run. Reads are answered OKAY at any time and return the
value last written, or the reset value: enable clear, seed 0 and 1/T = 1.0.

Squash and abort
~~~~~~~~~~~~~~~~

A squash or abort of context c proceeds in this order:

1. Fetch stops, every unissued instruction of c is dropped and c's epoch is
   incremented. A squash whose step has already retired its END is answered
   by that END. The epoch is then not incremented, and SQUASHES still counts
   it.
2. Engines abort c's instruction at their next safe point and report idle.
3. The DMA drops c's unissued bursts, sends the write data of c's started
   write bursts and waits for their responses. A history write of the
   target's commit in flight counts as a write of the target in steps 3 and 6.
4. Read data, completions and errors with the old epoch are dropped as they
   arrive. Read data that arrived before step 1 and has not been written to
   a buffer yet is dropped too, except a word that the DMA had already
   offered to the scratchpad, which is written.
5. When c has no write outstanding, no engine busy for it and no read data of
   it waiting to be written, its counters and ring pointers are cleared and
   the squash is done.
6. The speculation controller sets the context's length to its valid length
   and launches the restarted step. After a squash by the speculation
   controller, the restarted step's first queue instruction issues within 100
   cycles of the last write response of step 3, or of step 1 when no write
   was outstanding, plus one cycle for each fetch-stage instruction before the
   first queue instruction. A relaunch after a fault or a host abort may first
   wait for the target (sequential mode) and re-read its tokens from the token
   history, and has no such bound.

A squash and an abort of the same context that meet are merged into one.
Only the speculation controller launches steps.

Faults
~~~~~~

A fault of context c records the cause, epoch and address in c's FAULT_INFO
and FAULT_ADDR, sets IRQ bit 1 + c and aborts c. After the abort the
controller relaunches c from its committed state while RETRY_BUDGET allows,
and otherwise parks c (IRQ bit 3 + c). An abort uses one retry when any fault
started it or was merged into it, however many there were. A host abort
records cause 13 and sets IRQ bit 1 + c as a fault does, but uses no retry, so
an abort that holds no fault relaunches c whatever RETRY_BUDGET is. A parked
or faulted draft leaves the run in target-only mode, so tokens keep coming. A
faulted target stops token output until its relaunch, and a parked target
leaves the run active, with no tokens, until the host writes STOP.

The causes are these, with the rules of causes 1 to 6 in `Legality`_ and of 7
and 8 in `Command model`_:

.. list-table::
   :header-rows: 1

   * - Cause
     - Meaning
     - FAULT_ADDR
   * - 1
     - illegal opcode
     - index of the instruction
   * - 2
     - illegal mask
     - index of the instruction
   * - 3
     - illegal operand
     - index of the instruction
   * - 4
     - TB window
     - index of the instruction
   * - 5
     - loop nesting
     - index of the instruction
   * - 6
     - program end
     - index of the instruction
   * - 7
     - counter overflow
     - index of the completing instruction
   * - 8
     - counter non-zero at END
     - index of END
   * - 9
     - watchdog
     - zero
   * - 10
     - SLVERR on a data burst or on the third token-history read in a row,
       or any error on a program load (see `Program banks`_)
     - address of the burst, PROG_BASE for a program load
   * - 11
     - DECERR on a data burst or on the third token-history read in a row
     - address of the burst
   * - 12
     - error on the token-history write of a target commit
     - address of the burst
   * - 13
     - host abort (CTX_ABORT)
     - zero

A token-history read that returns an error is issued again at most twice in a
row for the same step. The third error in a row faults the context that reads,
with cause 10 for SLVERR and 11 for DECERR and FAULT_ADDR the address of the
failed burst (the first when both bursts of an access fail). A read answered
OKAY, a launch, a squash or an abort of the context, or START begins the count
again. The reads that the draft's history window makes ahead of a draft model
switch keep a count of their own in the same way, which a launch does not
restart, and their third error in a row faults the draft. The window then
reads nothing until the draft's abort has ended. A parked context makes no
token-history read until the next START.
A failed history write faults the target with cause 12, so its step runs
again from the previous commit. The watchdog of a context counts cycles in
which it has work queued or issued but neither issues nor completes anything,
and faults the context when the count reaches WDOG_LIMIT.

A fault that meets a squash or abort of its context carries the old epoch and
is dropped like every old-epoch error, so it records nothing and aborts
nothing. SQUASH_FAULTS of the context counts these dropped faults. Every
error response to a data read or write of the context, and every fault of the
scheduler, the DMA or the decompressor, that arrives with an old epoch adds
one. A burst counts once, however many of its beats carry the error. For
example, a draft read that is answered with SLVERR after a rejection squash of
its step adds one to the draft's SQUASH_FAULTS and leaves its FAULT_INFO alone.
Unlike the performance counters the count goes on while no run is active or
PERF_CTRL bit 1 (freeze) is set, because a dropped error can still arrive after
the run has ended.

Meeting points
--------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests that meet
     - Outcome
   * - scratchpad word
     - two engines in one cycle
     - each bank grants one lane per cycle; the order of unordered engines is
       free and set by the program's counters
   * - counter ``cnt[p][q]``
     - an issue decrement and a completion increment in one cycle
     - both apply (net unchanged)
   * - counters of context c
     - a completion with an old epoch and the clear at squash done
     - the old-epoch completion is dropped
   * - shadow register
     - host write while pending
     - SLVERR, no change
   * - ARM and a step start in one cycle
     - 
     - the arm is taken at the step start only if it was pending before that
       cycle, otherwise at the next one
   * - IRQ_STATUS bit
     - host clear and a new event in one cycle
     - the bit stays set
   * - KV ring slot
     - append of a step and a window read of the same step
     - the append is ordered before the read by the program's ST to LD counter
       and store completion
   * - AXI IDs
     - two outstanding bursts
     - never share an ID
   * - squash and fault of one context
     - in one cycle or during the squash
     - one abort. The fault belongs to the squashed epoch, so it is dropped
       like every old-epoch error and counted in SQUASH_FAULTS
