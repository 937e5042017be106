Sampling
--------

When SAMPLE_CTRL enables stochastic mode, the argmax of every token lane of
both contexts becomes a Gumbel race. Lane i of a step samples the token of
history entry q = p_i + 1, where p_i = B + lane_offset[i] is the lane's
position in the step region (B is the region's base). In a chain step p_i is
P + i. Its result is the channel v with the greatest key::

   key(q, v) = x(v) * (1/T) + G(q, v)

where x(v) is the lane's logit of channel v, 1/T is SAMPLE_INV_TEMP and
G(q, v) = -ln(-ln u) is Gumbel noise drawn from the 64-bit seed, q and v
alone. Picking the greatest key is a draw from softmax(x / T). Because the
noise does not depend on the step, every lane at position q - 1 races with the
same noise, whichever step it is in: the draft lane that proposes entry q and
the verify lane that checks it, and in a tree the sibling and cousin nodes
that share a depth. A draft token is then accepted exactly when it equals the
target's sample, and the speculative stream equals the stream of target-only
sampling with the same seed and temperature.

The race is computed exactly as follows. With the enable off none of this
applies, and the argmax is the greedy one.

Generator
~~~~~~~~~

The noise words come from Threefry-2x32 with 20 rounds (threefry2x32_20 of
Random123). All arithmetic is modulo 2^32. The key words are k0 = SEED bits
31:0 (SAMPLE_SEED_LO), k1 = SEED bits 63:32 (SAMPLE_SEED_HI) and
k2 = 0x1BD11BDA xor k0 xor k1. For the counter (c0, c1)::

   x0 = c0 + k0
   x1 = c1 + k1
   for r = 0 to 19:
      x0 = x0 + x1
      x1 = rotl(x1, R[r mod 8]) xor x0
      if r mod 4 = 3, with s = (r + 1) / 4:
         x0 = x0 + k[s mod 3]
         x1 = x1 + k[(s + 1) mod 3] + s

with R = 13, 15, 26, 6, 17, 29, 16, 24. The output is (x0, x1). Known
answers of Random123:

.. list-table::
   :header-rows: 1

   * - Counter (c0, c1)
     - Key (k0, k1)
     - Output (x0, x1)
   * - 0, 0
     - 0, 0
     - 0x6B200159, 0x99BA4EFE
   * - 0xFFFFFFFF, 0xFFFFFFFF
     - 0xFFFFFFFF, 0xFFFFFFFF
     - 0x1CB996FC, 0xBB002BE7
   * - 0x243F6A88, 0x85A308D3
     - 0x13198A2E, 0x03707344
     - 0xC4923A9C, 0x483DF7A0

One evaluation serves two consecutive entries of one channel. With q taken
modulo 2^32, the counter of (q, v) is c0 = v and c1 = floor(q / 2), and the
noise word w is x0 when q is even and x1 when q is odd. For example, with the
seed 0x0123456789ABCDEF, entry 102 of channel 7 uses the counter (7, 51),
which gives (0x00CA8978, 0x1ED40309), so w = 0x00CA8978, and entry 101 of the
same channel takes x1 = 0x6F8FEB76 of the counter (7, 50).

A beat carries one channel for eight lanes. A lane offset is 0 to 7, so the
entries of all lanes lie in the eight consecutive entries q0 = B + 1 to q0 +
7. These fall into four counters when q0 is even and five when it is odd, so
the hardware runs five evaluations per beat and each lane takes the word of
its own entry. Lanes at one position take the same word. For example, a verify
whose lanes have the offsets 0, 1, 1, 1, 2, 2, 3, 4 at B = 100 samples the
entries 101, 102, 102, 102, 103, 103, 104 and 105, and the words of 106 to 108
go unused. Pairing the entries of one position across two channels would need
four evaluations, but a beat holds only one channel, and nothing in the drain
order pairs channels.

Noise
~~~~~

G is computed from w in integers. The notation is that of "Table functions"
in the vector unit's numerics: ``a >> k`` is floor(a / 2^k), also for a
negative a, and rhu(v) = floor(v + 1/2). ``lead(a)`` is the index of the
leading one of a positive integer a, floor(log2 a). Every intermediate value
fits in a signed 64-bit integer.

Both halves of the word start from the odd integer m below, which stands for
u = m 2^-33 when w < 2^31 and for t = 1 - u = m 2^-33 otherwise (u = (w +
1/2) 2^-32 in both cases, so t is exact). L is -ln(m 2^-33) at 2^-30::

   s  = w                  if w < 2^31
   s  = 2^31 - 1 - (w - 2^31)   otherwise (the bitwise complement of w, bit 31 dropped)
   m  = 2 s + 1                                  (1 to 2^32 - 1)
   e  = lead(m)                                  (0 to 31)
   f  = m x 2^(31 - e) - 2^31                    (31-bit fraction of m)
   L  = (33 - e) x LN2 - seg(f >> 23, (f mod 2^23) - 2^22)

For w < 2^31, y = -ln u is L itself and G = -ln y::

   b  = lead(L)                                  (29 to 34)
   g  = (L x 2^(31 - b)) mod 2^31                if b <= 31
   g  = (L >> (b - 31)) mod 2^31                 otherwise
   G  = -((b - 30) x LN2 + seg(g >> 23, (g mod 2^23) - 2^22))

For w >= 2^31, ln y = ln t + H(t) with H(t) = ln(-ln(1 - t) / t), so G = L -
H(t), and H keeps the relative accuracy of y as u approaches 1, where the race
winners come from::

   d  = ((m mod 2^25) - 2^24) >> 2
   G  = L - seg(256 + (m >> 25), d)

The segment function evaluates row i of the table NOISE at the signed offset
d from the middle of its segment, in units of 2^-31 (|d| <= 2^22)::

   seg(i, d):
      t1 = C1[i] + ((C2[i] x (d >> 9)) >> 14)      (at 2^-20, 0 < t1 < 2^20)
      return C0[i] + (((t1 >> 2) x (d >> 4)) >> 15)  (at 2^-30)

The operands of the two products are 13 x 14 and 18 x 19 bits, signed where
d is. LN2 = rhu(ln 2 x 2^30) = 744,261,118.

G is a signed integer of 36 bits that stands for G x 2^-30, between -3.13 and
22.88. It becomes an FP32 value by rounding G x 2^-30 to nearest even, and a G
of 0 gives +0. Every other result is a normal number.

.. list-table:: Table NOISE, 384 rows
   :header-rows: 1

   * - Rows
     - Function and segment middle a
     - C0, 30 bits unsigned
     - C1, 20 bits unsigned
     - C2, 13 bits signed
   * - i = 0 to 255
     - ln(1 + a), a = (i + 1/2) / 256
     - rhu(2^30 log1p(a))
     - rhu(2^20 / (1 + a))
     - rhu(2^12 x (-0.5 / ((1 + a)(1 + a))))
   * - i = 256 to 383
     - H(a), a = (i - 256 + 1/2) / 256, l = -log1p(-a), p = 1 / (1 - a)
     - rhu(2^30 (ln l - ln a))
     - rhu(2^20 (p / l - 1 / a))
     - rhu(2^12 x 0.5 (p p / l - (p / l)(p / l) + 1 / (a a)))

The coefficients are the Taylor terms of degree 0, 1 and 2 at a. Each formula
is evaluated in float64 in the order written and then rounded. None of the
scaled values is within 2.9 x 10^-5 of a tie, so any correct float64 evaluation
gives the same integers. Check values:

.. list-table::
   :header-rows: 1

   * - Rows
     - First row (C0, C1, C2)
     - Last row
     - Sums of C0, C1, C2
   * - 0 to 255
     - 2,095,107, 1,046,532, -2,040
     - 743,212,030, 524,801, -513
     - 106,183,872,824, 186,065,156, -262,135
   * - 256 to 383
     - 1,049,430, 525,143, 856
     - 348,867,022, 925,449, 2,939
     - 20,325,323,901, 87,680,044, 202,051

Examples of the whole noise function:

.. list-table::
   :header-rows: 1

   * - w
     - G (integer)
     - FP32
   * - 0x00000000
     - -3,360,806,148
     - 0xC04851D5 (-3.1299946)
   * - 0x7FFFFFFF
     - 393,540,251
     - 0x3EBBA795
   * - 0x80000000
     - 393,540,277
     - 0x3EBBA796
   * - 0xFFFFFFFF
     - 24,560,616,885
     - 0x41B6FDA9 (22.873857)

Against -ln(-ln u) in float64 (with -ln u taken as -log1p(-t) for w >=
2^31), the FP32 value of G is within 2^-20 for every one of the 2^32 words.
The largest error is 9.44 x 10^-7 (2^-20.01, at w = 0xFFFFFF87), where G is
near 22.8 and the FP32 rounding alone allows 2^-20. The integer G is within
3.34 x 10^-8 (2^-24.8, at w = 0xAF0038C0). ``make sample-scan`` measured
both over every word, and it fails if the FP32 error exceeds the required
2^-18 or the generator misses a known answer.

Race
~~~~

For each beat the lane's logit x is multiplied by SAMPLE_INV_TEMP with the
FP32 multiply and the FP32 value of G is added with the FP32 add, both of
"Number formats and basic operations" (round to nearest even, subnormals read
and flushed as zero)::

   p   = x * INV_TEMP                              (FP32 multiply)
   key = p + fp32(G(q, v))                         (FP32 add)

The keys then meet as the logits do in greedy mode. A key is compared by the
compare unit's order, so +0 and -0 are equal, and a NaN key is skipped. Since
SAMPLE_INV_TEMP is a positive normal number and G is finite, a key is NaN
exactly when its logit is NaN, and an infinite logit gives an infinite key of
its sign. The greatest key wins, and of equal keys the lower channel, so the
result does not depend on the order of the beats. A lane that saw only NaN
keys hands over channel 0. Each context keeps its own state, so a race never
compares keys of the two contexts.

The argmax keeps the four best keys of each lane in the same order, and in
tree mode a draft node with b children takes the ranks 0 to b - 1. The ranks
come from the same keys as rank 0, so the children of a node are the first b
channels of one Gumbel race at the children's position.
