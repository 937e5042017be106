Numerics
========

Every integer and floating-point result of the block is defined here bit for
bit, so the reference model can reproduce it exactly. Integer paths are exact.
FP32 operations follow the rules of the basic operations below, and a chain of
them is evaluated in exactly the order written.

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
