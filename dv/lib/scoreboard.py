"""Mask scoreboard: every mask against the transaction-level model, one per input frame, in order."""

import collections
import copy


class Prediction:
    __slots__ = ("seq", "fallback", "data", "codes", "features", "mask", "variant")

    def __init__(self, out, features, variant):
        self.seq = out.seq & 0xFFFF
        self.fallback = int(bool(out.fallback))
        self.data = bytes(out.data)
        self.codes = list(out.codes)
        self.features = features
        self.variant = variant
        self.mask = None


def describe_difference(prediction, mask):
    parts = []
    if prediction.seq != mask.seq:
        parts.append(f"seq {mask.seq:#06x}, expected {prediction.seq:#06x}")
    if prediction.fallback != mask.fallback:
        parts.append(f"fallback flag {mask.fallback}, expected {prediction.fallback}")
    bands = [i for i in range(len(prediction.data)) if prediction.data[i] != mask.data[i]]
    if bands:
        first = bands[0]
        parts.append(
            f"{len(bands)} bands differ, first band {first}: "
            f"{mask.data[first]:#04x}, expected {prediction.data[first]:#04x}"
        )
    return "; ".join(parts)


class MaskScoreboard:
    """Queues model operations in port order and checks each mask when it arrives.

    A frame may list several variants (for example with and without an abort when a
    deadline lands on the commit cycle). The scoreboard then keeps every model
    branch whose prediction matches the mask and drops the rest.
    """

    def __init__(self, engine, log, max_branches=8):
        self.candidates = [engine]
        self.log = log
        self.max_branches = max_branches
        self.pending = collections.deque()
        self.frames_queued = 0
        self.masks_seen = 0
        self.matched = 0
        self.errors = []
        self.history = []  # (mask, prediction) in output order
        self.listeners = []

    @property
    def engine(self):
        return self.candidates[0]

    def call(self, method, *args, **kwargs):
        """Apply a model method to every branch at this point of the frame order."""
        self.pending.append(("call", method, args, kwargs))

    def frame(self, seq, features, variants=None, **kwargs):
        """Queue one input frame. kwargs go to Engine.frame; variants is a list of kwargs dicts."""
        options = variants if variants else [kwargs]
        self.pending.append(("frame", seq & 0xFFFF, bytes(features), options))
        self.frames_queued += 1

    def outstanding(self):
        return sum(1 for item in self.pending if item[0] == "frame")

    def settle(self):
        """Apply the queued calls ahead of the next frame; returns the last call's result per branch."""
        results = None
        while self.pending and self.pending[0][0] == "call":
            _, method, args, kwargs = self.pending.popleft()
            results = [getattr(c, method)(*args, **kwargs) for c in self.candidates]
        return results

    def on_mask(self, mask):
        self.masks_seen += 1
        self.settle()
        if not self.pending:
            self.error(f"mask {mask.index} (seq {mask.seq:#06x}) has no input frame")
            return
        _, seq, features, options = self.pending.popleft()
        survivors = []
        predictions = []
        for candidate in self.candidates:
            for variant in options:
                engine = copy.deepcopy(candidate) if len(options) > 1 else candidate
                out = engine.frame(seq, features, **variant)
                prediction = Prediction(out, features, variant)
                predictions.append(prediction)
                if prediction.seq == mask.seq and prediction.fallback == mask.fallback and prediction.data == mask.data:
                    survivors.append((engine, prediction))
        if survivors:
            self.matched += 1
            chosen = survivors[0][1]
            engines = []
            for engine, _ in survivors:
                if engine not in engines:
                    engines.append(engine)
            self.candidates = engines[: self.max_branches]
        else:
            chosen = predictions[0]
            self.error(f"mask {mask.index}: {describe_difference(chosen, mask)}")
            # carry on with the first branch so that later frames are still checked
            self.candidates = [self.candidates[0]] if len(options) == 1 else [self._replay(options[0], seq, features)]
        chosen.mask = mask
        self.history.append((mask, chosen))
        for listener in self.listeners:
            listener(mask, chosen)

    def _replay(self, variant, seq, features):
        # the branch was copied for each variant; recompute the first one on the kept engine
        engine = self.candidates[0]
        engine.frame(seq, features, **variant)
        return engine

    def reset(self):
        """A reset of the block drops every frame in flight; the model restarts from its reset state."""
        self.pending.clear()
        self.candidates = [self.candidates[0]]
        self.candidates[0].reset()

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def check_done(self):
        """Every queued frame has its mask and nothing failed."""
        missing = self.outstanding()
        if missing:
            self.error(f"{missing} input frames have no mask")
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}"
