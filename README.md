# Felting-NPU

Felting-NPU is an LLM decode accelerator for speculative decoding of a W4A8
target model with a vector-quantized draft model. It sits on an SoC fabric,
reads weights and the KV cache from LPDDR5X through three AXI ports, reads draft
indices and codebooks from a near-memory store, and turns one target and one
draft model into a token stream without CPU help between tokens. Everything
runs on one 384 MHz clock in ASAP7.

```
                 AXI4-Lite            irq
                     |                 ^
                +----v-----------------+----+
                |          fn_regs          |
                +----+-----------------+----+
                     | active sets     | status, faults
   +-----------+ +---v-----+      +----+-----+      +----------+
   | fn_fault  |-| fn_sched|<---->| fn_spec  |<-----| argmax   |
   +-----------+ +-+--+--+-+      +----------+      +----^-----+
            LD, ST | DWL |  CMP                          |
        +----------v+ +--v-------+  +--------------------+-----+
LPDDR <-| fn_dma    | | fn_vqdec |  | fn_tensor  fn_vec  fn_rot |
2R + 1W | 2D, rings | |  NMS rd  |->| 128 x 8    16 FP32  FWHT  |
        +-----+-----+ +----+-----+  +------------+-------------+
              |            |                     |
        +-----v------------v---------------------v-----+
        | fn_spad: TB 1 MB, WB 2 x 256 KB, KVB 2 x 128 KB |
        +-------------------------------------------------+
```

Every unit is built and runs at the top level. The block decodes bit-exactly
against the reference model in target-only, sequential, adaptive parallel and
tree modes, and at each size limit of the specification. The design is described
in the Felting-NPU interface specification, Numerics, Microarchitecture (with
a page per unit) and Verification, all under `doc/`, and the review of the
plan in Design review.

## Releases and sign-off

Release 1.0 is commit `96125f7b322d` on main, the block without stochastic
sampling, on which `.ci/run` passes from a clean clone. After it the tree adds
stochastic sampling, the first item of the later work, and then tree drafts,
the second. The draft proposes up to seven nodes in a tree of at most four
children per node and one target step verifies them all. Tree drafts change
the controller (tree state, path walk, pending tokens, four ranks in the
argmax), the register port (TREE_SHAPE and RUN_CFG mode 3), the scheduler
(program bank held through a tree), and the DMA and vector unit, which take
each lane's position and visibility from the step's region.

`fn_npu` holds no logic of its own beyond a few gates between unit ports, so
the block is laid out unit by unit from one set of shared layout settings, and
`make synth` times the paths between units at full size. Every unit is laid
out against one port budget: 0.30 T on inputs and outputs for setup, and for
hold a minimum input delay of 0.05 T + L_in (L_in = 30 ps, 250 ps in the
scratchpad) and a minimum output delay of -(0.05 T + L_out), with L_out set per
unit, so that every unit holds its outputs for as long as the units it drives
credit their inputs. `make pnr` lays out every unit, the scratchpad through
its reduced top `fn_spad_reduced` (one 256-word macro per bank, every lane,
arbiter and select kept, "Layout" in Scratchpad), `PNR_JOBS` units at a time.
It goes on past a unit that fails, prints the sign-off table of all of them
and fails if any unit failed or missed sign-off. A layout misses sign-off with
a negative setup or hold slack at WC or BC, a pin past the library's slew or
capacitance limit at either corner, a router DRC fault, an unrouted net, or an
earliest clock arrival at BC outside L_in to L_out ("Layout" in
Microarchitecture). On this tree `make pnr` does not pass, and it was not run
as a whole: `fn_fault` and `fn_vqdec` pass the whole check, `fn_regs`,
`fn_sched`, `fn_dma`, `fn_spec` and `fn_tensor` meet timing and DRC on
layouts made before the check read slew, load and unrouted nets, `fn_vec` has
6 slew faults, `fn_rot` has no layout of its current RTL, and the scratchpad
does not pass. The proofs of the synthesized and routed netlists, each with
the RTL it was made on, are in the results below. The whole design's
synthesis (`make synth`) meets the clock on commit 8a6cd4a by 16.0 ps.
The known issues below give each miss with its reason.

## Features

- Two hardware contexts (target and draft), each with two 1,024-instruction
  program banks, four in-order queues and a 4 x 4 counter matrix, issuing out
  of order across queues.
- 128 x 8 INT8 x INT4/INT8 tensor engine with INT32 accumulation and an FP32
  drain with per-group weight scales and per-token activation scales.
- 16-lane FP32 vector unit: RMSNorm, rotary embedding, SwiGLU, windowed
  softmax, residual add, quantization and transposes, with exp, reciprocal and
  reciprocal square root evaluated as a table and a fixed-point polynomial with
  one final rounding.
- DMA with two 256-bit LPDDR read managers and one write manager, 16 bursts of
  512 B outstanding each, 2-D moves, gathers, weight and KV streams into rings
  and KV ring appends.
- Draft decompressor with a 512-bit NMS read manager (16 bursts of 1 KB),
  codebooks double-buffered in 32 lane RAMs, 32 lookups and 128 INT4 weights
  per cycle, and NMS-to-TB copies.
- Rotation unit: block floating point with 20 fraction bits, a 2^1 to 2^6
  FWHT, an order-m stage (m up to 32) from a loaded ±1 matrix, two overlapped
  passes over up to 16,384 channels and per-token INT8 quantization.
- Speculation controller with target-only, sequential, adaptive parallel and
  tree drafting (draft depth 1 to 7, trees of up to 7 nodes and 4 children
  per node), squash requests, KV rollback and the draft's window floor on a
  draft model switch.
- Tree drafts: the draft keeps its best four tokens per lane and builds the
  tree one level per draft step, the target verifies every node in one step
  with a per-lane visibility of the step's KV region, and accepted tokens off
  the main chain are carried as pending target tokens into the next step.
- Stochastic sampling as a run setting: every token is drawn from
  softmax(x/T) by a Gumbel race with keyed noise (Threefry-2x32-20 and a
  fixed-point -ln(-ln u)) that target and draft share, so speculative decoding
  gives exactly the stream of target-only sampling in every mode.
- Fault unit with a watchdog and a retry budget per context. An abort, squash
  or fault restarts one context while the other keeps running, and the faults
  that a squash drops are counted per context (SQUASH_FAULTS).
- Shadow registers armed per context, with layer, step and program classes.

## Measured results

Each figure names the make target and test that measured it. Targets are those
of the requirements.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| MAC busy, 8-token verify of a 1,024 x 4,096 W4 layer, 400 ns latency, 10% backpressure | at least 85% | 85.5% over the layer (seed 1) | `make test` (`tb_fn_npu_perf_verify_layer`) |
| 2 MB weight stream into the WB, same memory model | at least 57 B per cycle | 57.6 to 57.8 B per cycle while it flows, 57.0 to 57.1 over the whole command (three seeds) | `make test` (`tb_fn_dma`) |
| Draft decompression of a 1,024 x 1,024 layer at the top level, G = 32, NMS latency 32 to 256 cycles | 90% of 128 weights per cycle, one codebook read per block per step | span 128: 94.6% with 8 tokens and 94.7% with 1 token; span 1,024: 94.7% and 94.6%. Exactly one read of each codebook per step (64 and 8) on the NMS port and in CB_READS | `make test` (`tb_fn_npu_perf_draft_layer`, `tb_fn_npu_perf_draft_layer_span1024`) |
| Draft decompression, unit alone, same layer | same | 95.8% at span 128, 97.2% at span 1,024 | `make test` (`tb_fn_vqdec_rate`) |
| Restart after a rejection, adaptive parallel mode with KV writes outstanding at the squash | within 100 cycles of the last write response | 14 cycles from the last write response to the first issue by LAST_RESTART, equal to the testbench's own count, and the restarted draft's first read 20 cycles after that response (seeds 1 to 3) | `make test` (`tb_fn_npu_reject0_inflight`) |
| Relaunch after an abort, from squash done to first issue | none (the requirements bound only the restart after a rejection) | 10 to 11 cycles | `make test` (`tb_fn_npu_abort_*`) |
| Rotation output before quantization against float64 | at least 70 dB | 104.4 dB worst over the unit's cases, 101.9 dB worst at the top level (n = 16,384) | `make test` (`tb_fn_rot`, `tb_fn_npu_rotate_full`) |
| ROTATE of the test target's 1,792-channel FFN activation, 8 tokens | no longer than the 512 x 1,792 MATMUL after it (about 8,000 cycles) | 5,976 cycles | `make test` (`tb_fn_rot`) |
| Speculative decoding, token stream against target-only decoding | bit-exact | bit-exact in sequential mode (rotated target) and adaptive parallel mode, with acceptance 100% for the VQ copy of the target and 0% for the random draft, as the model predicts | `make test` (`tb_fn_npu_decode_seq_vq`, `tb_fn_npu_decode_seq_random`, `tb_fn_npu_parallel_*`) |
| Target-only decoding of the rotated test target, 40 generated tokens, tokens and tensors against the reference model | bit-exact | bit-exact, also with a 64-slot KV ring that wraps | `make test-long` (`tb_fn_npu_decode_long`, `tb_fn_npu_decode_long_kv64`) |
| Rotation at the 8B FFN width, 14,336 channels in two overlapping passes, 8 tokens | at least 70 dB, rows bit-exact | 101.66 dB worst, INT8 rows, scales and work rows equal the model, 75,448 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_rotate_14336`) |
| Draft depth 7, adaptive parallel mode with the VQ copy of a target of hidden 128, two layers | bit-exact, every draft accepted | bit-exact: 25 tokens equal target-only decoding, three verifies of eight positions, 21 of 21 drafts accepted, 469,408 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_depth7`) |
| Argmax over 131,072 tokens at eight positions (depth 7, hidden 128, one layer) | bit-exact, every draft accepted | bit-exact: 9 tokens equal target-only decoding, two verifies of eight positions, 7 of 7 drafts accepted, 1,705,105 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_argmax_131072`) |
| KV capacity 8,192 (KV_CAP_LOG2 13), ring seeded to 8,188 and wrapped, hidden 64, one layer | tokens, tensors and KV rings bit-exact | bit-exact: 6 tokens, 77,187 TB tensor words and all 32,768 ring words equal the model, windows of up to 8,183 positions, 371,297 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_kv8192`) |
| FFN of 14,336 channels in four 3,584-channel slices, hidden 64, one layer | tokens and tensors bit-exact | bit-exact: 3 tokens and 76,833 TB tensor words equal the model, 234,961 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_ffn_slices`) |
| Vector unit table functions against float64, every FP32 input | no looser than before (2^-22 relative) | exp 0.630 ulp, reciprocal 0.566 ulp, reciprocal square root 0.577 ulp, each below 2^-23.8 relative; Python and C models equal bit for bit | `make model-test` (`test_table_functions.py`) |
| Line and branch coverage of the RTL, every unit on its own | at least 90% each | every unit at or above 96.3% of lines and 96.9% of branches over the 90 runs of the CI subset on commit 8a6cd4a (total 98.9% and 98.6%), and every test plan cover point of the subset is hit | `make coverage-ci` |
| Formal proofs (FIFO, skid, arbiter, counter matrix, AXI IDs, and the squash rules of the scheduler, DMA and decompressor) | every proof decided | 16 of 16 pass, all unbounded: 14 by PDR and the two jobs on read words queued at an abort by k-induction with invariants (depth 8) | `make formal` |
| Mutants | every one killed, proved equivalent or waived with a reason | 114 rows, counted by the CI run on commit 07ef296, after which the table did not change: 96 killed, 16 proved equivalent, 2 waived, none open. 11 of them (M118 to M128) are in the tree logic (9 killed, 2 proved), 11 (M105 to M115) in the sampling logic | `make mutants-ci` |
| CI run from a clean clone with an empty HOME | under 60 minutes on this machine | met on commit b2489bf: 58 minutes 18 seconds with the machine to itself, every step passed (376 of 376 test runs, mutants 96 killed, 16 proved, 2 waived, coverage-ci 629 s) | `.ci/run` (`make ci`) |
| Stochastic decoding, token stream against target-only sampling with the same seed and 1/T | bit-exact | bit-exact in target-only, sequential and adaptive parallel modes with both drafts, with random changes of mode, depth and draft model, a draft switch during a verify, AXI errors and retries | `make test` (`tb_fn_npu_stoch_*`) |
| Restart after a rejection just after a draft program load, adaptive parallel mode, the load completing 5, 77 and 154 cycles before the squash request | within 100 cycles of the last write response | 14 cycles by LAST_RESTART, equal to the testbench's own count, in each placement, and the restarted draft's first read 20 cycles after the last write response (seeds 1 to 3) | `make test` (`tb_fn_npu_load_restart`) |
| Faults that meet a squash, counted per context | SQUASH_FAULTS equals the faults dropped | 32 failing draft reads over 2 squashes per seed counted for the draft, 0 for the target, both 0 after PERF_CTRL clear (seeds 1 to 3) | `make test` (`tb_fn_npu_squash_fault`) |
| Restart after a rejection in stochastic mode | within 100 cycles of the last write response | 20 cycles after the last write response at the ports in each held squash, at most 42 by LAST_RESTART after every squash of the stochastic runs | `make test` (`tb_fn_npu_stoch_restart`, `tb_fn_npu_stoch_*`) |
| LM head cycles, stochastic against greedy, same layer (vocabulary 4,096, hidden 512) | at most 1% more | 74,779 against 74,698 cycles over three steps (0.11% more) | `make test` (`tb_fn_npu_stoch_lm_head`) |
| Acceptance at T = 1 against the coupling's exact value | within the coupling's expectation | VQ copy 9 of 9 (coupling 1.0000); random draft 4 of 14 in sequential mode against 3.90 ± 1.98 expected, 11 of 28 against 11.21 ± 2.59 in the 40-token run | `make test` (`tb_fn_npu_stoch_seq_vq`, `tb_fn_npu_stoch_seq_random`), `make test-long` (`tb_fn_npu_stoch_seq_random_long`) |
| Race against softmax(x/T) at the controller, 200,000 draws each, chi-square at 0.001 (critical 24.32, 7 degrees of freedom) | pass at three temperatures | 11.74 (1/T = 0.5), 10.11 (1/T = 1), 6.28 (1/T = 2); a deliberately biased noise table in a copy of the RTL fails all three (217, 789, 1,221) | `make test` (`tb_fn_spec_stoch_chi_*`), `make noise-bias` |
| Acceptance at the controller against the exact coupling probability | within three standard deviations | 0.71539 over 34,349 trials against 0.71685 (0.6 standard deviations) | `make test` (`tb_fn_spec_stoch_accept`) |
| Noise G against float64, every 32-bit word | at most 2^-18 | 9.44e-7 (2^-20.01) worst in FP32, 3.34e-8 in the integer noise | `make model-test` (`test_sampling.py`), `make sample-scan` |
| Layout of `fn_sched` alone with its 8 program bank macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | met against the output hold budget, with hold repaired to 60 ps in hand and 20 ps of setup kept in hand: setup slack 42.6 ps (WC) and 557.1 ps (BC), hold slack 93.8 ps (WC) and 5.4 ps (BC), 0 DRC faults, earliest clock arrival at BC 102.0 ps (L_out 135 ps), 183,028 cells, 43,021 um². Without the setup margin the hold buffers left a decoder to fetch path 9.6 ps short at WC | `make pnr-fn_sched` |
| Layout of `fn_spec` alone, with the race pipeline, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | met on this RTL with the flow before its slew and load repair after hold repair: setup slack 143.2 ps (WC) and 1,005.6 ps (BC), hold slack 113.2 ps (WC) and 22.6 ps (BC), 0 DRC faults, earliest clock arrival at BC 154.1 ps (L_in 30 ps, L_out 185 ps), 294,871 cells of which 91,906 hold buffers, 35,278 um², 9.6 minutes with synthesis on two threads. Slew, load and unrouted nets were not yet read by the sign-off check | `make pnr-fn_spec` |
| Layout of `fn_regs` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | met against the output hold budget: setup slack 386.9 ps (WC) and 700.8 ps (BC), hold slack 119.8 ps (WC) and 13.9 ps (BC), 0 DRC faults, earliest clock arrival at BC 125.8 ps (L_out 155 ps), 117,702 cells, 14,179 um², with hold repaired to 60 ps in hand past the flow's buffer cap | `make pnr-fn_regs` |
| Layout of `fn_fault` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault, no slew or load fault, no unrouted net, earliest clock arrival at BC within L_in to L_out | passes the whole sign-off check on this tree: setup slack 241.5 ps (WC) and 622.8 ps (BC), hold slack 65.5 ps (WC) and 11.8 ps (BC), no slew, load, DRC or routing fault, earliest clock arrival at BC 37.9 ps (L_out 65 ps), 2,389 cells, 272 um², 45 s | `make pnr-fn_fault` |
| Layout of `fn_vqdec` alone with its 56 lane and codebook RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, no slew or load fault, no unrouted net, earliest clock arrival at BC within L_in to L_out | passes the whole sign-off check on this tree, with slew and load repaired after the last hold repair: setup slack 568.9 ps (WC) and 1,194.7 ps (BC), hold slack 111.5 ps (WC) and 16.1 ps (BC), no slew, load, DRC or routing fault, earliest clock arrival at BC 158.0 ps (L_in 30 ps, L_out 190 ps), 132,015 cells, 30,410 um², 8.6 minutes on two threads and 1.8 GB | `make pnr-fn_vqdec` |
| Layout of `fn_dma` alone with its 16 staging RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | met against the output hold budget: setup slack 50.1 ps (WC) and 595.2 ps (BC), hold slack 117.8 ps (WC) and 18.6 ps (BC), 0 DRC faults, earliest clock arrival at BC 145.4 ps (L_out 210 ps), 217,083 cells, 29,162 um², with hold repaired to 60 ps in hand. The worst path at WC ends at a token-history response output, whose hold buffers take from its 0.30 T output budget | `make pnr-fn_dma` |
| Layout of `fn_vec` alone with its 25 delay and writer RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, no slew or load fault, no unrouted net, earliest clock arrival at BC within L_in to L_out | not met on this RTL: setup slack 100.2 ps (WC) and 603.9 ps (BC), hold slack 100.9 ps (WC) and 12.6 ps (BC), 0 DRC faults, no unrouted net, earliest clock arrival at BC 162.2 ps (L_out 265 ps), 527,242 cells of which 146,739 hold buffers, 70,716 um², but 6 pins past the slew limit at WC. The layout was made before the flow repaired slew and load after hold repair, and it was not repeated with that repair | `make pnr-fn_vec` |
| Layout of `fn_rot` alone with its 67 block buffer RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | not met, and not laid out on the current RTL. Before the reciprocal's radix-4 change: setup slack 171.1 ps (WC) and 628.8 ps (BC), hold slack 112.0 ps (WC) and -1.5 ps (BC) on `busy_o[0]`, 0 DRC faults, earliest clock arrival at BC 197.8 ps (L_out 230 ps), 477,313 cells, 74,098 um², 26 minutes on two threads. Hold repaired to 80 ps in hand met hold but missed setup at WC by 205.5 ps | `make pnr-fn_rot` |
| Layout of `fn_tensor` alone with its 4 drain RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault, earliest clock arrival at BC within L_in to L_out | met on this RTL, with the flow before its slew and load repair after hold repair, and laid out again on this tree with the same figures: setup slack 89.0 ps (WC) and 888.8 ps (BC), hold slack 58.8 ps (WC) and 12.4 ps (BC), 0 DRC faults, earliest clock arrival at BC 265.5 ps (L_out 300 ps), 963,175 cells of which 380,659 hold buffers, 115,874 um², 27 minutes on two threads and 8.5 GB. Slew, load and unrouted nets were not yet read by the sign-off check | `make pnr-fn_tensor` |
| Layout of `fn_spad` through its reduced top (80 bank macros), 2.6 ns at WC and BC | no negative slack, no DRC fault, no slew or load fault, earliest clock arrival at BC within L_in to L_out | not met: routed with 0 DRC faults, setup -659.7 ps (WC) and +485.5 ps (BC), hold +66.6 ps and +19.7 ps, 824 and 773 slew faults, earliest BC clock arrival 538.6 ps against L_out 320 ps, 472,050 cells, 268,411 um². Its synthesized netlist is proved equal to its RTL | `make pnr-fn_spad_reduced`, `make eq-fn_spad_reduced` |
| Equivalence of the synthesized netlists with the RTL | every unit's synthesized netlist proved | whole: `fn_spec` (12.4 minutes) and `fn_tensor` (447 s, with the packed stages as hints) on this RTL, `fn_fault`, `fn_regs`, `fn_sched`, `fn_dma` and `fn_vqdec` on earlier runs of the same RTL, `fn_spad` before the crossbar change. Part by part: `fn_rot` in all 75 parts before the reciprocal change, `fn_vec` in 51 of 53 parts on this RTL without hints and in all 53 with the reciprocal's stages as hints on the RTL before exp's stage 9 change (the reciprocal unchanged since), `fn_dma` and `fn_vqdec` on earlier runs, `fn_tensor` in 48 of its 49 parts on an earlier run | `make eq-UNIT`, `make eq-parts-UNIT` (`EQ_BUDGET=600` for `fn_rot`, `fn_vec`, `fn_tensor`) |
| Equivalence of the routed netlists with the RTL | the routed netlists of at least the control units proved | `fn_fault` (4 s) and `fn_vqdec` (about 3 minutes with the machine shared) on their layouts of this tree, `fn_spec` (9.9 minutes) on its layout of this RTL, `fn_regs` (86 s), `fn_sched` (35 s) and `fn_dma` (57 s) on earlier layouts of the same RTL. `fn_rot` was proved (4 minutes 50 s) on a layout before the reciprocal change that missed setup. `fn_vec` and `fn_tensor` were not run on their current layouts | `make eq-routed-UNIT` |
| Control units' testbenches on their synthesized netlists, from unknown state | pass, control outputs known after reset | 5 of 5 pass on the netlists synthesized from commit 8a6cd4a, seed 1: `fn_sched` 64,736 cycles checked, `fn_spec` 212,179, `fn_fault` 60,000, `fn_regs` 11,099 and `fn_vqdec` 118,667 | `make gatesim` |
| Short target-only decode in RTL simulation from an all-unknown start, every assertion on | no assertion fires, tokens equal the model | pass: 2 of 2 tokens, no firing (seed 1) | `make test` (`tb_fn_npu_decode_unknown_start`) |
| Short target-only decode on the whole design's synthesized netlist, from unknown state | pass, tokens equal the model, handshake outputs known after reset | pass: 2 of 2 tokens, 18,520 cycles to done (RTL 18,520), outputs known over 18,945 cycles (seed 1), on the netlist that `make synth` made from commit 8a6cd4a | `make gatesim-top` (`tb_fn_npu_gates`) |
| Vector unit synthesized alone, ASAP7 slow corner, 2.6 ns | no negative slack, area at most the tensor engine's | met on commit 8a6cd4a: +20.7 ps, 344,685 cells and 56,005 um², against the tensor engine's 79,063 um² (`make synth-fn_tensor`) | `make synth-fn_vec` |
| Softmax over tree regions, four region slots of one position at two rows per cycle | bit-exact | bit-exact to the C model over 204 commands per seed (seeds 1 to 3), and one verify case of 440 values equal to the Python model | `make test` (`tb_fn_vec_region`) |
| Draft LM head with four ranks per lane, 4,096 channels back to back, first beat to HANDOFF completion | at most 1% more cycles than a greedy one | 4,100 cycles greedy and 4,129 stochastic, one cycle more than the argmax of one rank (0.02%) | `make test` (`tb_fn_spec_race_lm_head`) |
| Tree drafts, token stream against target-only decoding (greedy) or sampling (stochastic) with the same seed: chain, wide, deep with side leaves, side nodes with children and random shapes, with the VQ, random and coarse drafts | bit-exact, the three invariant monitors on | bit-exact in every tree run, 6 to 16 tokens a run in 71,023 to 746,192 cycles. The chain shape commits as sequential mode does. `tb_fn_npu_tree_side_vq` sees 4 off-chain acceptances, 3 pending lanes and 3 trimmed trees | `make test` (`tb_fn_npu_tree_*`) |
| Draft acceptance in tree mode against the reference model | equal, run by run | ACCEPTED, REJECTED and the tree counts taken at the ports (verifies, trees, trimmed trees, off-chain acceptances, pending tokens) equal the model's in every tree run whose steps do not depend on timing, the retried verify after an AXI error included. After an AXI error in a level step and in the random-change runs only the stream and the port rules are checked, and the two runs that change from target-only mode to tree mode check their counts against the steps at the ports | `make test` (`tb_fn_npu_tree_*`) |
| Verify of a 7-node tree against an 8-token chain verify, same position | within 1% | 7,680 against 7,691 cycles at position 5 (0.14% fewer) | `make test` (`tb_fn_npu_tree_figure_verify`) |
| Draft steps of a tree of height h | h | 15 draft steps for 3 trees of height 5, and h for every tree of the other tree runs | `make test` (`tb_fn_npu_tree_figure_height`) |
| Accepted tokens per verify, 7-node tree against 7-node chain, with the coarse VQ draft | tree above chain, both equal to the model | 0.700 (7 over 10 verifies) for the deep tree against 0.333 (4 over 12) for the chain, both equal to the model's counts | `make test` (`tb_fn_npu_tree_figure_accept`) |
| Whole-design synthesis, ASAP7 slow corner, 2.6 ns, every unit in | no negative slack | met on commit 8a6cd4a: +16.0 ps worst slack before layout repair, no failing endpoint, the latest at the FP32 adder's order register in vector lane 6, and the synthesis estimate of the layout met with 278 ps. 1,761,929 cells, 942,203 um² with the RAM macros, 11.0 GB | `make synth` |

## Known issues

Every failing test, missed target and feature not yet built, with its reason.
A failing test is also listed in `dv/known_issues.list`, which `make test`
reads.

| Item | Reason |
|---|---|
| Whole-design synthesis meets 2.6 ns by a thin margin | `make synth` on commit 8a6cd4a meets the clock with 16.0 ps before layout repair, but the slack moves by a few tens of picoseconds between runs of nearly the same RTL, because synthesis trades spare time for area, so a small change elsewhere can make it miss again. The synthesis estimate of the layout meets with 278 ps, and no whole-block layout shows the repaired paths ("Timing and area" in Microarchitecture) |
| `fn_vec` layout past the slew limit | 6 pins at WC, on the layout of this RTL that was made before the flow repaired slew and load after its last hold repair. The repair cleared the same fault in `fn_vqdec`, but `fn_vec` was not laid out again with it |
| `fn_spad` layout does not pass | three runs on this tree (`make pnr-fn_spad_reduced`, "Layout" in Scratchpad). With answers gated at the banks and ORed by group, wider channels and gaps between macros, the third run routes with 0 DRC faults and no unrouted net, but misses setup at WC by 659.7 ps over 841 endpoints, has 824 (WC) and 773 (BC) pins past the slew limit, and its earliest BC clock arrival (538.6 ps) is past the output insertion of 320 ps. Its routed netlist was not proved |
| `make eq` fails on `fn_tensor` | the proof setup now hands the checker the packed synthesis stages with the box modules inside, and with them the whole synthesized `fn_tensor` is proved in 447 s (`make eq-fn_tensor`). `make eq` still proves the tensor engine part by part, and that run, with `fn_tensor_wfetch` undecided before, was not repeated ("Equivalence" in Verification) |
| Routed netlists not proved for `fn_vec`, `fn_tensor`, `fn_spad`, `fn_rot` | the proofs of `fn_vec` and `fn_tensor` were not run on their current layouts (on earlier ones they had no answer within 3,000 s and 1,800 s, before the checker read packed stages as hints). `fn_spad_reduced` has no routed netlist that passes, and `fn_rot` has no layout of the current RTL |
| Synthesized `fn_rot`, `fn_vec` and `fn_tensor` proved part by part only | too large to prove whole, and the parts prove the netlist with the hierarchy kept, not the flat one that layout takes. For `fn_rot` the flat routed netlist is proved whole |
| Gate-level simulation covers little of the whole design | only one short decode (two tokens, one layer of hidden 64) runs on the whole netlist, and the routed netlists are not simulated |
| Layout power is not that of a test | the figures use the flow's default switching activity |
| `make coverage` not run to its end | an instrumented decoding run takes over 35 minutes at `-O0`, so CI measures a subset without the top-level decoding, rotation, speculative and rate runs and their two cover points ("Coverage in CI" in Verification) |
| Noise generator above its budget | the race runs five Threefry evaluations a beat, not four, because the eight consecutive entries of a beat fall into five counters when the first is odd and a beat carries one channel ("Sampling" in Numerics) |
| Rotation rate | the order-m stage has 128 adders, so a pass takes 2 / max(m, 8) 64-channel token blocks per cycle (0.071 at m = 28), and the two TB write lanes cap any pass at 0.25 ("Rate" in Rotation unit) |
| Decompressor rate at small blocks | rows shorter than 2,048 / G input channels stream below full rate, because the codebook writer loads one beat at a time ("Rate" in Draft decompressor) |
| Rotation overlaps | every pass width is a multiple of 2^k with k at least 1, so odd overlaps (1, 63, 65 channels) cannot be set, and the tests use 2, 62 and 66 |
| Vector unit area above the aim of half the tensor engine's | the two FP32 multipliers of each lane are the largest part of the unit (`make synth-fn_vec`) |
| Simulator internal fault in `tb_fn_dma` | now and then the simulator has stopped `tb_fn_dma` with an internal fault and run on far slower, so the run could pass its time-out. It did not recur in about 300 runs under heavy load, CPU quotas and each part of the testbench alone, so the case could not be reduced and the testbench is unchanged (Team tools, `tools/README.rst`) |
| Restart after a draft load that starts while the token-history port is busy | no test places it. If the history window's first read waits at the load's start for an access that outlasts the load by more than one read latency, the switch's catch-up after a squash can still wait for that read ("Program switch" in Speculation controller) |
| Token-history bursts name context 0 | the controller's history client carries no context, so every token-history burst names context 0 in its ID, the draft's reads included. The interface specification does not say which context a history burst names. The controller itself assigns history read faults to their reader |
| CI run close to its 60-minute limit | `.ci/run` took 58 minutes 18 seconds on commit b2489bf with the machine to itself, of which 33 minutes are `make test`. With other jobs on the machine it runs past 60 minutes (63 minutes 30 seconds on commit 07ef296, with a layout and proofs running beside it) |
| `make pnr` not run as a whole | every change of this tree was laid out unit by unit, but plain `make pnr` was not run from a clean checkout after it. Its layouts of `fn_rot`, `fn_vec` and the scratchpad do not pass (rows above), and `fn_regs`, `fn_sched`, `fn_dma`, `fn_spec` and `fn_tensor` were laid out before the sign-off check read slew, load and unrouted nets and before the flow repaired slew and load after hold repair, so `make pnr` is expected to fail |
| `tb_fn_spec` fails on some seeds outside the list | with history reads failing at random, seed 26 of `tb_fn_spec` and seeds 6 and 37 of `tb_fn_spec_planned_read_abort` meet three failures in a row on one read, which the controller rightly faults, and the testbench, which expects no history read fault in these runs, fails. The listed seeds do not meet it |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint`, `make model-test`, `make test`, `make elab`, `make
formal`, `make mutants-ci`, `make noise-bias` and `make coverage-ci`, each also after an earlier
one has failed, and prints a line per step. `.ci/run` first installs NumPy,
ml-dtypes and pytest for the reference model into `build/venv`.

CI runs `.ci/run` in a fresh clone with a bare environment, in which only
`PATH`, an empty `HOME` and `CI=true` can be relied on. The tools are found on
`PATH` (the team tools listed in `tools/`, Verilator, slang, Verible,
SymbiYosys, eqy and Rumur). The steps that read the ASAP7 platform of the
layout flow (synthesis, layout, the equivalence targets, gate-level simulation
and the scratchpad mutants proved by `make eq-mutant-fn_spad` in `make
mutants-ci`) take it from `FLOW_HOME`, or from the flow's install path
`/opt/orfs/flow` when `FLOW_HOME` is not set. Each of them first runs `make
platform-check`, which stops with a message naming what is missing, and a
mutant proof that could not run is listed as not run and fails the step. The
other targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make model-test` | the reference model's own tests |
| `make test`, `make test-one T=NAME` | the tests of `dv/tests.list` in the simulator, with fixed seeds (`SIM=verilator` for Verilator) |
| `make test-long` | the runs of `dv/tests_long.list`, too long for CI |
| `make elab` | the logic checks of synthesis for latches, loops and driver faults |
| `make formal` | the proofs of `formal/sby` |
| `make coverage`, `make coverage-ci` | line and branch coverage and the cover points, over the whole list or the subset of `dv/coverage_ci.list` |
| `make mutants UNITS="unit ..."`, `make mutants-ci` | the mutants of `dv/mutants.tsv`, deliberate test bugs applied to copies of the RTL |
| `make synth`, `make synth-UNIT` | synthesis of the whole design or of one unit at the ASAP7 slow corner |
| `make pnr`, `make pnr-UNIT` | layout of every unit (`PNR_JOBS` at a time, `PNR_CORES` threads each) or of one unit, with the sign-off table; fails on any unit that failed or missed sign-off |
| `make eq`, `make eq-UNIT`, `make eq-parts-UNIT`, `make eq-routed-UNIT` | equivalence of the netlists with the RTL |
| `make eq-mutant-UNIT MUTANT_TREE=DIR` | the unit of a mutated copy of the tree, synthesized and proved equal to this tree's RTL (a mutant's proof) |
| `make gatesim`, `make gatesim-top` | gate-level simulation of the control units and of a short decode on the whole netlist |
| `make model` | the Murphi models of the squash protocol |
| `make format-check` | Verible formatting of every SystemVerilog file |

The verification plan behind these targets is Verification. The tools behind
each step and their versions are listed in Team tools, the README of `tools/`.
