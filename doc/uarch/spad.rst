Scratchpad
==========

The scratchpad (``fn_spad``) holds the TB, the WB and the KVB in 80 banks of
single-port RAM, and connects them to the 21 client lanes of ``spad_lane_e``.
Words of 32 bytes are interleaved across the banks of each region on their low
address bits, so a lane that walks consecutive words visits every bank in
turn. Each bank grants one lane per cycle, and a lane asks one bank per cycle.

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

Arbitration
-----------

A bank's request vector is every lane whose address falls in it. In the WB and
KVB the DMA write lanes win (lane 0 before lane 1), because DMA read data has
nowhere to wait, and the other lanes share what is left in round-robin order.
In the TB all 21 lanes are served round robin. ``req_ready_o`` of a lane is its
grant in the same cycle, so a lane holds its request until it sees ready.

Nine lanes write (the two DMA write lanes, the two draft write lanes, the
tensor output, two vector writes and two rotation writes) and the other twelve
read. Writes take whole words and get no response.

Read responses
--------------

A read granted in cycle t returns in cycle t + 2 on ``rsp_valid_o`` of its
lane: the bank is read at the end of cycle t and the word is registered into
the lane's response in cycle t + 1. Every lane therefore gets its answers in
request order, at a fixed distance, and has to take them, so a lane asks only
for reads it has room for.

Two lanes that touch the same word in one cycle are not ordered by the
scratchpad, and a write and a read of one word in the same cycle cannot occur
because a bank grants one lane.

Checks
------

An access to an address at or above 0xE000 fails an assertion, as does a
write on a read lane or a read on a write lane. Each bank checks that at most
one lane is granted and that a requested bank grants someone.

Verification
------------

The scratchpad is tested inside the DMA testbench (see :doc:`dma`). All DMA
data passes through it, the ring consumers read the WB and KVB behind the DMA
writes on six lanes, a checker lane reads back every TB word of the loads, a
write lane fills the sources of the stores, and three more lanes read and write
at random at a quarter of the cycles. The WB stream test runs the DMA write
lanes against four consumer lanes and a random reader in the same banks.
