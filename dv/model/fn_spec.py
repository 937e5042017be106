"""Run-level model of the speculation controller: launches, verification and commits."""


class Run:
    """One run; target(tokens, position, floor) and draft(...) return one argmax per token."""

    def __init__(self, target, draft, prompt, mode=0, depth=1, max_tokens=0, eos=None):
        self.target = target
        self.draft = draft
        self.history = list(prompt)
        self.prompt_len = len(prompt)
        self.mode = mode
        self.depth = depth
        self.max_tokens = max_tokens
        self.eos = eos
        self.committed = 0
        self.draft_valid = 0
        self.draft_floor = 0
        self.accepted = 0
        self.rejected = 0
        self.squashes = 0
        self.steps = {0: [], 1: []}
        self.done = False

    @property
    def generated(self):
        return len(self.history) - self.prompt_len

    def _launch(self, ctx, tokens, position):
        floor = 0 if ctx == 0 else self.draft_floor
        self.steps[ctx].append((position, len(tokens), floor))
        step = self.target if ctx == 0 else self.draft
        return step(tokens, position, floor)

    def _prompt(self, ctx):
        last = None
        for start in range(0, self.prompt_len, 8):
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

    def run(self, limit=10000):
        first = self._prompt(0)
        if self.mode != 0:
            self._prompt(1)
            self.draft_valid = self.prompt_len
        self._commit([first])
        self.committed = self.prompt_len
        ahead = []
        while not self.done and limit > 0:
            limit -= 1
            lt = self.committed
            c = self.history[lt]
            if self.mode == 0:
                self._commit([self._launch(0, [c], lt)[0]])
                continue
            drafts = ahead if ahead else self._draft_batch(lt, c)
            ahead = []
            verify = self._launch(0, [c] + drafts, lt)
            a = 0
            while a < len(drafts) and drafts[a] == verify[a]:
                a += 1
            bonus = verify[a]
            self.accepted += a
            self.rejected += len(drafts) - a
            continuing = False
            if self.mode == 2 and a == len(drafts):
                # The draft drafted on from dk while the target verified
                extra = self._draft_from(lt + len(drafts), drafts[-1], self.depth)
                if extra[0] == bonus:
                    continuing = True
                    ahead = extra[1:] + self._draft_from(lt + len(drafts) + len(extra),
                                                         extra[-1], 1)
                else:
                    self.squashes += 1
            elif self.mode == 2:
                self.squashes += 1
            # Every verify that discards the parallel drafts counts here. The controller counts
            # only those that stop a draft step in flight, so SQUASHES is at most this.
            committed = self._commit(drafts[:a] + [bonus])
            if a < len(drafts) or (self.mode == 2 and not continuing):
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

    def _draft_batch(self, lt, c):
        self._catch_up(lt)
        return self._draft_from(lt, c, self.depth)
