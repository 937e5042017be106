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
logic checks for latches, loops and driver faults), `make formal` and the
mutants of the units listed in `dv/mutants_units.list`. `make synth` synthesizes the whole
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
("Layout" in `doc/microarchitecture.rst`), `make eq` proves the control units'
netlists equal to their RTL, and `make gatesim` runs the control units'
testbenches on their netlists ("Equivalence" and "Gate-level simulation" in
`doc/verification.rst`). `make ci` runs the proofs too, but
not yet the coverage (see the known issues). The tools behind each step and their versions are listed in
`tools/README.rst`. The Python reference model needs NumPy and ml-dtypes, which
`.ci/run` installs into `build/venv`.

## Measured results

Each figure names the make target and test that measured it. Targets are those
of the requirements.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| MAC busy, 8-token verify of a 1,024 x 4,096 W4 layer, 400 ns latency, 10% backpressure | at least 85% | 85.5% over the layer on seed 1 after the last timing changes (85.4% to 85.9% over three seeds before them) | `make test` (`tb_fn_npu_perf_verify_layer`) |
| 2 MB weight stream into the WB, same memory model | at least 57 B per cycle | 57.6 to 57.8 B per cycle while it flows, 57.0 to 57.2 over the whole command | `make test` (`tb_fn_dma`) |
| Draft decompression of a 1,024 x 1,024 layer at the top level, G = 32, NMS latency 32 to 256 cycles | 90% of 128 weights per cycle, one codebook read per block per step | span 128: 93.6% with 8 tokens and 94.8% with 1 token; span 1,024: 94.8% and 94.4%. Exactly one read of each codebook per step (64 and 8) on the NMS port and in CB_READS | `make test` (`tb_fn_npu_perf_draft_layer`, `tb_fn_npu_perf_draft_layer_span1024`) |
| Draft decompression, unit alone, same layer | same | 95.8% at span 128, 97.2% at span 1,024 | `make test` (`tb_fn_vqdec_rate`) |
| Restart after a rejection, adaptive parallel mode with KV writes outstanding at the squash | within 100 cycles of the last write response | 14 cycles from the last write response to the first issue by LAST_RESTART, equal to the testbench's own count, and the restarted draft's first read 20 cycles after that response, with the draft's NMS reads outstanding at a rejection at position 0 (`tb_fn_npu_reject0_inflight`, seeds 1 to 3). `tb_fn_npu_restart_target` gave 11 cycles from squash done before LAST_RESTART counted from the write response and was not run again | `make test` (`tb_fn_npu_restart_target`, `tb_fn_npu_reject0_inflight`) |
| Relaunch after an abort, from squash done to first issue | within 100 cycles | 10 to 11 cycles | `make test` (`tb_fn_npu_abort_*`) |
| Rotation output before quantization against float64 | at least 70 dB | 104.4 dB worst over the unit's cases, 101.9 dB worst at the top level (n = 16,384) | `make test` (`tb_fn_rot`, `tb_fn_npu_rotate_full`) |
| ROTATE of the test target's 1,792-channel FFN activation, 8 tokens | no longer than the 512 x 1,792 MATMUL after it (about 8,000 cycles) | 5,995 cycles | `make test` (`tb_fn_rot`) |
| Speculative decoding, token stream against target-only decoding | bit-exact | bit-exact in sequential mode (rotated target) and adaptive parallel mode, with acceptance 100% for the VQ copy of the target and 0% for the random draft, as the model predicts | `make test` (`tb_fn_npu_decode_seq_vq`, `tb_fn_npu_decode_seq_random`, `tb_fn_npu_parallel_*`) |
| Target-only decoding of the rotated test target, 40 generated tokens, tokens and tensors against the reference model | bit-exact | bit-exact, also with a 64-slot KV ring that wraps | `make test-long` (`tb_fn_npu_decode_long`, `tb_fn_npu_decode_long_kv64`) |
| Rotation at the 8B FFN width, 14,336 channels in two overlapping passes, 8 tokens | at least 70 dB, rows bit-exact | 101.66 dB worst, INT8 rows, scales and work rows equal the model, 75,448 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_rotate_14336`) |
| Draft depth 7, adaptive parallel mode with the VQ copy of the test target | bit-exact, every draft accepted | no result yet | `make test-long` (`tb_fn_npu_limit_depth7`) |
| Argmax over 131,072 tokens at eight positions (depth 7, hidden 128, one layer) | bit-exact, every draft accepted | bit-exact: 9 tokens equal target-only decoding, two verifies of eight positions, 7 of 7 drafts accepted, 1,705,105 cycles (seed 1) | `make test-long` (`tb_fn_npu_limit_argmax_131072`) |
| Line and branch coverage of the RTL over the test list | at least 90% each | 99.2% of lines and 98.3% of branches, measured before the decompressor and the rotation unit were added | `make coverage` |
| Formal proofs (FIFO, skid, arbiter, counter matrix, AXI IDs, and the squash rules of the scheduler, DMA and decompressor) | every proof decided | 16 of 16 pass: 14 proved unbounded and the two jobs on read words queued at an abort bounded at 14 cycles (the unbounded engine did not decide them in 30 minutes); every squash rule holds | `make formal` |
| Mutants | every one killed, proved equivalent or waived with a reason | 87 drawn (11 in the squash, epoch, rollback and window-floor logic, 7 in the fixed-point table functions): 68 killed, 12 proved equivalent, 2 waived, 5 open (M059, M062, M064, M066, M096); every squash-logic row settled | `make mutants-ci` (units with open rows left out) |
| Layout of `fn_regs` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 406.7 ps (WC) and 700.5 ps (BC), worst hold slack 60.4 ps (WC) and 17.3 ps (BC), 0 DRC faults. 57,072 cells, 8,261 um², 34.3% utilization, 7.53 mW (WC) and 12.20 mW (BC) at the flow's default activity | `make pnr-fn_regs` |
| Layout of `fn_fault` alone, 2.6 ns at WC and BC | no negative slack, no DRC fault | met: worst setup slack 700.4 ps (WC) and 848.1 ps (BC), worst hold slack 60.0 ps (WC) and 17.2 ps (BC), 0 DRC faults. 1,817 cells, 220 um², 56.1% utilization, 0.23 mW (WC) and 0.38 mW (BC) | `make pnr-fn_fault` |
| Equivalence of the control units' synthesized netlists with the RTL | every unit proved | 4 of 6 proved: `fn_spec` (96 s), `fn_fault` (14 s), `fn_regs` (808 s), `fn_sched` (1,724 s). `fn_vqdec` had no answer within 1,800 s, and `fn_dma` was stopped without one. Routed netlists: `fn_fault` proved (29 s), `fn_regs` no answer within 1,500 s. Measured before `fn_sched` lost its epoch hold input and `fn_dma`'s read side changed, and not run again | `make eq` |
| Control units' testbenches on their synthesized netlists, from unknown state | pass, control outputs known after reset | 5 of 5 pass (`fn_sched`, `fn_spec`, `fn_fault`, `fn_regs`, `fn_vqdec`, seed 1). Measured before `fn_sched` lost its epoch hold input, and not run again | `make gatesim` |
| Vector unit synthesized alone, ASAP7 slow corner, 2.6 ns, after the table functions moved to fixed point | no negative slack, area at most the tensor engine's | +84 ps, 0 failing endpoints. 337,140 cells and 54,548 um² (891,561 cells and 136,024 um² before), 69% of the tensor engine's 79,503 um² | `make synth MAIN_BUILD=fn_vec SYN_UNITS=` |
| Vector unit table functions against float64, every FP32 input | no looser than before (2^-22 relative) | exp 0.630 ulp, reciprocal 0.566 ulp, reciprocal square root 0.577 ulp, each below 2^-23.8 relative; Python and C models equal bit for bit | `make model-test` (`test_table_functions.py`) |
| Whole-design synthesis, ASAP7 slow corner, 2.6 ns, every unit in | no negative slack | -227 ps worst over 5,432 failing endpoints before layout repair, met by the synthesis estimate of the layout (225 ps). 2,249,568 cells, 1,014,795 um² with the RAM macros. Measured before the vector unit's fixed-point table functions and not run again | `make synth` |

## Known issues

Every failing test, missed target and feature not yet built, with its reason.
The failing tests are also in `dv/known_issues.list`, which `make test` reads.
`tb_fn_npu_random_changes` and `tb_fn_npu_reject0_inflight` have left this
table: the first passes on seeds 1 to 3 in `make test` (seeds 4 to 13 run in
`make test-long` as `tb_fn_npu_random_changes_more`), the second on seeds 1 to
3 (see "Speculative runs" in `doc/verification.rst`).

| Item | Reason |
|---|---|
| Mutants M059, M062, M064, M066 and M096 survive | M059 (a fifth decompressor matrix) shows only with five matrices of different block sizes queued, M062 (a fault abort that forgets a planned history read) needs an abort while a history read is planned, M064 (the draft's valid length shown a cycle early) needs a statement of when the length may change, M066 (the weight ring released one word early) needs a ring filled to that word, and M096 is a default self-assignment that no simulation can tell apart, with both waivers taken. The tensor, controller and decompressor units are out of `dv/mutants_units.list` until these are settled ("Mutants" in `doc/verification.rst`) |
| Simulator internal fault in `tb_fn_dma` | now and then the simulator stops `tb_fn_dma` with an internal fault, starts anew and runs far slower, so the run passes its time-out (the message is in `tools/README.rst`). Seen on the loaded machine in the KV and store parts of `tb_fn_dma`, clean and mutated; the same seeds passed when run again |
| Synthesis timing | two path groups still miss 2.6 ns before layout repair, after two rounds of fixes. The scratchpad grant chain (DMA lane FIFO through the bank arbitration to the macro pins and other lanes' registers, -203 ps) needs a registered request stage and a change of the lane protocol. The epoch check of queued read words, added since, sits at the start of this path and has not been synthesized. The decompressor's issue path (-227 ps) fails through unbuffered fan-out of 25 to 89 loads, which layout buffers ("Timing and area" in `doc/microarchitecture.rst`) |
| Layout of the other units | only `fn_regs` and `fn_fault` reached GDS (both met at WC and BC). The runs shared an 8-core machine whose load stayed at 90 to 120 with its memory full, so `fn_regs` took 87 minutes. `fn_sched` reached clock tree synthesis after 101 minutes and `fn_spec` clock tree synthesis after 23 minutes when they were stopped for lack of time. `fn_vqdec` and `fn_dma` were not started. `fn_rot`'s synthesis was stopped by the kernel for lack of memory after 27 minutes, and `fn_spad`'s was stopped after 27 minutes in its first step. Their layout settings are written but have not run ("Layout" in `doc/microarchitecture.rst`) |
| Tensor engine layout | the router was stopped by the kernel for lack of memory in floorplan, 12 minutes into the run (522,727 cells, peak 2.4 GB), and was not repeated |
| Vector unit and whole-block layout | `fn_vec` is not laid out, because the layouts ran while its table functions were being redesigned. `fn_npu` was not tried |
| Equivalence | proved for the synthesized netlists of `fn_spec`, `fn_fault`, `fn_regs` and `fn_sched` and the routed netlist of `fn_fault`. `fn_vqdec` (1,800 s) and the routed `fn_regs` (1,500 s) had no answer within their budgets on the loaded machine, and `fn_dma` was stopped for lack of time after about 630 s without an answer. Each of these fails `make eq` |
| Gate-level simulation of the whole design | a top-level decode on the whole design's netlist was not run, because its synthesis needs up to 13 GB and the machine had less than 2 GB free. The routed netlists were not simulated |
| Layout power | the power figures use the flow's default switching activity, not that of a test |
| Coverage in CI | `make coverage` runs every test again in Verilator and takes 20 to 45 minutes on this machine, so it is not in `make ci`. Its last full run predates the decompressor and the rotation unit |
| Rotation rate | the order-m stage has 128 adders, so a pass takes 2 / max(m, 8) 64-channel token blocks per cycle (0.071 at m = 28), and the two TB write lanes cap any pass at 0.25. The 1,792-channel ROTATE still fits its MATMUL (`doc/uarch/rot.rst`) |
| Decompressor rate at small blocks | rows shorter than 2,048 / G input channels stream below full rate, because the codebook writer loads one beat at a time ("Rate" in `doc/uarch/vqdec.rst`) |
| Rotation overlaps | every pass width is a multiple of 2^k with k at least 1, so odd overlaps (1, 63, 65 channels) cannot be set; the tests use 2, 62 and 66 |
| Vector unit area | 337,140 cells and 54,548 um² after the table functions moved to fixed point (891,561 and 136,024 before), 69% of the tensor engine's 79,503 um², so the aim of half is not reached. The two FP32 multipliers of each lane are now the largest part (`make synth MAIN_BUILD=fn_vec SYN_UNITS=`) |
| Limit sizes not run | KV capacity 8,192 and the FFN in 3,584-channel slices of a 14,336-channel layer have no top-level run. The test decoder cannot be laid out at C = 8,192 and has no sliced FFN program ("Limit sizes" in `doc/verification.rst`) |
| CI time | 13 min 36 s for `.ci/run` in a clean clone on this 8-core machine (test 476 s, mutants 160 s, lint 140 s), inside the half hour that applies now that every unit runs at the top level. Coverage would add 20 to 45 minutes. Measured before the squash proofs, which add about 3.5 minutes of CPU time to `make formal`, and before the second mutant draw, whose 50 rows (eight units in CI) add their tests and proofs to `make mutants-ci`; not measured again |
