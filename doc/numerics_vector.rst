Vector unit
-----------

A VECTOR instruction applies one function to K channel rows, where K is the
resolved ``length`` operand. Every function computes all eight token lanes,
including lanes at or above the step's token count, so the whole output is
defined. Steps are written below for one channel c and one token lane t, and
each line is one FP32 add or multiply under the basic rules, unless it is
marked exact. Addition and multiplication are commutative under these rules,
so only the grouping written matters.

Operands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Function
     - ``src_a``
     - ``src_b``
     - ``dest``
     - ``imm``
   * - RMSNORM (``VecRmsNorm``)
     - x, FP32 rows
     - gamma, FP32 vector
     - FP32 rows
     - epsilon (FP32)
   * - ROPE (``VecRope``)
     - x, FP32 rows
     - cos and sin rows, FP32
     - FP32 rows
     - head_dim (integer)
   * - SWIGLU (``VecSwiglu``)
     - gate g, FP32 rows
     - up u, FP32 rows
     - FP32 rows
     - unused
   * - SOFTMAX (``VecSoftmax``)
     - scores, FP32 rows
     - unused
     - FP32 rows
     - scale (FP32)
   * - ADD (``VecAdd``)
     - a, FP32 rows
     - b, FP32 rows
     - FP32 rows
     - unused
   * - QUANTIZE (``VecQuantize``)
     - x, FP32 rows
     - unused
     - INT8 rows, then the scale word
     - unused
   * - REQUANT (``VecRequant``)
     - x, FP32 rows
     - unused
     - INT8 rows
     - multiplier (FP32)
   * - TOFP16 (``VecToFp16``)
     - FP32 rows
     - unused
     - FP16 rows
     - unused
   * - TOFP32 (``VecToFp32``)
     - FP16 rows
     - unused
     - FP32 rows
     - unused
   * - TRANSPOSE (``VecTranspose``)
     - token or channel rows
     - unused
     - channel or token rows
     - bit 0 direction
   * - COPY (``VecCopy``)
     - rows of ``elem``
     - unused
     - rows of ``elem``
     - unused
   * - SCALE (``VecScale``)
     - x, FP32 rows
     - unused
     - FP32 rows
     - factor (FP32)

``elem`` is used by TRANSPOSE and COPY only. Channel row c of an FP32 matrix
at address A is word A + c. For FP16 it is bytes 16 (c mod 2) onwards of word
A + c/2, and for INT8 bytes 8 (c mod 4) onwards of word A + c/4 (integer
division). The output occupies exactly the words that hold rows 0 to K - 1,
and the rows of the last word at or above K are written as zero. ``dest`` may
equal ``src_a`` for the functions whose input and output are both FP32 rows.
Any other overlap of output and input gives unspecified results.

Basic steps
~~~~~~~~~~~

``int8(v)`` is the FP32 to INT8 conversion (round half to even, saturation to
[-127, 127], NaN to 0), ``fp16(v)`` the FP32 to FP16 conversion and
``fp32(h)`` the exact FP16 to FP32 conversion, all as defined above for the
shared units. ``neg(v)`` flips the sign bit and ``abs(v)`` clears it, both
exactly. ``2^k`` scaling by an integer k is exact, and its result becomes a
zero of the same sign when below 2^-126 and an infinity at 2^128 or more.

``max`` uses a total order, so its result does not depend on the order of
its inputs. A subnormal input is first read as a zero of its sign. The key of
a value with sign bit 0 is its bit pattern with bit 31 set, and the key of a
value with sign bit 1 is its inverted bit pattern. The larger key wins, so
-0 is below +0 and a NaN with sign bit 0 is above +inf.

Reductions
~~~~~~~~~~

A reduction over rows keeps 16 partial sums per token lane, numbered 0 to 15,
each starting at +0. The value of row c goes into partial ``j = c mod 16`` by
``p[j] = p[j] + v``, in increasing c. SOFTMAX uses the absolute position
instead of c (see below). The 16 partials are then combined in this order::

   p[i] = p[i] + p[i + 8]     for i = 0 to 7
   p[i] = p[i] + p[i + 4]     for i = 0 to 3
   p[i] = p[i] + p[i + 2]     for i = 0 to 1
   S    = p[0] + p[1]

Maxima need no partial order because ``max`` is order-free.

Table functions
~~~~~~~~~~~~~~~

Exp, reciprocal and reciprocal square root are a table lookup followed by a
short polynomial. Each table entry is the float64 value named below rounded
to FP32 with round to nearest even. The special cases are tested first, in
the order listed, and a subnormal input is read as a zero of its sign.

For a normal input x we write x = (-1)^s 2^E m with 1 <= m < 2, and ``m`` for
the FP32 value with sign 0, exponent field 127 and the mantissa field of x
(exact). The mantissa field has bits 22 to 0.

The coefficients in hexadecimal FP32 are:

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Hex
   * - ONE
     - 1.0
     - 0x3F800000
   * - HALF
     - 0.5
     - 0x3F000000
   * - R2
     - 0.375
     - 0x3EC00000
   * - R3
     - 0.3125
     - 0x3EA00000
   * - SIXTH
     - 1/6
     - 0x3E2AAAAB
   * - INV_LN2_64
     - 64 / ln 2
     - 0x42B8AA3B
   * - SHIFTER
     - 1.5 x 2^23
     - 0x4B400000
   * - LN2_64_HI
     - ln 2 / 64 cut to 10 significant bits
     - 0x3C314000
   * - LN2_64_LO
     - ln 2 / 64 - LN2_64_HI
     - 0x37485FDF
   * - EXP_HIGH
     - 89.0
     - 0x42B20000
   * - INV_127
     - 1/127
     - 0x3C010204

Reciprocal ``rcp(x)``
  Specials: NaN gives the canonical NaN, a zero gives an infinity of its
  sign, an infinity gives a zero of its sign. Otherwise the index is
  i = mantissa bits 22 to 16 (128 entries) and entry
  ``RCP[i] = 1 / (1 + (2i + 1) / 256)``. Then::

     r0 = RCP[i]
     e  = m * r0
     d  = ONE + neg(e)
     q  = d + ONE
     q  = q * d
     q  = q + ONE
     q  = q * d
     y  = r0 * q
     y  = r0 + y
     result = (-1)^s (y scaled by 2^-E)

Reciprocal square root ``rsqrt(x)``
  Specials: NaN gives the canonical NaN, a zero of either sign gives +inf,
  any other negative value gives the canonical NaN, and +inf gives +0.
  Otherwise let b = E mod 2 (0 or 1) and ``m2`` be the FP32 value with
  exponent field 127 + b and the mantissa field of x, so m2 = 2^b m (exact).
  The index is i = 64 b + mantissa bits 22 to 17 (128 entries) and entry
  ``RSQRT[i] = 1 / sqrt(2^b (1 + (2j + 1) / 128))`` with j = i mod 64. Then::

     r0 = RSQRT[i]
     a  = m2 * r0
     a  = a * r0
     d  = ONE + neg(a)
     q  = d * R3
     q  = q + R2
     q  = q * d
     q  = q + HALF
     q  = q * d
     y  = r0 * q
     y  = r0 + y
     result = y scaled by 2^-((E - b) / 2)

Exponential ``exp(x)``
  Specials: NaN gives the canonical NaN, x >= EXP_HIGH (+inf included) gives
  +inf, and x <= -EXP_HIGH (-inf included) gives +0. Otherwise::

     t  = x * INV_LN2_64
     a  = t + SHIFTER
     nf = a + neg(SHIFTER)            (an integer n, exact)
     h  = nf * LN2_64_HI              (exact)
     r  = x + neg(h)
     l  = nf * LN2_64_LO
     r  = r + neg(l)
     q  = r * SIXTH
     q  = q + HALF
     q  = q * r
     q  = q + ONE
     q  = q * r
     y  = EXP[n mod 64] * q
     y  = EXP[n mod 64] + y
     result = y scaled by 2^floor(n / 64)

  The table has 64 entries, ``EXP[j] = 2^(j / 64)``.

For every input whose exact result is a normal FP32 value, each of the three
functions is within a relative error of 2^-22 of the float64 result. The
testbench checks this bound at every evaluation.

RMSNORM
~~~~~~~

gamma is a vector of K FP32 values, eight to a word, with gamma[c] in lane c
mod 8 of word ``src_b + c/8``. For each token lane::

   v      = x[c] * x[c]                 for every c, into partial c mod 16
   S      = the combined partials
   kinv   = rcp(K)                      (K converted to FP32 exactly)
   ms     = S * kinv
   ms     = ms + epsilon
   r      = rsqrt(ms)
   y[c]   = x[c] * r
   y[c]   = y[c] * gamma[c]

ROPE
~~~~

Channel pairs (2i, 2i + 1) are rotated inside each head of ``head_dim``
channels, with ``head_dim`` in ``imm`` a power of two from 2 to 256 and K a
multiple of 2. Channel c uses frequency ``f = (c mod head_dim) / 2``. The
``src_b`` block holds the cosine of frequency f as an FP32 row at word
``src_b + f`` and the sine at ``src_b + head_dim/2 + f``. A GATHER of a
table row per position, with the head_dim/2 cosines first, followed by a
TRANSPOSE of FP32 gives this block. For the pair (x0, x1) = (x[2i], x[2i+1])
with cos C and sin S::

   a        = x0 * C
   b        = x1 * S
   y[2i]    = a + neg(b)
   a        = x0 * S
   b        = x1 * C
   y[2i+1]  = a + b

SWIGLU
~~~~~~

::

   e    = exp(neg(g))
   d    = ONE + e
   s    = rcp(d)
   y    = g * s
   y    = y * u

SOFTMAX
~~~~~~~

The input is the score matrix of the step's attention window. Let P, n and F
be the step's position, token count and window floor, C the context's KV
capacity and W = C - 16. The window starts at ``s = max(F, P - W + 1)``,
evaluated as a signed number, and row r is position ``q = s + r``. Token lane
t is at position p = P + t and keeps the positions ``max(F, p - W + 1) <= q
<= p``. Every other row is masked for that lane. For each token lane::

   z[r]  = x[r] * scale                             for every row
   m     = max of z[r] over the kept rows, from -inf
   d     = z[r] + neg(m)                            kept rows
   e[r]  = exp(d) for kept rows, +0 for masked rows
   p[j]  = p[j] + e[r] with j = q mod 16, in increasing r
   S     = the combined partials
   rinv  = rcp(S)
   y[r]  = e[r] * rinv

Keying the partials to the absolute position q makes a token's result the
same bit for bit in whatever step it is processed, because the masked rows
only add +0. The output is FP32 rows. P.V needs INT8, so a program follows
with REQUANT, whose multiplier is the probability scale (for example 127.0).

ADD and SCALE
~~~~~~~~~~~~~

ADD gives ``y = a + b`` and SCALE gives ``y = x * factor``.

QUANTIZE
~~~~~~~~

Each token lane gets its own scale from its absolute maximum::

   amax  = max of abs(x[c]) over all c, from +0
   sc    = amax * INV_127
   h     = fp16(sc)
   inv   = rcp(fp32(h))
   w     = x[c] * inv
   q[c]  = int8(w)

The INT8 rows are followed by the scale word at ``dest + ceil(K/4)``, whose
low 16 bytes hold h of lanes 0 to 7 and whose high 16 bytes are zero. A
token whose values are all zero gets scale 0 and zeros, because 0 times
+inf is NaN, which converts to 0.

REQUANT, TOFP16, TOFP32
~~~~~~~~~~~~~~~~~~~~~~~

REQUANT gives ``q = int8(x * multiplier)``. TOFP16 gives ``fp16(x)`` and
TOFP32 gives ``fp32(h)``, where an FP16 NaN becomes the canonical FP32 NaN.

TRANSPOSE and COPY
~~~~~~~~~~~~~~~~~~

TRANSPOSE moves elements of ``elem`` type (INT8, FP16 or FP32) unchanged. A
token row holds the K elements of one token lane, element k at byte k times
the element size. It takes R = ceil(K x size / 32) words, and token row t
starts at word ``base + t R``. ``imm`` bit 0 set to 0 turns the token rows at
``src_a`` into K channel rows at ``dest``, and set to 1 turns channel rows at
``src_a`` into token rows at ``dest``. Bytes of a token row past element K -
1 are written as zero. COPY copies the words that hold K rows of ``elem``
unchanged.
