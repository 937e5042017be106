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
  softmax, residual add, quantization and transposes, with table-plus-polynomial
  exp, reciprocal and reciprocal square root.
- DMA with two 256-bit LPDDR read managers and one write manager, 16 bursts of
  512 B outstanding each, 2-D moves, gathers, weight and KV streams into rings
  and KV ring appends.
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

It runs `make lint` (Verilator `-Wall` and slang on every build), `make test`
(every test in `dv/tests.list` in the simulator, with fixed seeds), `make elab`
(synthesis logic checks for latches, loops and driver faults) and the mutants of
the units listed in `dv/mutants_units.list`. `make synth` synthesizes the whole
design at the ASAP7 slow corner with the RAM macros timed and each unit kept
apart, so its reports give every unit's cells, area and worst paths, and `make model` runs the Murphi models of the
squash protocol. `make test-long` runs the tests of `dv/tests_long.list`, which
take too long for CI, such as decoding 40 tokens. `make test SIM=verilator` runs
the list of `make test` in Verilator (see "Verilator runs" in
`doc/verification.rst`). The tools behind each step and their versions are listed in
`tools/README.rst`. The Python reference model needs NumPy and ml-dtypes, which
`.ci/run` installs into `build/venv`.

## Measured results

Each figure names the make target and test that measured it. Targets are those
of the requirements.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| MAC busy, 8-token verify of a 1,024 x 4,096 W4 layer, 400 ns latency, 10% backpressure | at least 85% | 85.7% over the layer (85.4% to 85.9% over three seeds), 81.7% over the whole run | `make test` (`tb_fn_npu_perf_verify_layer`) |
| 2 MB weight stream into the WB, same memory model | at least 57 B per cycle | 57.6 to 57.8 B per cycle while it flows, 57.0 to 57.2 over the whole command | `make test` (`tb_fn_dma`) |
| Target-only decoding of the test target, 40 generated tokens, tokens and tensors against the reference model | bit-exact | bit-exact, also with a 64-slot KV ring that wraps | `make test-long` (`tb_fn_npu_decode_long`, `tb_fn_npu_decode_long_kv64`) |
| Relaunch after an abort, from squash done to first issue | within 100 cycles | 10 to 11 cycles | `make test` (`tb_fn_npu_abort_*`) |
| Restart after a rejection | within 100 cycles | not measured, adaptive parallel mode is not built | |
| Draft decompression rate, 1,024 x 1,024 layer | 90% of 128 weights per cycle | 95.8% at span 128 and 97.2% at span 1,024 (G = 32), NMS latency 32 to 256 cycles | `make test` (`tb_fn_vqdec_rate`) |
| Rotation error against float64 | at least 70 dB | above 70 dB in the reference model with an uneven overlap, the rotation unit is not built | `make model-test` |
| Full-design synthesis, ASAP7 slow corner, 2.6 ns | no negative slack | -608 ps worst and -2,042,740 ps total before layout repair, met by the synthesis estimate of the layout (9 ps). 1,842,224 cells, 924,082 um² with the RAM macros | `make synth` |

## Known issues

Every failing test, missed target and feature not yet built, with its reason.
No test in `dv/tests.list` fails, so `dv/known_issues.list` is empty.

| Item | Reason |
|---|---|
| Draft decompressor (`fn_vqdec`) | rows shorter than 2,048 / G input channels stream below full rate, because the codebook writer loads one beat at a time ("Rate" in `doc/uarch/vqdec.rst`) |
| Rotation unit (`fn_rot`) | not built yet, so a ROTATE never issues. The decode tests use a target without rotation (`gen_case.py --no-rotate`) |
| Adaptive parallel mode, squash requests and the draft window floor | not built in `fn_spec`. A run in that mode runs target-only, and a draft program switch does not move the window floor |
| Speculative decoding at the top level | a decode case in sequential mode (`gen_case.py --mode=1`) faults the draft at decode with cause 4 (TB window) on its fifth instruction, a VECTOR transpose whose unused `src_b` is 0, below the draft's TB window, so no DLOAD is reached. Sequential mode is tested in the speculation controller's own testbench and in the reference model only |
| Synthesis timing | the netlist misses 2.6 ns before layout repair, mostly in the FP32 multiplier's first stage inside the vector unit and the tensor drain, the DMA read alignment select and the scheduler's operand check ("Timing and area" in `doc/microarchitecture.rst`). The full design was not synthesized again after the last timing fixes |
| Layout and equivalence (`make pnr`) | the layout flow and the equivalence check of the netlist are not set up yet |
| Coverage and formal targets | not set up yet. They join CI once every unit runs at the top level |
| Vector unit area | 821,584 cells, most of it one exp and one reciprocal datapath per lane, which the numerics need at 16 elements per cycle |
| Mutants | 27 of the 30 are drawn. Three wait for the decompressor and the rotation unit |
| CI time | 9 to 11 minutes on a shared 8-core machine, against the aim of ten. The decode tests and the mutant equivalence proofs take most of it |
