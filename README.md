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
take too long for CI, such as decoding 40 tokens. The tools behind each step and their versions are listed in
`tools/README.rst`. The Python reference model needs NumPy and ml-dtypes, which
`.ci/run` installs into `build/venv`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC busy, 8-token verify of a 1,024 x 4,096 W4 layer | 85% | 85.7% over the layer, 81.7% over the whole run (`doc/verification.rst`) | `make test` |
| Draft decompression rate, 1,024 x 1,024 layer | 90% of 128 weights per cycle | not measured yet | |
| Restart after a rejection | 100 cycles | not measured yet | |
| Rotation error | 70 dB | not measured yet | |
| Full-design synthesis, ASAP7 slow corner | 2.6 ns met | worst slack -608 ps and total negative slack -2,042,740 ps (12,443 endpoints) in the netlist before layout repair, where the layout estimate of synthesis leaves 9 ps to spare. 1,842,224 cells and 924,082 um² with the RAM macros | `make synth` |

## Known issues

Every failing test, missed target and feature not yet built, with its reason.

| Item | Reason |
|---|---|
| Draft decompressor (`fn_vqdec`) | not built yet |
| Rotation unit (`fn_rot`) | not built yet |
| Layout (`make pnr`) | the layout flow is not set up yet |
| Synthesis timing (`make synth`) | the netlist misses 2.6 ns before layout repair, mostly in the first stage of the FP32 multiplier, the register port decode and unbuffered selects (see "Timing and area" in `doc/microarchitecture.rst`) |
