# Felting-NPU

Felting-NPU is an LLM decode accelerator for speculative decoding of a W4A8
target model with a vector-quantized draft model. It sits on an SoC fabric,
reads weights and the KV cache from LPDDR5X through three AXI ports, reads draft
indices and codebooks from a near-memory store, and turns one target and one
draft model into a token stream without CPU help between tokens. Everything
runs on one 384 MHz clock.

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

## Status

Every unit of the plan is built and runs at the top level. The block decodes
bit-exactly against the reference model in target-only, sequential and
adaptive parallel modes, and at each size limit of the specification in
`make test-long`. `make ci` runs lint, the reference model's tests, 199 tests,
the elaboration checks, 16 unbounded proofs, the 88 mutants and line and
branch coverage of a stated subset of the tests. Every figure below names the
make target that measured it, and the known issues list what the block does
not reach yet. The largest are that the whole design misses 2.6 ns in
synthesis before layout repair, that the tensor engine's, the scratchpad's and
the whole block's layouts have not been completed, and that two parts of the
tensor engine are not proved equal to their RTL.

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
- Speculation controller with target-only, sequential and adaptive parallel
  drafting (draft depth 1 to 7), squash requests, KV rollback and the draft's
  window floor on a draft model switch.
- Fault unit with a watchdog and a retry budget per context. An abort, squash
  or fault restarts one context while the other keeps running.
- Shadow registers armed per context, with layer, step and program classes.

The interface, registers, instruction set and numerics are specified in
`doc/interface.rst` and `doc/numerics.rst`, the units in
`doc/microarchitecture.rst`, and the verification in `doc/verification.rst`.
The review of the plan and the tests that cover each finding are in
`doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on every build), `make
model-test` (the reference model's own tests), `make test` (every test in
`dv/tests.list` in the simulator, with fixed seeds), `make elab` (synthesis
logic checks for latches, loops and driver faults), `make formal`, the
mutants of the units listed in `dv/mutants_units.list` and `make coverage-ci`. `make synth` synthesizes the whole
design at the ASAP7 slow corner with the RAM macros timed and each unit kept
apart, so its reports give every unit's cells, area and worst paths, and `make model` runs the Murphi models of the
squash protocol. `make test-long` runs the tests of `dv/tests_long.list`, which
take too long for CI, such as decoding 40 tokens. `make test SIM=verilator` runs
the list of `make test` in Verilator (see "Verilator runs" in
`doc/verification.rst`). `make coverage` measures line and branch coverage of
the RTL over that list in Verilator, with the test plan's cover points, and
`make formal` runs the SymbiYosys proofs of `formal/sby` (see "Coverage" and
"Formal proofs" in `doc/verification.rst`). Outside CI, `make synth-UNIT`
synthesizes one unit alone, `make pnr` (or `make pnr-UNIT`) lays each unit out
in the stock ASAP7 flow with the router and prints its sign-off figures
("Layout" in `doc/microarchitecture.rst`), `make eq` proves every unit's
netlists equal to its RTL, `make gatesim` runs the control units'
testbenches on their netlists, and `make gatesim-top` runs a short decode on
the netlist of `make synth` ("Equivalence" and "Gate-level simulation" in
`doc/verification.rst`). `make ci` runs the proofs too. `make
coverage-ci` measures the coverage of the subset of the test list in
`dv/coverage_ci.list` ("Coverage in CI" in `doc/verification.rst`). The tools behind each step and their versions are listed in
`tools/README.rst`. The Python reference model needs NumPy and ml-dtypes, which
`.ci/run` installs into `build/venv`.

## Measured results

Each figure names the make target and test that measured it. Targets are those
of the requirements.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| MAC busy, 8-token verify of a 1,024 x 4,096 W4 layer, 400 ns latency, 10% backpressure | at least 85% | 85.5% over the layer on seed 1 with the scratchpad's request stage (85.4% to 85.9% over three seeds before the earlier timing changes) | `make test` (`tb_fn_npu_perf_verify_layer`) |
| 2 MB weight stream into the WB, same memory model | at least 57 B per cycle | 57.6 to 57.8 B per cycle while it flows, 57.0 to 57.1 over the whole command (three seeds) | `make test` (`tb_fn_dma`) |
| Draft decompression of a 1,024 x 1,024 layer at the top level, G = 32, NMS latency 32 to 256 cycles | 90% of 128 weights per cycle, one codebook read per block per step | span 128: 94.6% with 8 tokens and 94.7% with 1 token; span 1,024: 94.7% and 94.6%. Exactly one read of each codebook per step (64 and 8) on the NMS port and in CB_READS | `make test` (`tb_fn_npu_perf_draft_layer`, `tb_fn_npu_perf_draft_layer_span1024`) |
| Draft decompression, unit alone, same layer | same | 95.8% at span 128, 97.2% at span 1,024 | `make test` (`tb_fn_vqdec_rate`) |
| Restart after a rejection, adaptive parallel mode with KV writes outstanding at the squash | within 100 cycles of the last write response | 14 cycles from the last write response to the first issue by LAST_RESTART, equal to the testbench's own count, and the restarted draft's first read 20 cycles after that response, with the draft's NMS reads outstanding at a rejection at position 0 (`tb_fn_npu_reject0_inflight`, seeds 1 to 3). `tb_fn_npu_restart_target` gave 11 cycles from squash done before LAST_RESTART counted from the write response and was not run again | `make test` (`tb_fn_npu_restart_target`, `tb_fn_npu_reject0_inflight`) |
| Relaunch after an abort, from squash done to first issue | within 100 cycles | 10 to 11 cycles | `make test` (`tb_fn_npu_abort_*`) |
| Rotation output before quantization against float64 | at least 70 dB | 104.4 dB worst over the unit's cases, 101.9 dB worst at the top level (n = 16,384) | `make test` (`tb_fn_rot`, `tb_fn_npu_rotate_full`) |
| ROTATE of the test target's 1,792-channel FFN activation, 8 tokens | no longer than the 512 x 1,792 MATMUL after it (about 8,000 cycles) | 5,976 cycles (5,967 without the scratchpad's request stage) | `make test` (`tb_fn_rot`) |
| Speculative decoding, token stream against target-only decoding | bit-exact | bit-exact in sequential mode (rotated target) and adaptive parallel mode, with acceptance 100% for the VQ copy of the target and 0% for the random draft, as the model predicts | `make test` (`tb_fn_npu_decode_seq_vq`, `tb_fn_npu_decode_seq_random`, `tb_fn_npu_parallel_*`) |
| Target-only decoding of the rotated test target, 40 generated tokens, tokens and tensors against the reference model | bit-exact | bit-exact, also with a 64-slot KV ring that wraps | `make test-long` (`tb_fn_npu_decode_long`, `tb_fn_npu_decode_long_kv64`) |
| Rotation at the 8B FFN width, 14,336 channels in two overlapping passes, 8 tokens | at least 70 dB, rows bit-exact | 101.66 dB worst, INT8 rows, scales and work rows equal the model, 75,448 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_rotate_14336`) |
| Draft depth 7, adaptive parallel mode with the VQ copy of a target of hidden 128, two layers | bit-exact, every draft accepted | bit-exact: 25 tokens equal target-only decoding, three verifies of eight positions, 21 of 21 drafts accepted, 469,408 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_depth7`) |
| Argmax over 131,072 tokens at eight positions (depth 7, hidden 128, one layer) | bit-exact, every draft accepted | bit-exact: 9 tokens equal target-only decoding, two verifies of eight positions, 7 of 7 drafts accepted, 1,705,105 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_argmax_131072`) |
| KV capacity 8,192 (KV_CAP_LOG2 13), ring seeded to 8,188 and wrapped, hidden 64, one layer | tokens, tensors and KV rings bit-exact | bit-exact: 6 tokens, 77,187 TB tensor words and all 32,768 ring words equal the model, windows of up to 8,183 positions, 371,297 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_kv8192`) |
| FFN of 14,336 channels in four 3,584-channel slices, hidden 64, one layer | tokens and tensors bit-exact | bit-exact: 3 tokens and 76,833 TB tensor words equal the model, 234,961 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_ffn_slices`) |
| Line and branch coverage of the RTL, every unit on its own | at least 90% each | every unit at or above 96.2% of lines and 96.8% of branches over the CI subset (71 runs, total 99.1% and 98.5%), and every test plan cover point of the subset is hit. The whole list did not finish (see the known issues) | `make coverage-ci`, `make coverage` |
| Formal proofs (FIFO, skid, arbiter, counter matrix, AXI IDs, and the squash rules of the scheduler, DMA and decompressor) | every proof decided | 16 of 16 pass, all proved unbounded: 14 by PDR and the two jobs on read words queued at an abort by k-induction with invariants (depth 8); every squash rule holds | `make formal` |
| Mutants | every one killed, proved equivalent or waived with a reason | 88 drawn (11 in the squash, epoch, rollback and window-floor logic, 7 in the fixed-point table functions, 3 in the scratchpad's request stage): 73 killed, 13 proved equivalent, 2 waived, none open. Every unit runs in CI: 1,827 s on two jobs for the whole list, of which tensor and spec take 198 s, on the shared machine at a load of about 22 | `make mutants-ci NPROC=2`, `make mutants UNITS="tensor spec" NPROC=2` |
| Layout of `fn_sched` alone with its 8 program bank macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 190.0 ps (WC) and 726.6 ps (BC), worst hold slack 13.7 ps (WC) and 7.2 ps (BC), no failing endpoint, 0 DRC faults. 119,338 cells, 37,378 um², 43.5% utilization, 24.40 mW (WC) and 33.80 mW (BC) at the flow's default activity, 414 s with its synthesis on the otherwise quiet machine. Laid out again after the epoch hold input was removed, and its routed netlist proved equal to the RTL in 100 s (`make eq-routed-fn_sched`) | `make pnr-fn_sched` |
| Layout of `fn_spec` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 537.0 ps (WC) and 1,245.0 ps (BC), worst hold slack 37.7 ps (WC) and 8.8 ps (BC), no failing endpoint, 0 DRC faults. 26,739 cells, 3,554 um², 49.6% utilization, 3.66 mW (WC) and 5.94 mW (BC), 9 minutes | `make pnr-fn_spec` |
| Layout of `fn_regs` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 391.1 ps (WC) and 804.6 ps (BC), worst hold slack 61.0 ps (WC) and 17.3 ps (BC), no failing endpoint, 0 DRC faults. 57,261 cells, 8,256 um², 34.5% utilization, 7.31 mW (WC) and 11.80 mW (BC) at the flow's default activity, 4 minutes of flow after its synthesis. Laid out with the shadow decode registered at the port; its synthesized and routed netlists proved equal to this RTL (`make eq-fn_regs`, `make eq-routed-fn_regs`) | `make pnr-fn_regs` |
| Layout of `fn_fault` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 700.4 ps (WC) and 848.1 ps (BC), worst hold slack 60.0 ps (WC) and 17.2 ps (BC), 0 DRC faults. 1,817 cells, 220 um², 56.1% utilization, 0.23 mW (WC) and 0.38 mW (BC) | `make pnr-fn_fault` |
| Layout of `fn_tensor` alone with its 4 drain RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | not met: detailed routing left 847 DRC faults (181 shorts), all at the pin edges of three of the drain RAMs, so the final report and GDS were not written. After global routing it met setup at WC with 121.8 ps and hold with 0.003 ps, with no failing endpoint, in 642,262 cells, 88,709 um² and 55.8% utilization. 66 minutes of flow after 6 of synthesis, peak memory 7.5 GB | `make pnr-fn_tensor` |
| Layout of `fn_vqdec` alone with its 56 lane and codebook RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 788.1 ps (WC) and 1,323.7 ps (BC), worst hold slack 57.9 ps (WC) and 3.1 ps (BC), no failing endpoint, 0 DRC faults. 84,999 cells, 26,210 um², 43.5% utilization, 134.00 mW (WC) and 140.00 mW (BC) at the flow's default activity, 21 minutes at a load of 14 to 21. Second run, with a hold margin of 20 ps: the first missed hold at BC by 5.3 ps on 3 RAM write data pins | `make pnr-fn_vqdec` |
| Layout of `fn_dma` alone with its 16 staging RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 257.3 ps (WC) and 691.5 ps (BC), worst hold slack 38.7 ps (WC) and 8.6 ps (BC), no failing endpoint, 0 DRC faults. 141,607 cells, 22,607 um², 29.6% utilization, 59.60 mW (WC) and 74.80 mW (BC) at the flow's default activity, 28 minutes at a load of 16 to 21 | `make pnr-fn_dma` |
| Layout of `fn_vec` alone with its 25 delay and writer RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 417.0 ps (WC) and 764.6 ps (BC), worst hold slack 21.0 ps (WC) and 13.9 ps (BC), no failing endpoint, 0 DRC faults. 412,204 cells, 60,084 um², 55.3% utilization, 98.80 mW (WC) and 126.00 mW (BC) at the flow's default activity, 33 minutes at a load of 9 to 63. Laid out before the lane settings registers were marked to be kept apart in synthesis and not run again | `make pnr-fn_vec` |
| Layout of `fn_rot` alone with its 67 block buffer RAM macros, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 394.3 ps (WC) and 720.9 ps (BC), worst hold slack 42.7 ps (WC) and 15.3 ps (BC), no failing endpoint, 0 DRC faults. 346,793 cells, 62,838 um², 45.7% utilization, 194.00 mW (WC) and 223.00 mW (BC) at the flow's default activity, 34 minutes at a load of 1 to 58 | `make pnr-fn_rot` |
| Equivalence of the units' netlists with the RTL | every unit's synthesized netlist proved, and the routed netlists of at least the control units | synthesized netlists, whole: `fn_fault` (2 s), `fn_spec` (24 s), `fn_regs` (162 s), `fn_sched` (154 s), `fn_vqdec` (189 s), `fn_dma` (290 s) and `fn_spad` (774 s) proved. Part by part: `fn_vqdec` (6 proofs), `fn_dma` (4, the write side guided by its own synthesis run), `fn_rot` (75) and `fn_vec` (49) proved in every part. `fn_tensor` proved 46 of its 48 parts, and `fn_tensor_wfetch` and `fn_tensor_array` (the MAC array) had no answer within 600 s. Routed netlists: `fn_fault` (12 s), `fn_spec` (117 s), `fn_regs` (57 s, laid out again with the shadow decode registered at the port), `fn_vqdec` (94 s) and `fn_dma` (525 s) proved. The routed `fn_vec` had no answer within 1,500 s. The routed `fn_sched`, laid out again on this RTL, proved in 100 s. Check times only, with synthesis on top | `make eq-UNIT`, `make eq-parts-UNIT` (`EQ_BUDGET=600` for `fn_rot`, `fn_vec`, `fn_tensor`), `make eq-routed-UNIT` |
| Control units' testbenches on their synthesized netlists, from unknown state | pass, control outputs known after reset | 5 of 5 pass with the shared output checker (`fn_sched`, `fn_spec`, `fn_fault`, `fn_regs`, `fn_vqdec`, seed 1), 837 to 185,254 cycles checked per unit | `make gatesim` |
| Short target-only decode on the whole design's synthesized netlist, from unknown state | pass, tokens equal the model, handshake outputs known after reset | pass: 2 of 2 tokens, 18,759 cycles to done (RTL 18,758), outputs known over 19,184 cycles, 970 s (seed 1) | `make gatesim-top` (`tb_fn_npu_gates`) |
| Vector unit synthesized alone, ASAP7 slow corner, 2.6 ns, after the table functions moved to fixed point | no negative slack, area at most the tensor engine's | +84 ps, 0 failing endpoints. 337,140 cells and 54,548 um² (891,561 cells and 136,024 um² before), 69% of the tensor engine's 79,503 um² | `make synth MAIN_BUILD=fn_vec SYN_UNITS=` |
| Vector unit table functions against float64, every FP32 input | no looser than before (2^-22 relative) | exp 0.630 ulp, reciprocal 0.566 ulp, reciprocal square root 0.577 ulp, each below 2^-23.8 relative; Python and C models equal bit for bit | `make model-test` (`test_table_functions.py`) |
| Whole-design synthesis, ASAP7 slow corner, 2.6 ns, every unit in | no negative slack | -174 ps worst over 78 failing endpoints before layout repair (vector unit 53, register file 25, every other unit none), met by the synthesis estimate of the layout (191 ps). 1,567,250 cells, 915,351 um² with the RAM macros, peak memory 9,652 MB, 31 minutes on two threads at a load of up to 30. Run after the scratchpad's request stage and the decompressor's registered fan-out | `make synth` |

## Known issues

Every failing test, missed target and feature not yet built, with its reason.
The failing tests are also in `dv/known_issues.list`, which `make test` reads.
`tb_fn_npu_random_changes` and `tb_fn_npu_reject0_inflight` have left this
table: the first passes on seeds 1 to 3 in `make test` (seeds 4 to 13 run in
`make test-long` as `tb_fn_npu_random_changes_more`), the second on seeds 1 to
3 (see "Speculative runs" in `doc/verification.rst`).

| Item | Reason |
|---|---|
| Simulator internal fault in `tb_fn_dma` | now and then the simulator stops `tb_fn_dma` with an internal fault, starts anew and runs far slower, so the run passes its time-out (the message is in `tools/README.rst`). Seen on the loaded machine in the KV and store parts of `tb_fn_dma`, clean and mutated; the same seeds passed when run again |
| Synthesis timing | the whole-design `make synth` misses 2.6 ns by 174 ps on 78 endpoints before layout repair. 36 are the first multiplier's carry-save registers in the vector lanes, all driven from lane 0's settings register, because synthesis merged the sixteen equal per-lane copies into one. The copies are now kept apart, and the vector unit synthesized alone keeps all 80 settings flops and meets the clock with 25.6 ps (`make synth-fn_vec`), but the whole design was not synthesized again after that change. 17 are in the exp polynomial of the lanes (-26 ps worst) and 25 in one shadow register word of `fn_regs` (-20 ps). The DMA, scratchpad and decompressor paths of the run before are gone. The synthesis estimate of the layout meets the clock with 191 ps, but the whole design has not been laid out, so layout repair of these paths is not shown ("Timing and area" in `doc/microarchitecture.rst`) |
| Layout of the other units | `fn_sched`, `fn_spec`, `fn_regs`, `fn_fault`, `fn_dma`, `fn_vqdec`, `fn_vec` and `fn_rot` reached GDS and meet the clock at WC and BC. `fn_regs` was laid out again after the CTX_STATUS drain bits widened its status port, and `fn_sched` after its epoch hold input was removed. `fn_rot` met on its first run against the corrected register-file abstract, where the earlier run against the PDK's abstract was stopped in detailed routing for lack of time. The first run of `fn_vqdec`, against the PDK's register-file abstract, was stopped in detailed routing with 4,152 violations at the RAM pin edges, and the layouts now use a copy of that abstract that blocks M4 over the whole macro. `fn_spad` has not reached GDS. Its full-size run (`make pnr-fn_spad`, 224 macros) was stopped in global placement for lack of time and memory on the shared machine, and a layout-only version with one 256-word macro per bank (`make pnr-fn_spad_reduced`, 80 macros) stopped in global routing on congestion, after hold repair at the lane inputs had reached its buffer limit ("Layout" in the scratchpad chapter). Every run shared the 8-core machine with other jobs, at loads of 6 to 120, so the run times mostly measure the load ("Layout" in `doc/microarchitecture.rst`) |
| Tensor engine layout | `make pnr-fn_tensor` fails. Detailed routing leaves 847 DRC faults, 181 of them shorts, and every one lies at the pin edge of a drain RAM placed in R0 orientation (342, 175 and 330 at columns 0 to 2). The mirrored RAM of column 3 has none. A run with a 10 um halo round each RAM, whose settings were not kept, still left 637 faults, all but one at the pin edges of two RAMs, one of them mirrored, so the cause is not yet known. Parasitic extraction refuses a layout with shorts, so there is no final report, no sign-off figure at either corner and no GDS. Before detailed routing WC met setup and hold with no failing endpoint. The run needed 7.5 GB at most, where the first run had been stopped by the kernel in floorplan when the machine had only 7 to 9 GB free ("Layout" in `doc/microarchitecture.rst`) |
| Whole-block layout | `fn_npu` was not run. Its netlist has 1,567,250 cells, three times the tensor engine's, whose layout alone took 66 minutes of flow and 7.5 GB without closing its routing, and the whole block would hold every unit and all of the scratchpad's macros at once on a machine that six jobs share. No variant with a smaller scratchpad was made |
| Equivalence | `make eq` fails on `fn_tensor`, which fails part by part, because two of its 48 parts had no answer within 600 s: the weight fetch stage, where no relation between the registers was found, and the MAC array of 1,024 multipliers and accumulators (396,979 cells), with 48,039 of its 168,309 compare points still open. The array also had no answer when given 2,700 s alone. The routed netlists of `fn_spad`, `fn_rot` and `fn_tensor` are not in `make eq`, because their layouts had not finished when the checks were made, and neither is that of `fn_vec`, which had no answer within 1,500 s. `fn_rot`, `fn_vec` and `fn_tensor` are proved part by part only, which covers the netlist with the submodules kept, not the flat one that layout takes ("Equivalence" in `doc/verification.rst`) |
| Gate-level simulation of the whole design | only one short decode (two tokens, one layer of hidden 64) has run on the whole design's netlist. The routed netlists were not simulated |
| Known-value assertions from unknown state | started from all-unknown values in RTL simulation instead of random ones, a two-token decode passes but the arithmetic units' known-value assertions fail 66,262 times, in unused token lanes whose TB rows the step never wrote ("Gate-level simulation" in `doc/verification.rst`) |
| Layout power | the power figures use the flow's default switching activity, not that of a test |
| Coverage of the whole test list | `make coverage` did not finish on this machine: it was stopped after 84 minutes with 50 of its 172 runs done, because the instrumented decoding runs take over 35 minutes each at `-O0`. The subset of `dv/coverage_ci.list` (`make coverage-ci`) leaves out the decoding, rotation, speculative and rate runs of the top-level testbenches and so the cover points `cp_all_accept_ring_wrap` and `cp_reject_pos0_inflight` ("Coverage" in `doc/verification.rst`) |
| Code no test reaches | the CI subset leaves one stage of the tensor drain's value delay (`fn_tensor_drain` line 185) and two lines of the tensor issue stage (`fn_tensor_issue` lines 258 and 259) unreached, and the draft depth zero case of `fn_spec_draft`, which the register port never passes on because it refuses depth 0 ("Coverage in CI" in `doc/verification.rst`) |
| Faults that meet a squash | a fault found in the cycle a squash of its context starts, or during the squash, carries the squashed epoch and is dropped like every old-epoch error, as the meeting points of the specification say. The fault unit counts these drops, but no register shows the count, so the host cannot see them (`tb_fn_sched_squash_fault`) |
| Rotation rate | the order-m stage has 128 adders, so a pass takes 2 / max(m, 8) 64-channel token blocks per cycle (0.071 at m = 28), and the two TB write lanes cap any pass at 0.25. The 1,792-channel ROTATE still fits its MATMUL (`doc/uarch/rot.rst`) |
| Decompressor rate at small blocks | rows shorter than 2,048 / G input channels stream below full rate, because the codebook writer loads one beat at a time ("Rate" in `doc/uarch/vqdec.rst`) |
| Rotation overlaps | every pass width is a multiple of 2^k with k at least 1, so odd overlaps (1, 63, 65 channels) cannot be set; the tests use 2, 62 and 66 |
| Vector unit area | 337,140 cells and 54,548 um² after the table functions moved to fixed point (891,561 and 136,024 before), 69% of the tensor engine's 79,503 um², so the aim of half is not reached. The two FP32 multipliers of each lane are now the largest part (`make synth MAIN_BUILD=fn_vec SYN_UNITS=`) |
| CI time | `.ci/run` in a clean clone with an empty HOME passed in 45 minutes 40 seconds on this machine while other work ran beside it, with `make coverage-ci` taking 550 s of that. It has not been timed on the CI machine with the coverage step in |
