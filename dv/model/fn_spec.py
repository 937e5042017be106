"""Run-level model of the speculation controller: launches, verification and commits."""
import numpy as np

from fn_machine import Region

MODE_TARGET_ONLY, MODE_SEQUENTIAL, MODE_PARALLEL, MODE_TREE = range(4)
MAX_NODES = 7
MAX_CHILDREN = 4


class TreeShape:
    """Draft nodes 1 to n of a tree and the parent of each, node 0 being the root."""

    def __init__(self, parents):
        self.parents = [0] + list(parents)
        self.n = len(parents)

    @classmethod
    def from_register(cls, value):
        count = value & 7
        return cls([(value >> 4 * node) & 7 for node in range(1, count + 1)])

    @classmethod
    def chain(cls, count):
        return cls(range(count))

    def register(self):
        """TREE_SHAPE value, with zero in the fields of nodes above n."""
        value = self.n
        for node in range(1, self.n + 1):
            value |= self.parents[node] << 4 * node
        return value

    def problem(self):
        """Why a TREE_SHAPE write of this shape is refused, or None."""
        if not 1 <= self.n <= MAX_NODES:
            return f"node count {self.n}"
        for node in range(1, self.n + 1):
            if self.parents[node] >= node:
                return f"parent of node {node} is {self.parents[node]}"
        for node in range(self.n + 1):
            if len(self.children(node)) > MAX_CHILDREN:
                return f"node {node} has more than four children"
        return None

    def __eq__(self, other):
        return self.parents == other.parents

    def __repr__(self):
        return f"TreeShape({self.parents[1:]})"

    def children(self, node):
        return [child for child in range(1, self.n + 1) if self.parents[child] == node]

    def depth(self, node):
        depth = 0
        while node:
            node = self.parents[node]
            depth += 1
        return depth

    def ancestors(self, node):
        """The nodes from the root down to node's parent."""
        out = []
        while node:
            node = self.parents[node]
            out.append(node)
        return out[::-1]

    @property
    def height(self):
        return max((self.depth(node) for node in range(1, self.n + 1)), default=0)

    @property
    def main_chain(self):
        """k0: nodes 1 to k0 each have the node before them as parent."""
        length = 0
        while length < self.n and self.parents[length + 1] == length:
            length += 1
        return length

    def trimmed(self, limit):
        return TreeShape(self.parents[1:min(self.n, limit) + 1])

    def level_lanes(self, level):
        """Nodes at depth level that have children, in index order."""
        return [node for node in range(1, self.n + 1)
                if self.depth(node) == level and self.children(node)]

    def level_slots(self):
        """Region slot offset of every node that has children, levels after one another."""
        slots = {0: 0}
        for level in range(1, self.height):
            for node in self.level_lanes(level):
                slots[node] = len(slots)
        return slots

    def level_region(self, level, base):
        """Region of the draft's level step (level 1 onwards) with the root at slot base."""
        slots = self.level_slots()
        lanes = self.level_lanes(level)
        slot_offset = [0] * 8
        for node, slot in slots.items():
            slot_offset[slot] = self.depth(node)
        visible = np.zeros((8, 8), dtype=bool)
        for lane, node in enumerate(lanes):
            for seen in self.ancestors(node) + [node]:
                visible[lane, slots[seen]] = True
        return Region(base, [level] * len(lanes), slot_offset, visible), base + slots[lanes[0]]

    def verify_region(self, lt, pending):
        """Region of the target verify at Lt with the pending lanes, the root and nodes 1 to n."""
        offsets = list(range(pending + 1)) + [pending + self.depth(node)
                                               for node in range(1, self.n + 1)]
        visible = np.zeros((8, 8), dtype=bool)
        for lane in range(pending + 1):
            visible[lane, :lane + 1] = True
        for node in range(1, self.n + 1):
            lane = pending + node
            visible[lane, :pending + 1] = True
            for seen in self.ancestors(node)[1:] + [node]:
                visible[lane, pending + seen] = True
        return Region(lt, offsets, offsets, visible)


class Run:
    """One run. target(tokens, position, floor) and draft(...) return one token per lane. In
    tree mode they also take region= for the tree steps, and the draft takes ranks=True to give
    the best four tokens of each lane. changes maps a round (the number of target steps after
    the prompt steps before it) to the settings that hold from that round on: mode, depth,
    shape (a TreeShape) and draft (an index into drafts, a switch of draft program)."""

    def __init__(self, target, draft, prompt, mode=0, depth=1, max_tokens=0, eos=None,
                 shape=None, changes=None, drafts=None, windows=None, seed=0, draft_seed=None):
        self.target = target
        self.draft = draft
        self.drafts = drafts if drafts is not None else [draft]
        self.windows = windows
        self.history = list(prompt)
        self.prompt_len = len(prompt)
        self.mode = mode
        self.depth = depth
        self.shape = shape if shape is not None else TreeShape([0])
        self.changes = changes or {}
        self.max_tokens = max_tokens
        self.eos = eos
        # Each context starts from its KV_SEED_LEN, at most PROMPT_LEN - 1
        self.seed = min(seed, self.prompt_len - 1)
        self.draft_seed = self.seed if draft_seed is None else min(draft_seed, self.prompt_len - 1)
        self.committed = 0
        self.draft_valid = 0
        self.draft_floor = 0
        self.accepted = 0
        self.rejected = 0
        self.squashes = 0
        self.steps = {0: [], 1: []}
        self.launches = []
        self.rounds = 0
        self.verifies = 0
        self.trees = 0
        self.offchain = 0
        self.lower_ranks = 0
        self.pending_lanes = 0
        self.trimmed = 0
        self.modes = {mode}
        self.initial_mode = mode
        self.initial_depth = depth
        self.round_starts = []
        self.target_launches = []
        self.prompted = False
        self.done = False

    @property
    def generated(self):
        return len(self.history) - self.prompt_len

    @property
    def pending(self):
        """Committed tokens without a target KV entry yet, r."""
        return len(self.history) - 1 - self.committed

    @property
    def round_marks(self):
        """For each round R from 1, the STEPS value while the target step of round R - 1 is in
        flight, GENERATED at that round's start, and whether an adaptive parallel round came
        before, which makes the STEPS value depend on timing."""
        marks = {}
        for number in range(1, min(len(self.round_starts), len(self.target_launches)) + 1):
            timed = any(start[1] == MODE_PARALLEL for start in self.round_starts[:number])
            marks[number] = (self.target_launches[number - 1],
                             self.round_starts[number - 1][0], timed)
        return marks

    def _launch(self, ctx, tokens, position, region=None, ranks=False):
        floor = 0 if ctx == 0 else self.draft_floor
        if ctx == 0 and self.prompted:
            self.target_launches.append(len(self.launches))
        self.steps[ctx].append((position, len(tokens), floor))
        self.launches.append((ctx, list(tokens), position, floor, region))
        step = self.target if ctx == 0 else self.draft
        if region is None and not ranks:
            return step(tokens, position, floor)
        return step(tokens, position, floor, region=region, ranks=ranks)

    def _prompt(self, ctx):
        last = None
        for start in range(self.seed if ctx == 0 else self.draft_seed, self.prompt_len, 8):
            chunk = self.history[start:min(start + 8, self.prompt_len)]
            last = self._launch(ctx, chunk, start)[-1]
        return last

    def _commit(self, tokens):
        """Appends tokens, cut by MAX_TOKENS and EOS; returns how many were committed."""
        kept = []
        for token in tokens:
            if self.max_tokens and self.generated + len(kept) >= self.max_tokens:
                break
            kept.append(token)
            if self.eos is not None and token == self.eos:
                break
        self.history += kept
        self.committed = len(self.history) - 1
        if (self.max_tokens and self.generated >= self.max_tokens) or \
                (self.eos is not None and kept and kept[-1] == self.eos):
            self.done = True
        return len(kept)

    def _apply_changes(self, ahead):
        change = self.changes.get(self.rounds)
        if not change:
            return ahead
        if self.mode == MODE_PARALLEL and (change.get("mode", self.mode) != self.mode or
                                           "draft" in change):
            ahead = []
            self.draft_valid = min(self.draft_valid, len(self.history) - 1)
        self.mode = change.get("mode", self.mode)
        self.depth = change.get("depth", self.depth)
        self.shape = change.get("shape", self.shape)
        self.modes.add(self.mode)
        if "draft" in change:
            self.draft = self.drafts[change["draft"]]
            window = self.windows[change["draft"]] if self.windows else None
            self.draft_floor = max(0, self.committed - window) if window else 0
            self.draft_valid = self.draft_floor
        return ahead

    def run(self, limit=10000):
        self.draft_valid = self.draft_seed
        first = self._prompt(0)
        if self.mode != 0:
            self._prompt(1)
            self.draft_valid = self.prompt_len
        self._commit([first])
        self.committed = self.prompt_len
        self.prompted = True
        ahead = []
        while not self.done and limit > 0:
            limit -= 1
            ahead = self._apply_changes(ahead)
            self.round_starts.append((self.generated, self.mode, self.pending))
            self.rounds += 1
            lt = self.committed
            lead = self.history[lt:-1]
            self.pending_lanes += len(lead)
            c = self.history[-1]
            if self.mode == MODE_TARGET_ONLY:
                self._commit([self._launch(0, lead + [c], lt)[len(lead)]])
                continue
            if self.mode == MODE_TREE:
                self._tree(lt, lead, c)
                continue
            root = lt + len(lead)
            drafts = ahead if ahead else self._draft_batch(root, c,
                                                           min(self.depth, 7 - len(lead)))
            ahead = []
            verify = self._launch(0, lead + [c] + drafts, lt)[len(lead):]
            self.verifies += 1
            a = 0
            while a < len(drafts) and drafts[a] == verify[a]:
                a += 1
            bonus = verify[a]
            self.accepted += a
            self.rejected += len(drafts) - a
            continuing = False
            if self.mode == MODE_PARALLEL and a == len(drafts):
                # The draft drafted on from dk while the target verified
                extra = self._draft_from(root + len(drafts), drafts[-1], self.depth)
                if extra[0] == bonus:
                    continuing = True
                    ahead = extra[1:] + self._draft_from(root + len(drafts) + len(extra),
                                                         extra[-1], 1)
                else:
                    self.squashes += 1
            elif self.mode == MODE_PARALLEL:
                self.squashes += 1
            # Every verify that discards the parallel drafts counts here. The controller counts
            # only those that stop a draft step in flight, so SQUASHES is at most this.
            committed = self._commit(drafts[:a] + [bonus])
            if a < len(drafts) or (self.mode == MODE_PARALLEL and not continuing):
                self.draft_valid = min(self.draft_valid, self.committed)
            if committed < a + 1:
                ahead = []
            if continuing and not self.done:
                ahead = ahead[:self.depth]
        return self.history

    def _catch_up(self, upto):
        while self.draft_valid < upto:
            chunk = self.history[self.draft_valid:min(self.draft_valid + 8, upto)]
            self._launch(1, chunk, self.draft_valid)
            self.draft_valid += len(chunk)

    def _draft_from(self, position, token, count):
        out = []
        for _ in range(count):
            token = self._launch(1, [token], position)[0]
            self.draft_valid = position + 1
            out.append(token)
            position += 1
        return out

    def _draft_batch(self, root, c, count):
        self._catch_up(root)
        return self._draft_from(root, c, count)

    # Tree mode

    def _tree(self, lt, lead, c):
        root = lt + len(lead)
        shape = self.shape.trimmed(7 - len(lead))
        if shape.n < self.shape.n:
            self.trimmed += 1
        tokens = self._draft_tree(shape, root, c)

        results = self._launch(0, lead + [c] + tokens[1:], lt,
                               region=shape.verify_region(lt, len(lead)))[len(lead):]
        self.verifies += 1
        self.trees += 1
        path = walk(shape, tokens, results)
        m = 0
        while m < len(path) and path[m] == m + 1:
            m += 1
        a = len(path)
        self.accepted += a
        self.rejected += shape.n - a
        self.offchain += a - m
        self.lower_ranks += sum(shape.children(shape.parents[node]).index(node) > 0
                                for node in path)
        kept = self._commit([tokens[node] for node in path] + [results[path[-1] if path else 0]])
        self.committed = root + 1 + min(m, kept - 1)

    def _draft_tree(self, shape, root, c):
        """Token of every node, the root's first, from the level-0 step and the level steps."""
        while root - self.draft_valid > 7:
            chunk = self.history[self.draft_valid:self.draft_valid + 8]
            self._launch(1, chunk, self.draft_valid)
            self.draft_valid += 8
        behind = self.history[self.draft_valid:root]
        ranks = self._launch(1, behind + [c], self.draft_valid, ranks=True)[-1]
        self.draft_valid = root + 1
        tokens = [c] + [None] * shape.n
        for rank, child in enumerate(shape.children(0)):
            tokens[child] = ranks[rank]
        for level in range(1, shape.height):
            lanes = shape.level_lanes(level)
            region, position = shape.level_region(level, root)
            results = self._launch(1, [tokens[node] for node in lanes], position,
                                   region=region, ranks=True)
            for node, ranks in zip(lanes, results):
                for rank, child in enumerate(shape.children(node)):
                    tokens[child] = ranks[rank]
        return tokens


def walk(shape, tokens, results):
    """Accepted path from the root: at node x the child whose token is T(x) is taken."""
    path = []
    node = 0
    while True:
        following = [child for child in shape.children(node)
                     if tokens[child] == results[node]]
        if not following:
            return path
        node = following[0]
        path.append(node)


def random_shape(rng, count=None):
    """A legal shape of count nodes (1 to 7 at random when None)."""
    count = count or int(rng.integers(1, MAX_NODES + 1))
    parents = []
    for node in range(1, count + 1):
        choices = [parent for parent in range(node)
                   if parents.count(parent) < MAX_CHILDREN]
        parents.append(int(rng.choice(choices)))
    return TreeShape(parents)


# Shapes of the case generator
SHAPES = {
    "chain": TreeShape([0, 1, 2, 3, 4, 5, 6]),
    "wide": TreeShape([0, 0, 0, 0]),
    "deep": TreeShape([0, 1, 2, 3, 0, 1, 2]),
    "side": TreeShape([0, 1, 0, 2, 3, 3, 5]),
}
