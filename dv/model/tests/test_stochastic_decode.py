"""Stochastic decoding through the step programs and the run model."""
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_decoder as fd  # noqa: E402
import fn_sampling  # noqa: E402
import fn_spec  # noqa: E402

SMALL = {"hidden": 64, "layers": 1, "ffn": 448, "heads": 1, "rot_k": 4, "rot_m": 28}
SEED = 0x0123_4567_89AB_CDEF
INV_TEMP = 0x3F80_0000
PROMPT = [17, 250, 3, 99, 411]
TOKENS = 10


def build(kind):
    machine, target_layout, draft_layout = fd.build_pair(
        target_seed=5, draft_kind=kind, draft_seed=6, vocab=512, rotated=False, sizes=SMALL,
        rope_rows=len(PROMPT) + TOKENS + 16)
    return (machine, fd.step_function(machine, target_layout),
            fd.step_function(machine, draft_layout))


def stream(machine, target, draft=None, mode=0, depth=1):
    run = fn_spec.Run(target, draft, PROMPT, mode=mode, depth=depth, max_tokens=TOKENS)
    return run.run(), run


@pytest.mark.parametrize("kind", ["vq", "random"])
def test_speculative_stream_equals_target_only_sampling(kind):
    machine, target, draft = build(kind)
    greedy, _ = stream(machine, target)
    machine.race = fd.sampling_race(SEED, INV_TEMP)
    expected, _ = stream(machine, target)
    assert expected != greedy, "the race gives the argmax stream"
    for mode, depth in ((1, 1), (1, 3), (2, 2), (2, 3)):
        tokens, run = stream(machine, target, draft, mode, depth)
        assert tokens == expected, (mode, depth)
        assert run.accepted + run.rejected > 0
        if kind == "vq":
            assert run.rejected == 0, "the exact copy samples as the target"
    if kind == "random":
        assert run.rejected > 0


def test_race_samples_from_the_lm_head_logits():
    """Every lane of every step of a speculative run is the reference sample over the lane's
    logits, and a target-only run is target-only sampling over its logit rows."""
    machine, target, draft = build("random")
    machine.race = fd.sampling_race(SEED, INV_TEMP)
    lanes = {"steps": 0}
    rows = {}

    def checked(function, ctx):
        def run(tokens, position, floor):
            out = function(tokens, position, floor)
            logits = machine.logits[ctx][:, :len(tokens)].T
            assert list(out) == list(fn_sampling.sample_step(logits, INV_TEMP, SEED, position))
            lanes["steps"] += 1
            if ctx == 0 and len(tokens) == 1:
                rows[position + 1] = logits[0].copy()
            return out
        return run
    stream(machine, checked(target, 0), checked(draft, 1), mode=1, depth=3)
    assert lanes["steps"] > 10
    rows.clear()
    tokens, _ = stream(machine, checked(target, 0))
    first = len(PROMPT) + 1
    matrix = np.stack([rows[entry] for entry in range(first, len(tokens))])
    assert list(fn_sampling.sample_stream(matrix, INV_TEMP, SEED, first)) == tokens[first:]


def test_seed_and_temperature_change_the_stream():
    machine, target, _ = build("vq")
    streams = []
    for seed, inv_temp in ((SEED, INV_TEMP), (SEED ^ 1 << 40, INV_TEMP), (SEED, 0x3E80_0000)):
        machine.race = fd.sampling_race(seed, inv_temp)
        streams.append(stream(machine, target)[0])
    assert streams[0] != streams[1] and streams[0] != streams[2]
    machine.race = fd.sampling_race(SEED, INV_TEMP)
    assert stream(machine, target)[0] == streams[0], "the same settings give the same stream"
