"""Tree mode of the run model, and step regions of the machine model."""
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_decoder as fd  # noqa: E402
import fn_machine as fm  # noqa: E402
import fn_spec  # noqa: E402
import fn_vector as fv  # noqa: E402
from fn_spec import TreeShape  # noqa: E402

PROMPT = [3, 7, 1, 9, 4]
SEED = 0x0123_4567_89AB_CDEF


class ToyContext:
    """A context whose KV ring keeps the (position, token) pair appended at each slot. A lane's
    logits are drawn from the pairs it sees, so reading a wrong slot changes its result. Logits
    are small integers, so ties are common. A draft adds its own integer noise to the target's
    logits, and in stochastic mode both add the same Gumbel noise of the sampled entry."""

    def __init__(self, vocab=10, capacity=64, noise=0, salt=0, stochastic=False):
        self.vocab = vocab
        self.capacity = capacity
        self.noise = noise
        self.salt = salt
        self.stochastic = stochastic
        self.ring = {}

    def keys(self, seen, position):
        pairs = [value for pair in seen for value in pair]
        logits = np.random.default_rng([1] + pairs).integers(-3, 4, self.vocab).astype(float)
        if self.noise:
            rng = np.random.default_rng([2, self.salt] + pairs)
            logits += rng.integers(-self.noise, self.noise + 1, self.vocab)
        if self.stochastic:
            logits = logits / 2 + np.random.default_rng([3, position + 1]).gumbel(size=self.vocab)
        return logits

    def __call__(self, tokens, position, floor, region=None, ranks=False):
        region = region or fm.Region.chain(position)
        count = len(tokens)
        lanes = region.lane_positions(count)
        span = self.capacity - 16
        for lane, token in enumerate(tokens):
            self.ring[(position + lane) % self.capacity] = (lanes[lane], token)
        start = max(floor, min(lanes) - span + 1)
        out = []
        for lane in range(count):
            seen = []
            for slot in range(start, position + count):
                if slot < region.base:
                    if slot >= max(floor, lanes[lane] - span + 1):
                        seen.append(self.ring[slot % self.capacity])
                elif region.visible[lane, slot - region.base]:
                    seen.append(self.ring[slot % self.capacity])
            keys = self.keys(seen, lanes[lane])
            order = [int(index) for index in np.argsort(-keys, kind="stable")[:4]]
            out.append(order if ranks else order[0])
        return out


def toy_pair(noise, stochastic=False, salt=0):
    return (ToyContext(stochastic=stochastic),
            ToyContext(noise=noise, salt=salt, stochastic=stochastic))


def target_only(stochastic, tokens):
    return fn_spec.Run(ToyContext(stochastic=stochastic), None, PROMPT,
                       max_tokens=tokens).run()


# Shapes and the path walk

def test_shape_register_and_legality():
    shape = TreeShape([0, 1, 0, 2, 3, 3, 5])
    value = shape.register()
    assert value == 0x5332_0107
    assert TreeShape.from_register(value) == shape
    assert TreeShape.from_register(0x7777_7701) == TreeShape([0]), "fields above n unchecked"
    assert TreeShape([0, 0, 0, 0]).problem() is None
    assert TreeShape([]).problem() is not None
    assert TreeShape([0, 2]).problem() is not None
    assert TreeShape([0, 0, 0, 0, 0]).problem() is not None
    assert TreeShape([0, 1, 1, 1, 1, 1]).problem() is not None
    assert shape.main_chain == 2 and shape.height == 3
    assert TreeShape.chain(7).main_chain == 7


def test_walk_follows_the_matching_child():
    shape = TreeShape([0, 1, 0, 2, 3, 3, 5])
    tokens = [50, 11, 12, 13, 14, 15, 16, 17]
    # T(root) picks node 3, T(3) picks node 6 (its second child), T(6) matches nothing
    results = [13, 0, 0, 16, 0, 0, 0, 0]
    assert fn_spec.walk(shape, tokens, results) == [3, 6]
    results = [11, 12, 14, 0, 99, 0, 0, 0]
    assert fn_spec.walk(shape, tokens, results) == [1, 2, 4]
    assert fn_spec.walk(shape, tokens, [99] * 8) == []


def test_walk_takes_one_child_among_equal_siblings():
    # A draft lane with fewer than four ranked channels gives several children token 0
    tokens = [50, 0, 0, 0, 0]
    assert fn_spec.walk(TreeShape([0, 0]), tokens, [0, 83, 57]) == [1]
    assert fn_spec.walk(TreeShape([0, 0, 0, 0]), tokens, [0, 83, 57, 57, 57]) == [1]
    assert fn_spec.walk(TreeShape([0, 0, 1, 1]), tokens, [0, 0, 0, 0, 0]) == [1, 3]


def test_tree_of_equal_siblings_accepts_one_node():
    # Every child carries token 0, and the target gives 0 only at the first tree's root
    following = {1: 64, 64: 0, 0: 26}

    def target(tokens, position, floor, region=None, ranks=False):
        return [following.get(token, (token * 7 + 3) % 128) for token in tokens]

    def draft(tokens, position, floor, region=None, ranks=False):
        return [[0, 0, 0, 0] for _ in tokens] if ranks else [0] * len(tokens)

    prompt = [61, 1]
    expected = fn_spec.Run(target, None, prompt, max_tokens=6).run()
    assert expected[2:5] == [64, 0, 26]
    for shape in (TreeShape([0, 0]), fn_spec.SHAPES["wide"]):
        run = fn_spec.Run(target, draft, prompt, mode=fn_spec.MODE_TREE, shape=shape,
                          max_tokens=6)
        assert run.run() == expected
        assert run.accepted == 1
        assert run.rejected == run.trees * shape.n - 1


def test_top_four_is_largest_first_with_ties_to_the_lower_channel():
    machine = fm.Machine()
    logits = np.zeros((9, 8), dtype=np.float32)
    logits[:, 0] = [1, 3, 3, -0.0, 0.0, 3, np.nan, 2, 3]
    logits[:, 1] = [-0.0, 0.0, -1, -1, np.nan, -0.0, -2, -3, -4]
    logits[:, 2] = [np.nan] * 9
    logits[:, 4] = [np.nan, np.nan, np.nan, -np.inf] + [np.nan] * 5
    logits[:, 5] = [np.nan, 5, np.nan, np.nan, 7] + [np.nan] * 4
    machine.fold_argmax(0, logits)
    machine.op_handoff(0, None, None, None, None, [], 0)
    assert machine.ranks[0][0] == [1, 2, 5, 8]
    assert machine.ranks[0][1] == [0, 1, 5, 2], "+0 and -0 are equal"
    assert machine.ranks[0][2] == [0, 0, 0, 0], "a NaN never takes a rank"
    assert machine.ranks[0][3] == [0, 1, 2, 3]
    assert machine.ranks[0][4] == [3, 0, 0, 0], "-inf takes an empty rank"
    assert machine.ranks[0][5] == [4, 1, 0, 0], "empty ranks read as channel 0"


def test_top_four_of_race_keys_uses_each_lane_position():
    race = fd.sampling_race(SEED, 0x3F80_0000)
    logits = np.random.default_rng(4).standard_normal((64, 8)).astype(np.float32)
    positions = [20, 21, 21, 21, 22, 23, 22, 24]
    keys = race(logits, positions)
    for lane, position in enumerate(positions):
        assert (keys[:, lane] == race(logits, position - lane)[:, lane]).all()
    machine = fm.Machine()
    machine.race = race
    machine.fold_argmax(0, logits, positions)
    machine.op_handoff(0, None, None, None, None, [], 0)
    for lane in range(8):
        order = np.argsort(-keys[:, lane], kind="stable")[:4]
        assert machine.ranks[0][lane] == [int(index) for index in order]


@pytest.mark.parametrize("seed", range(40))
def test_trimmed_tree_is_legal(seed):
    shape = fn_spec.random_shape(np.random.default_rng(seed))
    assert shape.problem() is None
    for pending in range(7):
        trimmed = shape.trimmed(7 - pending)
        assert trimmed.problem() is None
        assert trimmed.n == min(shape.n, 7 - pending)
        assert trimmed.parents == shape.parents[:trimmed.n + 1]
        region = trimmed.verify_region(100, pending)
        assert max(region.lane_offset) <= 7 and pending + 1 + trimmed.n <= 8


def test_verify_and_level_regions():
    shape = TreeShape([0, 1, 0, 2, 3, 3, 5])
    region = shape.trimmed(5).verify_region(40, 2)
    assert region.lane_positions() == [40, 41, 42, 43, 44, 43, 45, 44]
    assert region.visible[0, :1].all() and not region.visible[0, 1:].any()
    # node 4 (lane 6) sees the pending lanes, the root, nodes 1 and 2 and itself
    assert [int(bit) for bit in region.visible[6]] == [1, 1, 1, 1, 1, 0, 1, 0]
    # node 5 (lane 7) sees the pending lanes, the root, node 3 and itself
    assert [int(bit) for bit in region.visible[7]] == [1, 1, 1, 0, 0, 1, 0, 1]
    # level 2: nodes 2 and 5 have children, after the level-1 nodes 1 and 3 at slots 1 and 2
    level, position = shape.level_region(2, 60)
    assert position == 63 and level.lane_positions(2) == [62, 62]
    assert level.slot_offset[:5] == [0, 1, 1, 2, 2]
    assert [int(bit) for bit in level.visible[0][:5]] == [1, 1, 0, 1, 0]
    assert [int(bit) for bit in level.visible[1][:5]] == [1, 0, 1, 0, 1]


# Runs on the toy contexts

def check_run(run, stochastic, tokens):
    history = run.run()
    assert history == target_only(stochastic, tokens)
    assert len(history) == run.committed + run.pending + 1
    return history


def rounds(run):
    """Target steps after the prompt steps, with the pending count at each one's round."""
    steps = [launch for launch in run.launches if launch[0] == 0][-len(run.round_starts):]
    return [(step, start[2]) for step, start in zip(steps, run.round_starts)]


@pytest.mark.parametrize("stochastic", [False, True])
@pytest.mark.parametrize("seed", range(12))
def test_tree_stream_equals_target_only_for_random_shapes(seed, stochastic):
    rng = np.random.default_rng(seed)
    for noise in (1, 3, 20):
        target, draft = toy_pair(noise, stochastic, salt=seed)
        shape = fn_spec.random_shape(rng)
        run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, max_tokens=40)
        check_run(run, stochastic, 40)
        assert run.trees == run.verifies > 0
        for (ctx, tokens, position, _, region), pending in rounds(run):
            assert region is not None and len(tokens) == pending + 1 + min(shape.n, 7 - pending)
            assert region.lane_positions(pending + 1) == list(range(position,
                                                                    position + pending + 1))


@pytest.mark.parametrize("stochastic", [False, True])
@pytest.mark.parametrize("nodes", range(1, 8))
def test_chain_shape_verifies_as_sequential_mode(nodes, stochastic):
    runs = []
    for mode in (1, 3):
        target, draft = toy_pair(2, stochastic, salt=nodes)
        run = fn_spec.Run(target, draft, PROMPT, mode=mode, depth=nodes,
                          shape=TreeShape.chain(nodes), max_tokens=40)
        runs.append((check_run(run, stochastic, 40), run))
    (sequential_tokens, sequential), (tree_tokens, tree) = runs
    assert tree_tokens == sequential_tokens
    assert (tree.accepted, tree.rejected, tree.verifies) == \
        (sequential.accepted, sequential.rejected, sequential.verifies)
    assert tree.offchain == 0 and tree.pending_lanes == 0
    verify_steps = [[(tokens, position) for ctx, tokens, position, _, _ in run.launches if ctx == 0]
                    for run in (sequential, tree)]
    assert verify_steps[0] == verify_steps[1]


def test_pending_tokens_lead_every_target_step():
    target, draft = toy_pair(3, salt=5)
    run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=fn_spec.SHAPES["wide"],
                      max_tokens=60)
    history = check_run(run, False, 60)
    assert run.offchain > 0 and run.pending_lanes == run.offchain - run.pending
    assert any(pending for _, pending in rounds(run))
    for ((_, tokens, position, _, region), pending), start in zip(rounds(run),
                                                                   run.round_starts):
        # The step starts at the KV length with the pending tokens, then c, the last token
        # committed before it
        assert 0 <= pending <= 6
        assert position + pending == run.prompt_len + start[0] - 1
        assert tokens[:pending + 1] == history[position:position + pending + 1]
        assert region.lane_positions(pending + 1) == list(range(position,
                                                                position + pending + 1))
    assert run.committed + run.pending + 1 == len(history)


@pytest.mark.parametrize("mode", [0, 1, 2])
def test_leaving_tree_mode_keeps_the_pending_tokens(mode):
    shape = fn_spec.SHAPES["wide"]
    for salt in range(40):
        target, draft = toy_pair(3, salt=salt)
        probe = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, max_tokens=30)
        probe.run()
        pending = [number for number, start in enumerate(probe.round_starts) if start[2]]
        if pending:
            break
    else:
        pytest.fail("no tree left tokens pending")
    change = pending[0]
    target, draft = toy_pair(3, salt=salt)
    run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, depth=7, max_tokens=30,
                      changes={change: {"mode": mode}})
    check_run(run, False, 30)
    (_, tokens, position, _, region), lead = rounds(run)[change]
    assert region is None and lead == probe.round_starts[change][2]
    if mode == 0:
        assert len(tokens) == lead + 1
    else:
        assert len(tokens) == lead + 1 + 7 - lead, "drafts capped at 7 - r"
    # The pending lanes are gone after that step
    assert rounds(run)[change + 1][1] == 0


def test_trees_are_trimmed_to_seven_minus_pending():
    target, draft = toy_pair(3, salt=2)
    run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=fn_spec.SHAPES["side"],
                      max_tokens=80)
    check_run(run, False, 80)
    assert run.trimmed == sum(1 for _, pending in rounds(run) if pending) > 0
    for (_, tokens, _, _, _), pending in rounds(run):
        assert len(tokens) == 8, "seven nodes, or 7 - r nodes after r pending lanes"


@pytest.mark.parametrize("stochastic", [False, True])
@pytest.mark.parametrize("seed", range(6))
def test_changes_take_effect_at_the_next_tree(seed, stochastic):
    rng = np.random.default_rng(100 + seed)
    target, draft = toy_pair(2, stochastic, salt=seed)
    second = ToyContext(noise=6, salt=seed + 50, stochastic=stochastic)
    changes = {}
    for number in sorted(rng.choice(np.arange(1, 30), 8, replace=False)):
        change = {}
        pick = int(rng.integers(4))
        if pick == 0:
            change["mode"] = int(rng.integers(4))
            change["depth"] = 7 if change["mode"] == 1 else int(rng.integers(1, 8))
        elif pick == 1:
            change["shape"] = fn_spec.random_shape(rng)
        elif pick == 2:
            change["draft"] = int(rng.integers(2))
        else:
            change["mode"] = 3
        changes[int(number)] = change
    shape = fn_spec.random_shape(rng)
    run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, max_tokens=50,
                      changes=changes, drafts=[draft, second], windows=[48, 48])
    check_run(run, stochastic, 50)
    mode = 3
    for number, ((_, tokens, _, _, region), pending) in enumerate(rounds(run)):
        change = changes.get(number, {})
        mode = change.get("mode", mode)
        shape = change.get("shape", shape)
        assert run.round_starts[number][1] == mode
        if mode == 3:
            assert region is not None and len(tokens) == pending + 1 + min(shape.n, 7 - pending)
        else:
            assert region is None


# Step regions of the machine model

def chain_inputs(seed, capacity=64):
    rng = np.random.default_rng(seed)
    position = int(rng.integers(0, 200))
    floor = int(rng.integers(0, position + 1)) if rng.integers(2) else 0
    count = int(rng.integers(1, 9))
    start = max(floor, position - (capacity - 16) + 1)
    rows = position + count - start
    x = (rng.standard_normal((rows, 8)) * 4).astype(np.float32)
    if seed % 3 == 0:
        special = np.array([-0.0, 1e-40, -1e-40, np.inf, -np.inf, np.nan, 3e38], dtype=np.float32)
        picks = rng.random((rows, 8)) < 0.2
        x[picks] = rng.choice(special, int(picks.sum()))
    return x, start, position, count, floor


@pytest.mark.parametrize("seed", range(25))
def test_region_softmax_of_a_chain_equals_softmax(seed):
    x, start, position, count, floor = chain_inputs(seed)
    scale = np.float32(0.125)
    expected = fv.softmax(x, scale, start, position, floor, 64)
    positions, kept = fv.region_rows(start, position + count, fm.Region.chain(position), floor, 64)
    got = fv.softmax_region(x, scale, positions, kept)
    lanes = slice(0, count)
    assert (got[:, lanes].view(np.uint32) == expected[:, lanes].view(np.uint32)).all()


@pytest.mark.parametrize("seed", range(10))
def test_region_softmax_ignores_the_slot_order_of_one_position(seed):
    rng = np.random.default_rng(seed)
    shape = fn_spec.random_shape(rng, 7)
    lt = int(rng.integers(20, 300))
    region = shape.verify_region(lt, 0)
    count = shape.n + 1
    start = max(0, lt - 48 + 1)
    positions, kept = fv.region_rows(start, lt + count, region, 0, 64)
    x = (rng.standard_normal((len(positions), 8)) * 4).astype(np.float32)
    scale = np.float32(0.25)
    y = fv.softmax_region(x, scale, positions, kept)
    # Any permutation of the region rows keeps each lane's rows and its result
    order = np.arange(len(positions))
    tail = order[-count:].copy()
    rng.shuffle(tail)
    order[-count:] = tail
    shuffled = fv.softmax_region(x[order], scale, positions[order], kept[order])
    assert (shuffled.view(np.uint32) == y[order].view(np.uint32)).all()
    assert len(set(positions[-count:].tolist())) < count or shape.main_chain == shape.n


def test_region_softmax_refuses_two_rows_of_one_position():
    positions = np.array([10, 11, 11])
    kept = np.zeros((3, 8), dtype=bool)
    kept[:, 0] = True
    with pytest.raises(ValueError):
        fv.softmax_region(np.ones((3, 8), dtype=np.float32), np.float32(1), positions, kept)


def test_chain_region_packs_as_the_package_function():
    # chain_region(p) in fn_pkg: offsets equal to the index, lower-triangular visibility
    value = fm.Region.chain(0x1234).packed()
    assert value >> 112 == 0x1234
    offsets = "".join(f"{lane:03b}" for lane in range(7, -1, -1))
    assert value >> 64 & (1 << 48) - 1 == int(offsets * 2, 2)
    assert value & (1 << 64) - 1 == int("".join(f"{(1 << lane + 1) - 1:08b}"
                                                for lane in range(7, -1, -1)), 2)


def test_window_and_gather_follow_lane_positions():
    machine = fm.Machine()
    machine.config[0].kv_cap_log2 = 6
    shape = TreeShape([0, 1, 2, 0, 4, 5])
    region = shape.verify_region(100, 1)
    step = fm.Step(list(range(8)), 100, 0, region)
    assert step.lane_positions == [100, 101, 102, 103, 104, 102, 103, 104]
    assert machine.window(0, step) == (100 - 48 + 1, 108)
    level, position = shape.level_region(1, 101)
    step = fm.Step([5, 6], position, 0, level)
    assert step.lane_positions[:2] == [102, 102]
    assert machine.window(0, step) == (102 - 48 + 1, position + 2)


# Runs on the test decoders

SMALL = {"hidden": 64, "layers": 1, "ffn": 448, "heads": 1, "rot_k": 4, "rot_m": 28}
TOKENS = 12


def decoders(kind, stochastic, seed=5, vocab=512, inv_temp=0x3F80_0000):
    machine, target_layout, draft_layout = fd.build_pair(
        target_seed=seed, draft_kind=kind, draft_seed=seed + 1, vocab=vocab, rotated=False,
        sizes=SMALL, rope_rows=len(PROMPT) + 60)
    if stochastic:
        machine.race = fd.sampling_race(SEED, inv_temp)
    return (machine, fd.step_function(machine, target_layout),
            fd.step_function(machine, draft_layout))


@pytest.mark.parametrize("stochastic", [False, True])
@pytest.mark.parametrize("kind", ["vq", "random", "coarse"])
def test_decoder_tree_stream_equals_target_only(kind, stochastic):
    machine, target, draft = decoders(kind, stochastic)
    expected = fn_spec.Run(target, None, PROMPT, max_tokens=TOKENS).run()
    rng = np.random.default_rng(len(kind) + stochastic)
    for shape in (fn_spec.SHAPES["side"], fn_spec.random_shape(rng)):
        run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, max_tokens=TOKENS)
        assert run.run() == expected, shape
        if kind == "vq":
            assert run.lower_ranks == 0, "the exact copy's best token is the target's"


def test_reading_a_rejected_entry_changes_the_result():
    machine, target, draft = decoders("vq", False)
    fn_spec.Run(target, None, PROMPT, max_tokens=2).run()
    lt = len(PROMPT) + 1
    shape = TreeShape([0, 1, 0])
    region = shape.verify_region(lt, 0)
    tokens = [40, 41, 42, 43]
    right = list(target(tokens, lt, 0, region=region))
    logits = machine.logits[0][:, 3].copy()
    wrong = fm.Region(region.base, region.lane_offset, region.slot_offset, region.visible.copy())
    wrong.visible[3, 2] = True
    again = list(target(tokens, lt, 0, region=wrong))
    assert again[:3] == right[:3]
    assert not np.array_equal(machine.logits[0][:, 3], logits), "node 3 read node 2's slot"
    # The ring slot of node 2 holds node 2's own entry: the same lanes again give the same result
    assert list(target(tokens, lt, 0, region=region)) == right
    assert np.array_equal(machine.logits[0][:, 3], logits)


@pytest.mark.parametrize("stochastic", [False, True])
def test_coarse_draft_accepts_below_its_best_and_a_tree_beats_a_chain(stochastic):
    """With the coarse draft some accepted nodes are not their parent's first child, and a
    seven-node tree accepts more tokens per verify than a seven-node chain. Sampling runs at
    1/T = 4, because at 1/T = 1 the shared noise outweighs these small models' logits and
    the draft's best sample is so often right that the chain does about as well."""
    per_verify = {}
    for name, shape in (("chain", TreeShape.chain(7)), ("tree", TreeShape([0, 0, 0, 1, 1, 2, 4]))):
        machine, target, draft = decoders("coarse", stochastic, seed=1, vocab=1024,
                                          inv_temp=0x4080_0000)
        run = fn_spec.Run(target, draft, PROMPT, mode=3, shape=shape, max_tokens=24)
        run.run()
        per_verify[name] = run.accepted / run.verifies
        if name == "tree":
            assert run.lower_ranks > 0 and run.offchain > 0
    assert per_verify["tree"] > per_verify["chain"], per_verify


# Case generator

def test_gen_case_writes_a_tree_case(tmp_path):
    import subprocess
    script = os.path.join(os.path.dirname(__file__), "..", "gen_case.py")
    out = tmp_path / "case"
    result = subprocess.run(
        [sys.executable, script, str(out), "--mode=3", "--shape=side", "--draft=coarse",
         "--hidden=64", "--layers=1", "--ffn=448", "--no-rotate", "--no-float", "--tokens=14",
         "--second-draft", "--change=2:shape=wide", "--change=3:mode=1:depth=7",
         "--change=5:mode=3:draft=2", "--change=7:mode=0", "--change=8:mode=3:draft=1"],
        capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr
    expect = {}
    tokens = []
    for line in (out / "expect.txt").read_text().splitlines():
        key, *values = line.split()
        if key == "token":
            tokens.append(int(values[0]))
        else:
            expect[key] = values
    committed = int(expect["committed"][0])
    assert committed + int(expect["pending_end"][0]) + 1 == len(tokens)
    assert int(expect["shape"][0], 16) == fn_spec.SHAPES["side"].register()
    launches = (out / "launches.txt").read_text().splitlines()
    assert len(launches) == int(expect["steps"][0])
    assert int(expect["trees"][0]) == sum(" region " in line and line.startswith("step 0")
                                          for line in launches)
    changes = (out / "changes.txt").read_text().splitlines()
    assert changes[0] == f"round 2 steps {changes_steps(launches, 2)}"
    assert "W b0 4" in changes and "W 00c 71" in changes and "draft 2" in changes
    host = (out / "host.txt").read_text().splitlines()
    assert host.index(f"W b0 {fn_spec.SHAPES['side'].register():x}") < host.index("W c 33")


def changes_steps(launches, number):
    """STEPS while the target step of round number - 1 runs: the steps launched before it."""
    target = [index for index, line in enumerate(launches) if line.startswith("step 0")]
    prompt_steps = 1
    return target[prompt_steps + number - 1]


def test_gen_case_steers_the_first_root_to_equal_siblings(tmp_path):
    import subprocess
    script = os.path.join(os.path.dirname(__file__), "..", "gen_case.py")
    out = tmp_path / "case"
    result = subprocess.run(
        [sys.executable, script, str(out), "--mode=3", "--shape=0x00000002", "--draft=vq",
         "--draft-program=empty", "--root-token=0", "--vocab=128", "--prompt=2", "--tokens=6",
         "--hidden=64", "--layers=0", "--ffn=448", "--no-rotate", "--no-float"],
        capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr
    expect = dict(line.split(None, 1) for line in (out / "expect.txt").read_text().splitlines()
                  if not line.startswith("token") and not line.startswith("vring"))
    tokens = [int(line.split()[1]) for line in (out / "expect.txt").read_text().splitlines()
              if line.startswith("token ")]
    assert int(expect["accepted"]) == 1
    assert int(expect["rejected"]) == 2 * int(expect["trees"]) - 1
    assert tokens[3] == 0 and tokens[4] != 0
    verify = [line for line in (out / "launches.txt").read_text().splitlines()
              if line.startswith("step 0") and " region " in line][0]
    assert verify.endswith(f"tokens {tokens[2]} 0 0")
