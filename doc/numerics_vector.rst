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

FP32 constants
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Hex
   * - ONE
     - 1.0
     - 0x3F800000
   * - EXP_HIGH
     - 89.0
     - 0x42B20000
   * - INV_127
     - 1/127
     - 0x3C010204

Table functions
~~~~~~~~~~~~~~~

Exp, reciprocal and reciprocal square root reduce the argument, look up a
table and evaluate a short polynomial on the reduced argument in fixed point,
with a single normalization and rounding at the end. Every step below is an
operation on signed integers of unlimited width and is exact, except where a
right shift drops bits. Every intermediate value fits in a signed 64-bit
integer, so a model may use int64 throughout.

* ``a >> k`` is floor(a / 2^k) for a signed integer a and k >= 0, which is
  the arithmetic right shift of the two's complement value. It rounds towards
  minus infinity, so ``-5 >> 1`` is -3. ``a << k`` is a x 2^k.
* ``a mod 64`` is the value in [0, 63], the six low bits of a two's
  complement a, so -1 mod 64 is 63.
* ``rhu(v)`` is floor(v + 1/2), the real v rounded to the nearest integer
  with halves up. Tables and constants are rhu of the exact real value of
  their formula. None of them is within 0.0009 of a tie, so evaluating the
  formulas in float64 and then rounding gives the same integers.

The special cases of each function are tested first, in the order listed, and
a subnormal input is read as a zero of its sign. For a normal input x we write
s for the sign bit, f for the exponent field, F for the mantissa field (bits
22 to 0), ``M = 2^23 + F`` and ``E = f - 127``, so that
abs(x) = M x 2^(E - 23).

Final rounding
  ``finish(Y, YF, k, s)`` turns the positive integer Y, which stands for the
  value Y x 2^(k - YF), into an FP32 value with sign bit s. Every function
  below hands it a Y with 2^(YF - 1) <= Y < 2^(YF + 1). ::

     if Y >= 2^YF:  q = YF - 23,  e = k
     else:          q = YF - 24,  e = k - 1
     mant = (Y + 2^(q - 1)) >> q              (round to 24 bits, halves up)
     if mant = 2^24:  mant = 2^23,  e = e + 1
     field = e + 127

  A field of 255 or more gives an infinity of sign s, and a field of 0 or
  less gives a zero of sign s (the flush, decided after the rounding).
  Otherwise the result has sign s, exponent field ``field`` and mantissa
  field ``mant - 2^23``.

Tables and constants
  All entries are unsigned integers.

  .. list-table::
     :header-rows: 1

     * - Name
       - Index
       - Entry
       - Width
       - Check values
     * - ``RCP[i]``
       - i = F bits 22 to 16, 0 to 127
       - rhu(2^17 / (257 + 2 i)), that is rhu(2^9 / (1 + (2 i + 1) / 256))
       - 9 bits
       - RCP[0] = 510, RCP[127] = 257, sum of all entries 45,426
     * - ``RSQRT[i]``
       - i = 64 b + j, with b = E mod 2 and j = F bits 22 to 17
       - rhu(2^10 / sqrt(2^b (129 + 2 j) / 128)), that is
         rhu(2^10 / sqrt(2^b (1 + (2 j + 1) / 128)))
       - 10 bits
       - RSQRT[0] = 1020, RSQRT[64] = 721, RSQRT[127] = 513, sum 92,684
     * - ``EXP[j]``
       - j = n mod 64, 0 to 63
       - rhu(2^30 x 2^(j / 64))
       - 31 bits
       - EXP[0] = 2^30 = 1,073,741,824, EXP[63] = 2,124,350,982, sum
         98,605,346,477

  .. list-table::
     :header-rows: 1

     * - Name
       - Value
       - Decimal
       - Hexadecimal
     * - ``INV_LN2``
       - rhu(2^29 x 64 / ln 2), 36 bits
       - 49,570,624,150
       - 0xB8AA3B296
     * - ``C1``
       - rhu(2^31 x ln 2 / 64), 25 bits
       - 23,258,160
       - 0x162E430
     * - ``C2``
       - rhu(2^28 x (ln 2 / 64)^2 / 2), 14 bits
       - 15,743
       - 0x3D7F
     * - ``C3``
       - rhu(2^27 x (ln 2 / 64)^3 / 6), 5 bits
       - 28
       - 0x1C

  ``rtl/vec/fn_vec_table_gen.py`` computes all of them with 60 significant
  digits and writes them to ``rtl/vec/fn_vec_table_pkg.sv``; run with
  ``--check`` it prints the check values above.

Reciprocal ``rcp(x)``
  Specials: NaN gives the canonical NaN, a zero gives an infinity of its
  sign, an infinity gives a zero of its sign. Otherwise::

     R0   = RCP[F >> 16]                       r0 = R0 / 2^9, about 1 / m
     D    = 2^32 - M R0                        d = D / 2^32 = 1 - m r0
     Q2   = (D >> 10) (D >> 10)                d^2, 44 fraction bits
     Q3   = (Q2 >> 18) (D >> 16)               d^3, 42 fraction bits
     S    = 2^30 + (D >> 2) + (Q2 >> 14) + (Q3 >> 12)
     Y    = R0 S                               39 fraction bits
     result = finish(Y, 39, -E, s)

  S / 2^30 is 1 + d + d^2 + d^3, the series of 1 / (1 - d), so Y / 2^39 is
  about r0 / (m r0) = 1 / m, abs(D) < 2^25 and 2^38 <= Y < 2^39. An input
  with abs(x) > 2^126 gives a zero of its sign through the flush of ``finish``,
  or 2^-126 of its sign where the rounding reaches it.

Reciprocal square root ``rsqrt(x)``
  Specials: NaN gives the canonical NaN, a zero of either sign gives +inf,
  any other negative value gives the canonical NaN, and +inf gives +0.
  Otherwise, with b = E mod 2 (0 or 1, also for negative E)::

     R0   = RSQRT[64 b + (F >> 17)]            r0 = R0 / 2^10
     D    = 2^43 - (M << b) R0 R0              d = D / 2^43 = 1 - 2^b m r0^2
     Q2   = (D >> 21) (D >> 21)                d^2, 44 fraction bits
     Q3   = (Q2 >> 18) (D >> 27)               d^3, 42 fraction bits
     S    = 2^30 + (D >> 14) + ((3 Q2) >> 17) + ((5 Q3) >> 16)
     Y    = R0 S                               40 fraction bits
     result = finish(Y, 40, -((E - b) >> 1), 0)

  S / 2^30 is 1 + d/2 + 3 d^2 / 8 + 5 d^3 / 16, the series of
  1 / sqrt(1 - d), so Y / 2^40 is about 1 / sqrt(2^b m), and abs(D) < 2^37.
  (E - b) is even, so the shift is an exact halving.

Exponential ``exp(x)``
  Specials: NaN gives the canonical NaN, x >= EXP_HIGH (+inf included) gives
  +inf, and x <= -EXP_HIGH (-inf included) gives +0. Every other input,
  zeros and subnormals included, takes the steps below, with M = 0 for a
  zero (or subnormal, read as zero) and E any value, since A is then 0::

     A    = (M INV_LN2) >> (28 - E)            abs(x) 64 / ln 2, 24 fraction bits
     T    = A if s = 0, else -A
     n    = (T + 2^23) >> 24                   nearest integer, halves up
     U    = T - (n << 24)                      -2^23 <= U < 2^23
     P    = ((U C1) >> 26)
          + (((U >> 8) (U >> 8) C2) >> 31)
          + (((U >> 14) (U >> 14) (U >> 14) C3) >> 28)
     Tj   = EXP[n mod 64]
     Y    = Tj + (((Tj >> 9) P) >> 20)         30 fraction bits
     result = finish(Y, 30, n >> 6, 0)

  This is the same reduction as before, exp(x) = 2^floor(n/64) x 2^((n mod
  64)/64) x exp(r) with n the integer nearest to 64 x / ln 2 and
  r = x - n ln 2 / 64, but n and r come from one exact fixed-point product
  instead of a chain of FP32 steps: u = U / 2^24 is r in units of ln 2 / 64,
  with abs(u) <= 1/2. P / 2^29 is exp(w) - 1 to third order in w = u ln 2 / 64,
  that is w + w^2 / 2 + w^3 / 6, and Y / 2^30 is 2^(j/64) exp(w). The shift
  28 - E is at least 22 because abs(x) < 89, and A is 0 when it is 60 or more,
  since M INV_LN2 < 2^60 (a C model must not shift an int64 by 64 or more).
  n lies in [-8218, 8218], Y in
  [2^29, 2^31), and inputs below about -87.34 flush to +0 through
  ``finish`` while inputs from about 88.72 up to 89 give +inf.

Accuracy
  The bounds compare each result with NumPy in float64 on the same input
  read as float64 (``np.exp(x)``, ``1 / x``, ``1 / np.sqrt(x)``). ulp(v) is
  2^(floor(log2 abs(v)) - 23) for the exact value v, so an error of e ulp is a
  relative error below e x 2^-23. They were measured over every FP32 input of
  each function with a bit-exact model of the steps above (a scratch model
  outside the repository, which also matched the RTL on 90,000 inputs).

  .. list-table::
     :header-rows: 1

     * - Function
       - Inputs
       - Result
     * - rcp
       - normal x with abs(x) <= 2^126 (exact result normal)
       - within 0.566 ulp, relative error below 6.18e-8 (2^-23.9)
     * - rcp
       - 2^126 < abs(x) < 2^128 (exact result below 2^-126)
       - a zero of the sign of x, or -2^-126 or 2^-126 where the rounded
         value reaches it; absolute error below 2^-126
     * - rcp
       - zeros, subnormals (read as zero), infinities, NaN
       - an infinity of the input's sign (for a subnormal the exact result
         is finite, above 2^126), a zero of the input's sign, the canonical
         NaN
     * - rsqrt
       - normal x > 0 (the exact result is always normal)
       - within 0.577 ulp, relative error below 6.22e-8 (2^-23.9)
     * - rsqrt
       - zeros and subnormals, x < 0, +inf, NaN
       - +inf (for a subnormal the exact result is finite, above 2^63),
         the canonical NaN, +0, the canonical NaN
     * - exp
       - -89 < x < 89 with exact result in [2^-126, 2^128); no input has
         its exact result between the largest finite FP32 value and 2^128
       - within 0.630 ulp, relative error below 6.69e-8 (2^-23.8)
     * - exp
       - -89 < x with exact result below 2^-126 (x below about -87.34)
       - +0 or 2^-126; absolute error below 2^-126
     * - exp
       - x <= -89, -inf
       - +0; the exact result is below 2^-128
     * - exp
       - exact result at least 2^128 (x above about 88.72), x >= 89, +inf
       - +inf
     * - exp
       - zeros and subnormals
       - 1.0 exactly (the exact result rounds to 1.0 as well)
     * - exp
       - NaN
       - the canonical NaN

  Every bound is tighter than the 2^-22 relative error of the previous
  definition, which chained FP32 operations, and every table function result
  with an exact normal value is within 2^-23 of it relatively. A model checks
  each evaluation against float64 with that 2^-23 bound.

Changes from the previous definition
  This section replaces the FP32 steps of exp, rcp and rsqrt, their FP32
  tables (RCP, RSQRT and EXP as FP32 values) and the FP32 coefficients HALF,
  R2, R3, SIXTH, INV_LN2_64, SHIFTER, LN2_64_HI and LN2_64_LO. The special
  cases, the table indices of rcp and rsqrt, EXP_HIGH, and every use of the
  three functions in the sections below are unchanged. The results differ
  from the previous definition in the last bit or two for many inputs.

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
capacity and W = C - 16. The step region (see "Step region" in the interface
specification) has the base B, lane offsets ``lo[i]``, slot offsets ``so[j]``
and the visibility ``v[i][j]``. Token lane t is at position
``p_t = B + lo[t]``, for all eight lanes, and ``p_min`` is the lowest p_t of
the lanes t < n. The window starts at ``s0 = max(F, p_min - W + 1)``,
evaluated as a signed number, and row r is slot ``s = s0 + r``. The rows have
these positions and are kept as follows:

* A slot s below B holds position s, and lane t keeps it when
  ``max(F, p_t - W + 1) <= s``.
* A region slot s = B + j (j from 0 to 7) holds position ``B + so[j]``, and
  lane t keeps it exactly when ``v[t][j]`` is set.
* A slot at B + 8 or above holds position s and is kept by no lane.

Every other row is masked for that lane. For each token lane::

   z[r]  = x[r] * scale                             for every row
   m     = max of z[r] over the kept rows, from -inf
   d     = z[r] + neg(m)                            kept rows
   e[r]  = exp(d) for kept rows, +0 for masked rows
   p[j]  = p[j] + e(q) with j = q mod 16, for each position q in increasing q
   S     = the combined partials
   rinv  = rcp(S)
   y[r]  = e[r] * rinv

The term ``e(q)`` of position q is e[r] of the row at position q that the lane
keeps, and +0 when it keeps none. Rows that share a position (the siblings
and cousins of a tree, which need not be adjacent in slot order) are selected
in this way and never added to each other. A region built by the rules of the
interface lets a lane keep at most one row per position. Where a lane keeps
more, e(q) is that of the last of them in slot order. Every such region also
has ``so[j] <= j`` and P + n <= B + 8, and results are defined for those
regions only.

For example, a verify at P = B = 200 with nodes 1 to 4 children of the root
has the root at slot 200 and the nodes at slots 201 to 204, all four at
position 201. Lane 3 (node 3) keeps slots 200 and 203, so position 201 adds
e of row 203 to p[9] and nothing of rows 201, 202 and 204.

A chain step (B = P, both offsets equal to the index and ``v[t][j]`` set for
j <= t) keeps the positions ``max(F, p_t - W + 1) <= q <= P + t``, one row
each, which is the window rule of every mode but tree mode. Keying the
partials to the position q makes a token's result the same bit for bit in
whatever step it is processed, in a chain or a tree, because masked rows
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
