import hashlib
import pickle

from lntl_model import Engine


class InFlightEngine(Engine):
    """The model with flips that land while a frame runs.

    A flip is ("kv", half, page, line, data_bits, check_bits) or ("weight", line, data_bits,
    check_bits). An early flip is applied before the frame, so the frame reads it. A late one lands
    after the frame has read the word: a KV flip after the passes and before the frame-end work, a
    weight flip after the frame. Each frame appends its tags to `outcomes`, so that the branch that
    matched the design names the outcome it took."""

    def __init__(self):
        super().__init__()
        self.outcomes = []

    def apply(self, flip):
        if flip[0] == "kv":
            self.inject_kv(*flip[1:])
        else:
            self.inject_weight(*flip[1:])

    def frame(self, seq, feat, early=(), late=(), tags=(), **kwargs):
        for flip in early:
            self.apply(flip)
        late_kv = [flip for flip in late if flip[0] == "kv"]
        late_weight = [flip for flip in late if flip[0] == "weight"]

        # a fallback frame runs no pass, and the model applies kv_flips only after one
        runs_network = not (self.bypass or self.scrub_bypass or not self.weights_valid)
        kv_flips = tuple(flip[1:] for flip in late_kv) if runs_network else ()
        out = super().frame(seq, feat, kv_flips=kv_flips, **kwargs)
        if not runs_network:
            for flip in late_kv:
                self.apply(flip)
        for flip in late_weight:
            self.apply(flip)
        self.outcomes.extend(tags)
        return out

    def state_key(self):
        """Digest of every state that a later frame, counter or log record can show, outcomes left out.

        Dictionaries and sets are sorted, so that two branches that reached one state by flips in a
        different order compare equal."""
        kv = self.kv
        tables = [
            (
                [(entry.page, entry.lpage, entry.mask) for entry in table.closed],
                None if table.ping is None else (table.ping.page, table.ping.lpage, table.ping.mask),
                table.pong,
            )
            for table in kv.tables
        ]
        state = (
            sorted(kv.k_ram.items()), sorted(kv.v_ram.items()), sorted(self.wgt_ram.items()),
            sorted(self._shadow.items()), sorted(self._corrected.items()), tables, sorted(kv.free),
            sorted(kv.retired), kv.seq, kv.in_frame, sorted(self.counters.items()), list(self.log),
            self.weights_valid, self.bypass, self.scrub_bypass, self.scrub_position, list(self.last), self.fade,
            self.expected, self.flush_pending, None if self._weights is None else self._weights.to_image(),
        )
        return hashlib.sha256(pickle.dumps(state)).digest()


def merge_branches(candidates):
    """Keep one engine per state. Where merged branches took different outcomes, the kept one says
    "either", because nothing the design shows can tell them apart."""
    groups = {}
    for engine in candidates:
        groups.setdefault(engine.state_key(), []).append(engine)
    kept = []
    for group in groups.values():
        first = group[0]
        for other in group[1:]:
            first.outcomes = [
                mine if mine == theirs else (mine[0], "either")
                for mine, theirs in zip(first.outcomes, other.outcomes)
            ]
        kept.append(first)
    return kept
