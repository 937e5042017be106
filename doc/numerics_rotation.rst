Rotation
--------

ROTATE applies up to two block-diagonal Hadamard rotations to each token's
vector of n channels and quantizes the result to INT8. The upper pass covers
channels [0, U) and the lower pass channels [n - L, n), with U = blocks x b
and b = m x 2^k taken from ROT_UPPER and ROT_LOWER. A pass with zero blocks is
skipped. The passes must satisfy U <= n, L <= n and U + L >= n, and n must be a
multiple of 64. The overlap U + L - n is free apart from being even (every b
is), so channels in the overlap are rotated twice and the rest once. The upper pass runs first and the lower pass reads its output.

Within a pass, each block of b channels is multiplied by the order-b matrix
``(Hm (x) H2^k) / sqrt(b)``, where H2^k is the Sylvester Hadamard matrix and
Hm is the loaded ±1 matrix (bit j of row r set means -1). Channel a x 2^k + i
of a block is position (a, i) of the Kronecker product, so the FWHT runs on
each run of 2^k consecutive channels and the order-m stage combines the m
runs channel by channel.

A pass on token t is computed exactly as follows.

1. The input values v_c of the pass's range are FP16 rows (first pass) or the
   FP32 output of the upper pass, with FP32 subnormals read as zero.
2. The block exponent e_t is the largest unbiased exponent of a non-zero
   abs(v_c) over the range, with FP16 subnormals taking their true exponent. If
   every value is zero the pass outputs zeros.
3. Each value becomes the integer a_c = round_half_even(v_c x 2^(20 - e_t)),
   so abs(a_c) <= 2^21.
4. The FWHT and the order-m stage are computed exactly in integers. The
   results fit in 34 bits, signed, because a block of 2,048 values can sum
   to 2^32.
5. Each result y_c is converted to FP32 (round to nearest even), multiplied by
   the FP32 constant r = fp32(1 / sqrt(m x 2^(k mod 2))) (RNE from the float64
   value, FP32 multiply rule), and scaled by 2^(e_t - 20 - floor(k / 2)) with
   the FP32 flush and overflow rules applied to the scaled value.

Channels outside a pass's range keep their value (an FP16 input converts
exactly to FP32). The rotated FP32 vector is then quantized exactly as the
vector unit's per-token absmax quantization does (VecQuantize), with the
fixed-point ``rcp`` of "Table functions" for the inverse scale, which writes
the INT8 rows to dest followed by the word of FP16 scales.

This is the local rotation of paper 31.1 cited in the microarchitecture
(Figure 31.1.3), with the order-m stage applied from a loaded ±1 matrix and the
normalization fixed so the result is exact. The normalization is a
power-of-two shift times an FP32 factor because an
FP16 constant alone would cost more than the error budget: 1/sqrt(768) in FP16
is off by 3.5e-4. With 20 fraction bits in step 3 the output before
quantization stays more than 70 dB above the error of a float64 rotation of
the same FP16 input, measured as 10 log10 of the ratio of signal energy to
error energy over each token's vector.
