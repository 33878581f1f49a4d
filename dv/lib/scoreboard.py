import collections
import copy
import multiprocessing
import os
import pickle
import sys
import traceback


class Prediction:
    __slots__ = ("seq", "fallback", "data", "codes", "net_codes", "window", "features", "mask", "variant")

    def __init__(self, out, features, variant):
        self.seq = out.seq & 0xFFFF
        self.fallback = int(bool(out.fallback))
        self.data = bytes(out.data)
        self.codes = list(out.codes)
        self.net_codes = None if out.net_codes is None else list(out.net_codes)
        self.window = out.window
        self.features = features
        self.variant = variant
        self.mask = None


class _Out:
    """Plain copy of a model mask that can cross a process boundary."""

    def __init__(self, out):
        self.seq = out.seq
        self.fallback = out.fallback
        self.data = bytes(out.data)
        self.codes = list(out.codes)
        self.net_codes = None if out.net_codes is None else list(out.net_codes)
        self.window = out.window


def _worker(conn, state):
    engine = pickle.loads(state)
    while True:
        message = conn.recv()
        try:
            if message[0] == "frame":
                _, seq, features, kwargs = message
                conn.send(("out", _Out(engine.frame(seq, features, **kwargs))))
            elif message[0] == "call":
                _, method, args, kwargs = message
                getattr(engine, method)(*args, **kwargs)
            elif message[0] == "close":
                conn.send(("engine", pickle.dumps(engine)))
                return
        except Exception:  # noqa: BLE001 - handed back to the test
            conn.send(("error", traceback.format_exc()))
            return


class RemoteModel:
    """A copy of the model in a second process, so that predictions are ready when masks arrive."""

    def __init__(self, engine):
        context = multiprocessing.get_context("spawn")
        context.set_executable(os.environ.get("PYGPI_PYTHON_BIN", sys.executable))
        self.conn, child = context.Pipe()
        self.process = context.Process(target=_worker, args=(child, pickle.dumps(engine)), daemon=True)
        self.process.start()
        child.close()

    def send(self, *message):
        self.conn.send(message)

    def receive(self, kind):
        got, payload = self.conn.recv()
        if got == "error":
            raise RuntimeError(f"model process failed:\n{payload}")
        assert got == kind, f"model process sent {got}, expected {kind}"
        return payload

    def close(self):
        self.send("close")
        engine = pickle.loads(self.receive("engine"))
        self.process.join(timeout=30)
        return engine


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
        self.remote = None

    @property
    def engine(self):
        assert self.remote is None, "the model runs in its own process; attach it first"
        return self.candidates[0]

    # PARALLEL MODEL
    def detach(self):
        """Move the model to a second process for a stretch of frames without variants.

        With several branches still open the model stays here."""
        self.settle()
        assert self.outstanding() == 0 and self.remote is None
        if len(self.candidates) == 1:
            self.remote = RemoteModel(self.candidates[0])

    def attach(self):
        """Take the model back once every frame sent to it has its mask."""
        if self.remote is None:
            return
        assert self.outstanding() == 0, "attach with frames in flight"
        self.candidates = [self.remote.close()]
        self.remote = None

    def call(self, method, *args, **kwargs):
        """Apply a model method to every branch at this point of the frame order."""
        if self.remote is not None:
            self.remote.send("call", method, args, kwargs)
            return
        self.pending.append(("call", method, args, kwargs))

    def frame(self, seq, features, variants=None, **kwargs):
        """Queue one input frame. kwargs go to Engine.frame; variants is a list of kwargs dicts."""
        options = variants if variants else [kwargs]
        if self.remote is not None:
            assert len(options) == 1, "frame variants need the model in this process"
            self.remote.send("frame", seq & 0xFFFF, bytes(features), options[0])
            self.pending.append(("remote", seq & 0xFFFF, bytes(features), options))
        else:
            self.pending.append(("frame", seq & 0xFFFF, bytes(features), options))
        self.frames_queued += 1

    def outstanding(self):
        return sum(1 for item in self.pending if item[0] != "call")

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
        kind, seq, features, options = self.pending.popleft()
        if kind == "remote":
            prediction = Prediction(self.remote.receive("out"), features, options[0])
            if prediction.seq == mask.seq and prediction.fallback == mask.fallback and prediction.data == mask.data:
                self.matched += 1
            else:
                self.error(f"mask {mask.index}: {describe_difference(prediction, mask)}")
            self._record(mask, prediction)
            return
        tried = []
        for candidate in self.candidates:
            for variant in options:
                engine = copy.deepcopy(candidate) if len(options) > 1 else candidate
                tried.append((engine, Prediction(engine.frame(seq, features, **variant), features, variant)))
        survivors = [(engine, p) for engine, p in tried if (p.seq, p.fallback, p.data) == (mask.seq, mask.fallback, mask.data)]
        if survivors:
            self.matched += 1
            self.candidates = list({id(engine): engine for engine, _ in survivors}.values())[: self.max_branches]
            chosen = survivors[0][1]
        else:
            # carry on with the first branch so that later frames are still checked
            self.candidates = [tried[0][0]]
            chosen = tried[0][1]
            self.error(f"mask {mask.index}: {describe_difference(chosen, mask)}")
        self._record(mask, chosen)

    def _record(self, mask, prediction):
        prediction.mask = mask
        self.history.append((mask, prediction))
        for listener in self.listeners:
            listener(mask, prediction)

    def reset(self):
        """A reset of the block drops every frame in flight; the model restarts from its reset state."""
        if self.remote is not None:
            self.remote.process.kill()
            self.remote = None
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
