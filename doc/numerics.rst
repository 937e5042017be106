Numerics
========

Every integer and floating-point result of the block is defined here bit for
bit, so the reference model can reproduce it exactly. Integer paths are exact.
FP32 operations follow the rules of the basic operations below, and a chain of
them is evaluated in exactly the order written. The table functions of the vector
unit (exp, reciprocal and reciprocal square root) and the noise of stochastic
sampling are the exceptions: they evaluate their tables and polynomials in
integers and round once at the end ("Table functions" in the vector unit's
numerics and "Noise" under "Sampling").

Number formats and basic operations
-----------------------------------

FP32 and FP16 are IEEE 754 binary32 and binary16. INT8 values produced by the
block lie in [-127, 127], so negation never overflows. Every FP32 unit is a
fixed-latency pipeline, and the latencies are exported by ``fn_fp_pkg`` so a
unit can delay side data to match.

FP32 addition and multiplication follow IEEE 754 with round to nearest even,
changed in three ways to keep the hardware small:

* A subnormal input is read as a zero of the same sign.
* When the exact result is non-zero and its magnitude is below 2^-126, the
  result is a zero with the sign of the exact result. The check is made on the
  exact value, before rounding, so an exact result just below 2^-126 flushes
  even though it would round up to 2^-126.
* Every NaN result is the canonical NaN 0x7FC00000. A NaN input, inf - inf
  and 0 x inf all give it.

Everything else is standard. Overflow gives an infinity of the right sign. An
exact zero sum (x + (-x)) is +0, while (-0) + (-0) is -0. Subtraction is
addition with the sign of the second operand inverted.

For the reference model, the flush is decided exactly by the float64 sum or
product of the two (already flushed) float32 operands. When that value is
non-zero and below 2^-126 in magnitude the result is the signed zero, and
otherwise NumPy's float32 result is the answer, with any NaN replaced by the
canonical one. Two examples:

* 1 + 2^-24 is a tie and gives 1, while (1 + 2^-23) + 2^-24 gives 1 + 2^-22.
* 1.5 x 2^-126 - 2^-126 is exactly 2^-127, which flushes to +0.

The compare unit reads subnormals as zero and treats -0 and +0 as equal. It
reports a > b, a == b, or unordered when either input is a NaN, and returns
the larger value, or a when they are equal. It returns the canonical NaN when
the inputs are unordered, and a subnormal as a zero of its sign. An argmax
that keeps the running maximum in a and replaces it only when b is greater
keeps the first index among equal values. ``used_i`` marks a result that is
kept. It qualifies only the simulation checks and leaves the outputs
unchanged.

Conversions use these rules:

=================  ===========================================================
Conversion         Rule
=================  ===========================================================
INT32 to FP32      Round to nearest even. Every input is in range.
FP16 to FP32       Exact. FP16 subnormals become FP32 normals, and a NaN
                   becomes 0x7FC00000.
FP32 to FP16       An FP32 subnormal reads as zero. Round to nearest even with
                   gradual underflow to FP16 subnormals. Magnitudes of 65,520
                   and above give an infinity, and a NaN gives 0x7E00.
FP32 to INT8       Round half to even, then saturate to [-127, 127], so an
                   infinity saturates. A NaN gives 0.
=================  ===========================================================

The pipelines have these latencies, from ``valid_i`` to ``valid_o``:

======================  ========  ======================
Module                  Cycles    Constant
======================  ========  ======================
``fn_fp32_add``         5         FP32_ADD_LATENCY
``fn_fp32_mul``         3         FP32_MUL_LATENCY
``fn_fp32_max``         1         FP32_MAX_LATENCY
``fn_int32_to_fp32``    3         INT32_TO_FP32_LATENCY
``fn_fp16_to_fp32``     1         FP16_TO_FP32_LATENCY
``fn_fp32_to_fp16``     2         FP32_TO_FP16_LATENCY
``fn_fp32_to_int8``     2         FP32_TO_INT8_LATENCY
======================  ========  ======================

Tensor engine
-------------

Products are exact and accumulate in INT32 per output channel and token lane.
A group is 128 input channels, or all of K. Accumulation cannot overflow for
the sizes the instruction set allows (at most 16,383 INT8 x INT8 products per
group, or the whole window of at most 8,183 positions for P.V).

At the end of each group g the drain computes, for output channel j and token
lane t::

   s      = fp32(wscale[g][j]) * fp32(ascale[t])      (FP32 multiply)
   v      = fp32(acc[g][j][t])                         (INT32 to FP32, RNE)
   p      = v * s                                      (FP32 multiply)
   sum    = sum + p                                    (FP32 add, sum starts at +0)

where wscale is the FP16 weight scale of the group and ascale the FP16 scale of
token t (both converted exactly). After the last group, ``sum`` is the output.
With an immediate scale, ``wscale[g][j]`` is the immediate for every g and j.

.. include:: numerics_rotation.rst

.. include:: numerics_vector.rst

.. include:: numerics_sampling.rst
