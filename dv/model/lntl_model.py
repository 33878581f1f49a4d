import functools
import zlib
from dataclasses import dataclass, field

import numpy as np

import lns8
import secded

# IMAGE LAYOUT
LINE_BYTES = 32
MAT_LINES = 128
FFN_LINES = 256
GAIN_LINES = 2
LAYER_LINES = 2 * GAIN_LINES + 4 * MAT_LINES + 2 * FFN_LINES
WIN_LINE = 0
LAYER_BASE = MAT_LINES
OFF_G1 = 0
OFF_WQ = OFF_G1 + GAIN_LINES
OFF_WK = OFF_WQ + MAT_LINES
OFF_WV = OFF_WK + MAT_LINES
OFF_WO = OFF_WV + MAT_LINES
OFF_G2 = OFF_WO + MAT_LINES
OFF_W1 = OFF_G2 + GAIN_LINES
OFF_W2 = OFF_W1 + FFN_LINES
GF_LINE = LAYER_BASE + lns8.LAYERS * LAYER_LINES
WOUT_LINE = GF_LINE + GAIN_LINES
IMAGE_LINES = WOUT_LINE + MAT_LINES
IMAGE_BYTES = IMAGE_LINES * LINE_BYTES
WGT_LINES = 4480
BANK_DEPTH = 256

# KV GEOMETRY
KV_PAGES = 40
PAGES_PER_BANK = 8
PAGE_LINES = 32
PAGE_SLOTS = 16
WINDOW_PAGES = 8
LPAGE_MOD = 1 << 12
SEQ_MOD = 1 << 16
WB_DEPTH = 8

# EVENT KINDS, in the order of event_e
EVENTS = [
    "EvKvCe",
    "EvKvUe",
    "EvKvRetire",
    "EvKvWbDrop",
    "EvWCe",
    "EvWUe",
    "EvWScrubUe",
    "EvWWbDrop",
    "EvCrcFail",
    "EvAxiErr",
    "EvStrayR",
    "EvDeadline",
    "EvSeqGap",
    "EvSeqFlush",
    "EvSeqBack",
    "EvFrameBad",
]

# READINGS
# Points the rules leave open, as this model reads them. The switches below select
# the ones with an obvious alternative; the rest are fixed in the code named here.
# - Events count once per word (two corrected words of a line count two), although
#   an inc pulse carries one event per kind and cycle (KvCache._count).
# - The V half-line of a (head, slot) masked by its K words has ok = 0 and its V
#   words are not counted (v_after_k_mask_counted).
# - The post-frame copy of a bad page counts nothing. A write-back re-read that
#   finds a new uncorrectable word counts it (wb_ue_counted).
# - The own slot's line gets zero bits in the other half when the ping has no
#   valid slot there (own_line_fill).
# - A frame that carries a host flush is not gap-checked and sets the expectation
#   (host_flush_resyncs).
# - Frame end drains the write-back queue first, then retires and remaps bad pages
#   in ascending page order; a copy drops the slots marked in the frame and every
#   slot with an uncorrectable word in the re-decoded page (KvCache.finish).
# - Pong fill, write-back and copy write every word as decoded, with fresh check
#   bits, invalid slots included. Beat data of invalid slots is the decoded line.
# - The write-back queue holds K and V lines as separate entries, one per line
#   read with a corrected word in a valid slot (KvCache._queue).
# - A closed page left with no valid slot stays in its table until it ages out.
# - A frame cut by an uncorrectable weight word has run the KV passes of every
#   layer whose Wo rows come before the failing line; a deadline abort runs the
#   passes given to Engine.frame (all four by default) and reads the weight lines
#   below the Wo rows of its last pass (passes_before_line, stop_line).
# - Which weight write-backs the queue drops depends on timing, so EvWWbDrop is
#   only counted for the lines a test names (Engine.drop_write_backs). A load with
#   a read error still writes the image, and EvAxiErr and EvCrcFail are counted
#   independently.
# - A weight line with a corrected and an uncorrectable word found by the stream
#   counts one EvWCe and one EvWUe. The scrubber counts only its EvWScrubUe.
READING = {
    "v_after_k_mask_counted": False,
    "wb_ue_counted": True,
    "own_line_fill": 0x00,
    "host_flush_resyncs": True,
}


# MULTIPLY-AND-LINEARIZE TABLE, built from the rules module
def _mul_lin_table():
    table = np.zeros((256, 256), dtype=np.int64)
    for a in range(256):
        for b in range(256):
            table[a, b] = lns8.lin(lns8.mul(a, b))
    return table


MUL_LIN = _mul_lin_table()


def dot_rows(matrix, vector):
    """Linear sums of every row of an LNS8 matrix with an LNS8 vector."""
    matrix = np.asarray(matrix, dtype=np.uint8)
    vector = np.asarray(vector, dtype=np.uint8)
    sums = MUL_LIN[matrix, vector[None, :]].sum(axis=1)
    assert sums.min() >= lns8.ACC_MIN and sums.max() <= lns8.ACC_MAX
    return [int(v) for v in sums]


def dot16(a_bytes, b_bytes):
    return int(MUL_LIN[np.asarray(a_bytes, dtype=np.uint8), np.asarray(b_bytes, dtype=np.uint8)].sum())


LIN = np.array([lns8.lin(code) for code in range(256)], dtype=np.int64)


def attend_fast(blocks):
    """lns8.attend on the table above, bit-exact; the tests compare the two."""
    peak = None
    num = np.zeros(lns8.HEAD_DIM, dtype=np.int64)
    den = 0
    for block in blocks:
        scores = [s for s, key_ok, _, _ in block if key_ok]
        if scores:
            block_peak = max(lns8.ceil_score(s) for s in scores)
            if peak is None:
                peak = block_peak
            elif block_peak > peak:
                shift = min(block_peak - peak, 31)
                num >>= shift
                den >>= shift
                peak = block_peak
        for score, key_ok, value, value_ok in block:
            if not (key_ok and value_ok):
                continue
            weight = lns8.weight_code(score, peak)
            den += int(LIN[weight])
            num += MUL_LIN[weight, np.frombuffer(bytes(value), dtype=np.uint8)]
    assert 0 <= den <= lns8.ACC_MAX
    return [lns8.divide(int(n), den) for n in num]


# WEIGHTS
@dataclass
class LayerWeights:
    g1: np.ndarray
    wq: np.ndarray
    wk: np.ndarray
    wv: np.ndarray
    wo: np.ndarray
    g2: np.ndarray
    w1: np.ndarray
    w2: np.ndarray


# field, rows, columns, in image order within a layer
LAYER_FIELDS = [
    ("g1", 1, 64),
    ("wq", 64, 64),
    ("wk", 64, 64),
    ("wv", 64, 64),
    ("wo", 64, 64),
    ("g2", 1, 64),
    ("w1", 128, 64),
    ("w2", 64, 128),
]


@dataclass
class Weights:
    win: np.ndarray
    layers: list
    gf: np.ndarray
    wout: np.ndarray

    @staticmethod
    def from_image(image):
        image = bytes(image)
        assert len(image) == IMAGE_BYTES
        data = np.frombuffer(image, dtype=np.uint8)
        pos = 0

        def take(rows, cols):
            nonlocal pos
            block = data[pos:pos + rows * cols].reshape(rows, cols).copy()
            pos += rows * cols
            return block

        win = take(64, 64)
        layers = []
        for _ in range(lns8.LAYERS):
            parts = {}
            for name, rows, cols in LAYER_FIELDS:
                block = take(rows, cols)
                parts[name] = block[0] if rows == 1 else block
            layers.append(LayerWeights(**parts))
        gf = take(1, 64)[0]
        wout = take(64, 64)
        assert pos == IMAGE_BYTES
        return Weights(win, layers, gf, wout)

    def to_image(self):
        parts = [self.win.astype(np.uint8).tobytes()]
        for layer in self.layers:
            for name, _, _ in LAYER_FIELDS:
                parts.append(np.asarray(getattr(layer, name), dtype=np.uint8).tobytes())
        parts.append(np.asarray(self.gf, dtype=np.uint8).tobytes())
        parts.append(np.asarray(self.wout, dtype=np.uint8).tobytes())
        image = b"".join(parts)
        assert len(image) == IMAGE_BYTES
        return image


def image_line(image, line):
    """Image line as (data256, check32) with its check bits."""
    chunk = bytes(image[line * LINE_BYTES:(line + 1) * LINE_BYTES])
    words = [int.from_bytes(chunk[8 * w:8 * w + 8], "little") for w in range(4)]
    return secded.encode_line(words)


@functools.lru_cache(maxsize=1 << 16)
def decode_line(data, check):
    """Return (statuses[4], corrected data256)."""
    statuses = []
    fixed = 0
    for w, (word, bits) in enumerate(secded.split_line(data, check)):
        status, good = secded.decode(word, bits)
        statuses.append(status)
        fixed |= good << (64 * w)
    return tuple(statuses), fixed


def reencode(data):
    return secded.encode_line([(data >> (64 * w)) & ((1 << 64) - 1) for w in range(4)])


def line_layer(line):
    """Layer whose section holds a weight line, -1 for W_in, 4 for the head."""
    if line < LAYER_BASE:
        return -1
    if line >= GF_LINE:
        return lns8.LAYERS
    return (line - LAYER_BASE) // LAYER_LINES


def passes_before_line(line):
    """KV passes the frame has run when the weight stream reaches a line.

    A layer's pass counts as run once the stream is at its Wo rows or later.
    """
    layer = line_layer(line)
    if layer < 0:
        return 0
    if layer >= lns8.LAYERS:
        return lns8.LAYERS
    offset = (line - LAYER_BASE) % LAYER_LINES
    return layer + (1 if offset >= OFF_WO else 0)


def stop_line(passes):
    """First weight line not read in a frame cut after a number of passes."""
    if passes <= 0:
        return 0
    if passes >= lns8.LAYERS + 1:
        return IMAGE_LINES
    return LAYER_BASE + (passes - 1) * LAYER_LINES + OFF_WO


# NETWORK
@dataclass
class NetOut:
    codes: list      # mask codes -8..0
    z: list          # logits, linear with 16 fraction bits
    keys: list       # per layer, 64 LNS8 bytes
    values: list
    complete: bool = True


def own_blocks(key, value):
    """Attention blocks of a head when the cache is empty: the own slot alone."""
    return [[(bytes(key), True, bytes(value), True)]]


def network(weights, feat, attention=None, passes=None):
    """The bit-exact network for one frame.

    attention(layer, q, k, v) returns, per head, the blocks as lists of
    (key16, key_ok, value16, value_ok) with the own slot included. Without it the
    cache is empty and every head attends to its own slot only. passes stops the
    frame after that many attention steps (an aborted frame).
    """
    feat = list(bytes(feat))
    assert len(feat) == lns8.NET_DIM
    x = dot_rows(weights.win, feat)
    keys = []
    values = []
    for index, layer in enumerate(weights.layers):
        if passes is not None and index >= passes:
            return NetOut(None, None, keys, values, complete=False)
        h = lns8.rmsnorm(x, [int(g) for g in layer.g1])
        q = [lns8.from_lin(s) for s in dot_rows(layer.wq, h)]
        k = [lns8.from_lin(s) for s in dot_rows(layer.wk, h)]
        v = [lns8.from_lin(s) for s in dot_rows(layer.wv, h)]
        keys.append(bytes(k))
        values.append(bytes(v))

        # attention
        if attention is None:
            head_blocks = [own_blocks(k[16 * hd:16 * hd + 16], v[16 * hd:16 * hd + 16])
                           for hd in range(lns8.HEADS)]
        else:
            head_blocks = attention(index, bytes(q), bytes(k), bytes(v))
        o = []
        for hd in range(lns8.HEADS):
            q_head = q[16 * hd:16 * hd + 16]
            blocks = []
            for block in head_blocks[hd]:
                entries = []
                for key, key_ok, value, value_ok in block:
                    score = dot16(q_head, list(key)) if key_ok else 0
                    entries.append((score, key_ok, list(value), value_ok))
                blocks.append(entries)
            o.extend(attend_fast(blocks))

        # residual adds
        x = [lns8.sat32(a + b) for a, b in zip(x, dot_rows(layer.wo, o))]
        h = lns8.rmsnorm(x, [int(g) for g in layer.g2])
        u = [lns8.relu_from_lin(s) for s in dot_rows(layer.w1, h)]
        x = [lns8.sat32(a + b) for a, b in zip(x, dot_rows(layer.w2, u))]

    if passes is not None and passes <= lns8.LAYERS:
        return NetOut(None, None, keys, values, complete=False)
    y = lns8.rmsnorm(x, [int(g) for g in weights.gf])
    z = dot_rows(weights.wout, y)
    codes = [lns8.sigmoid_code(value) for value in z]
    return NetOut(codes, z, keys, values)


# KV CACHE
@dataclass
class PageEntry:
    page: int
    lpage: int
    mask: int


@dataclass
class LayerTable:
    closed: list = field(default_factory=list)  # oldest first
    ping: PageEntry = None
    pong: int = None


@dataclass
class KvBeat:
    head: int
    slot: int
    ok: bool
    own: bool
    block_last: bool
    pass_last: bool
    data: bytes       # 16 bytes, corrected
    page: int = None  # physical page, None for the own slot
    lpage: int = None
    line: int = None


def kv_location(page, line):
    """(bank, row) of a KV line in the K or V bank array."""
    return page // PAGES_PER_BANK, (page % PAGES_PER_BANK) * PAGE_LINES + line


def _slot_bytes(data, half):
    return ((data >> (128 * half)) & ((1 << 128) - 1)).to_bytes(16, "little")


class KvCache:
    """Page tables, pool, ECC lines and frame-end work of the KV cache."""

    def __init__(self):
        self.k_ram = {}
        self.v_ram = {}
        self.counters = {name: 0 for name in EVENTS}
        self.log = []
        self.reset()

    # STATE
    def reset(self):
        """Control state after reset; RAM contents stay."""
        for name in EVENTS:
            self.counters[name] = 0
        self.log.clear()
        self.tables = [LayerTable() for _ in range(lns8.LAYERS)]
        self.retired = set()
        self.free = set(range(KV_PAGES))
        self.in_frame = False
        self.seq = None
        self.bad = set()
        self.ue_slots = {}
        self.masked = set()
        self.wb_queue = []
        self.passed = set()

    def _count(self, kind, layer=0, page=None, line=None, word=None, half=None):
        self.counters[kind] += 1
        self.log.append((kind, layer, page, half, line, word, self.seq))

    def _pick(self):
        return min(self.free) if self.free else None

    def _take(self):
        page = self._pick()
        if page is not None:
            self.free.discard(page)
        return page

    def _release(self, page):
        assert page not in self.free and page not in self.retired
        self.free.add(page)

    def _retire(self, page, layer):
        if page in self.retired:
            return
        self.free.discard(page)
        self.retired.add(page)
        self._count("EvKvRetire", layer, page)

    def open_lpage(self):
        return (self.seq >> 4) % LPAGE_MOD

    def own_slot(self):
        return self.seq % PAGE_SLOTS

    # LOOKUP
    def ping_page(self, layer):
        ping = self.tables[layer].ping
        return None if ping is None else ping.page

    def pong_page(self, layer):
        return self.tables[layer].pong

    def closed_page(self, layer, index):
        """Physical page of the index-th closed page, oldest first."""
        closed = self.tables[layer].closed
        return closed[index].page if index < len(closed) else None

    def pages_in_use(self):
        used = []
        for table in self.tables:
            used += [entry.page for entry in table.closed]
            if table.ping is not None:
                used.append(table.ping.page)
            if table.pong is not None:
                used.append(table.pong)
        return used

    def window(self, layer):
        """Valid frames of a layer as sequence numbers, in pass order."""
        table = self.tables[layer]
        entries = list(table.closed) + ([table.ping] if table.ping is not None else [])
        frames = []
        for entry in entries:
            for slot in range(PAGE_SLOTS):
                if entry.mask >> slot & 1:
                    frames.append((entry.lpage * PAGE_SLOTS + slot) % SEQ_MOD)
        return frames

    # INVARIANTS
    def check_pool(self):
        used = self.pages_in_use()
        assert len(used) == len(set(used)), f"page duplicated in tables: {sorted(used)}"
        used = set(used)
        assert not used & self.free, "page both in use and free"
        assert not used & self.retired, "retired page in use"
        assert not self.free & self.retired, "retired page in the pool"
        assert used | self.free | self.retired == set(range(KV_PAGES)), "page lost"

    def check_no_write_read(self):
        for table in self.tables:
            if table.pong is None:
                continue
            read = [entry.page for t in self.tables for entry in t.closed]
            read += [t.ping.page for t in self.tables if t.ping is not None]
            assert table.pong not in read, "page both written and read"

    def check_window(self):
        if self.seq is None:
            return
        open_lp = self.open_lpage()
        for table in self.tables:
            for entry in table.closed:
                age = (open_lp - entry.lpage) % LPAGE_MOD
                assert 1 <= age < WINDOW_PAGES, "closed page outside the window"
                assert entry.mask >> PAGE_SLOTS == 0
            if table.ping is not None:
                assert table.ping.lpage == open_lp, "ping of another logical page"
                if self.in_frame:
                    future = table.ping.mask >> self.own_slot()
                    assert future == 0, "ping holds a future or own slot"

    def check(self):
        self.check_pool()
        self.check_no_write_read()
        self.check_window()

    # BEGIN
    def begin(self, seq, flush=False):
        assert not self.in_frame, "begin inside a frame"
        self.seq = seq % SEQ_MOD
        self.in_frame = True
        self.bad = set()
        self.ue_slots = {}
        self.masked = set()
        self.wb_queue = []
        self.passed = set()
        open_lp = self.open_lpage()
        for table in self.tables:
            assert table.pong is None

            # flush
            if flush:
                for entry in table.closed:
                    self._release(entry.page)
                table.closed = []
                if table.ping is not None:
                    self._release(table.ping.page)
                    table.ping = None

            # close the open page
            if table.ping is not None and table.ping.lpage != open_lp:
                if table.ping.mask:
                    table.closed.append(table.ping)
                else:
                    self._release(table.ping.page)
                table.ping = None

            # age out
            kept = []
            for entry in table.closed:
                age = (open_lp - entry.lpage) % LPAGE_MOD
                if 1 <= age < WINDOW_PAGES:
                    kept.append(entry)
                else:
                    self._release(entry.page)
            table.closed = kept

            # write copy
            page = self._take()
            if page is None and table.closed:
                self._release(table.closed.pop(0).page)
                page = self._take()
            table.pong = page

    # PASS
    def pass_layer(self, layer, key, value):
        """Read a layer's window and fill its write copy.

        key and value are the frame's own 64-byte vectors. Returns per head the K
        and V half-line streams as lists of KvBeat.
        """
        assert self.in_frame and layer not in self.passed
        self.passed.add(layer)
        table = self.tables[layer]
        slot_own = self.own_slot()
        pages = [(entry, False) for entry in table.closed]
        if table.ping is not None:
            pages.append((table.ping, True))
        streams = []
        for head in range(lns8.HEADS):
            k_beats = []
            v_beats = []
            for entry, is_ping in pages:
                for pair in range(PAGE_SLOTS // 2):
                    line = head * 8 + pair
                    valid = [entry.mask >> (2 * pair + half) & 1 for half in range(2)]
                    if not any(valid):
                        continue
                    k_data, k_check = self.k_ram.get((entry.page, line), (0, 0))
                    v_data, v_check = self.v_ram.get((entry.page, line), (0, 0))
                    k_status, k_fixed = decode_line(k_data, k_check)
                    v_status, v_fixed = decode_line(v_data, v_check)
                    k_ce = v_ce = False
                    for half in range(2):
                        slot = 2 * pair + half
                        words = (2 * half, 2 * half + 1)
                        live = valid[half] and (entry.page, head, slot) not in self.masked
                        key_ok = live
                        if live:
                            for w in words:
                                if k_status[w] == secded.UNCORRECTABLE:
                                    self._count("EvKvUe", layer, entry.page, line, w, "k")
                                    key_ok = False
                                elif k_status[w] == secded.CORRECTED:
                                    self._count("EvKvCe", layer, entry.page, line, w, "k")
                                    k_ce = True
                            if not key_ok:
                                self._mark_bad(entry.page, head, slot)
                        value_ok = key_ok
                        v_live = key_ok or (live and READING["v_after_k_mask_counted"])
                        if v_live:
                            for w in words:
                                if v_status[w] == secded.UNCORRECTABLE:
                                    self._count("EvKvUe", layer, entry.page, line, w, "v")
                                    value_ok = False
                                elif v_status[w] == secded.CORRECTED:
                                    self._count("EvKvCe", layer, entry.page, line, w, "v")
                                    v_ce = True
                            if not value_ok:
                                self._mark_bad(entry.page, head, slot)
                        k_beats.append(KvBeat(head, slot, key_ok, False, False, False,
                                              _slot_bytes(k_fixed, half), entry.page, entry.lpage, line))
                        v_beats.append(KvBeat(head, slot, key_ok and value_ok, False, False, False,
                                              _slot_bytes(v_fixed, half), entry.page, entry.lpage, line))

                    # write-back or copy
                    if not is_ping:
                        if k_ce:
                            self._queue(layer, "k", entry.page, line)
                        if v_ce:
                            self._queue(layer, "v", entry.page, line)
                    elif table.pong is not None:
                        self.k_ram[(table.pong, line)] = reencode(k_fixed)
                        self.v_ram[(table.pong, line)] = reencode(v_fixed)
                if not is_ping and k_beats and k_beats[-1].page == entry.page:
                    k_beats[-1].block_last = True
                    v_beats[-1].block_last = True

            # own slot
            own_key = bytes(key[16 * head:16 * head + 16])
            own_value = bytes(value[16 * head:16 * head + 16])
            k_beats.append(KvBeat(head, slot_own, True, True, True, True, own_key))
            v_beats.append(KvBeat(head, slot_own, True, True, True, True, own_value))
            if table.pong is not None:
                self._write_own(table, head, slot_own, own_key, own_value)
            streams.append((k_beats, v_beats))
        return streams

    def _write_own(self, table, head, slot, own_key, own_value):
        line = head * 8 + slot // 2
        half = slot % 2
        other = slot ^ 1
        ping = table.ping
        for ram, own in ((self.k_ram, own_key), (self.v_ram, own_value)):
            if ping is not None and ping.mask >> other & 1:
                _, fixed = decode_line(*ram.get((ping.page, line), (0, 0)))
                other_bytes = _slot_bytes(fixed, 1 - half)
            else:
                other_bytes = bytes([READING["own_line_fill"]]) * 16
            halves = [other_bytes, other_bytes]
            halves[half] = own
            data = int.from_bytes(halves[0] + halves[1], "little")
            ram[(table.pong, line)] = reencode(data)

    def _mark_bad(self, page, head, slot):
        self.masked.add((page, head, slot))
        self.bad.add(page)
        self.ue_slots[page] = self.ue_slots.get(page, 0) | (1 << slot)

    def _queue(self, layer, half, page, line):
        item = (half, page, line)
        if item in self.wb_queue:
            return
        if len(self.wb_queue) >= WB_DEPTH:
            self._count("EvKvWbDrop", layer, page, line, None, half)
            return
        self.wb_queue.append(item)

    # COMMIT AND SKIP
    def commit(self, finish=True):
        assert self.in_frame
        slot_own = self.own_slot()
        for layer, table in enumerate(self.tables):
            if table.pong is None:
                continue
            old = table.ping
            mask = 1 << slot_own
            if old is not None:
                mask |= old.mask & ~self.ue_slots.get(old.page, 0)
            table.ping = PageEntry(table.pong, self.open_lpage(), mask)
            table.pong = None
            if old is not None:
                if old.page in self.bad:
                    self._retire(old.page, layer)
                else:
                    self._release(old.page)
        self.in_frame = False
        if finish:
            self.finish()

    def skip(self, finish=True):
        assert self.in_frame
        for table in self.tables:
            if table.pong is not None:
                self._release(table.pong)
                table.pong = None
        self.in_frame = False
        if finish:
            self.finish()

    # FRAME END
    def finish(self):
        self.write_back()
        self.retire()

    def _owner(self, page):
        for layer, table in enumerate(self.tables):
            for entry in table.closed:
                if entry.page == page:
                    return layer, entry
            if table.ping is not None and table.ping.page == page:
                return layer, table.ping
        return None, None

    def write_back(self):
        queue, self.wb_queue = self.wb_queue, []
        for half, page, line in queue:
            if page in self.bad:
                continue
            layer, entry = self._owner(page)
            if entry is None:
                continue
            ram = self.k_ram if half == "k" else self.v_ram
            statuses, fixed = decode_line(*ram.get((page, line), (0, 0)))
            head = line // 8
            broken = False
            for w, status in enumerate(statuses):
                slot = 2 * (line % 8) + w // 2
                if status == secded.UNCORRECTABLE and entry.mask >> slot & 1:
                    broken = True
                    if READING["wb_ue_counted"]:
                        self._count("EvKvUe", layer, page, line, w, half)
                    self._mark_bad(page, head, slot)
            if not broken:
                ram[(page, line)] = reencode(fixed)

    def retire(self):
        for page in sorted(self.bad):
            layer, entry = self._owner(page)
            if layer is None:
                # the old ping, retired at commit
                assert page in self.retired
                continue
            self._retire(page, layer)
            target = self._take()
            table = self.tables[layer]
            if target is None:
                if entry is table.ping:
                    table.ping = None
                else:
                    table.closed.remove(entry)
                continue
            lost = self.ue_slots.get(page, 0)
            for ram in (self.k_ram, self.v_ram):
                for line in range(PAGE_LINES):
                    statuses, fixed = decode_line(*ram.get((page, line), (0, 0)))
                    for w, status in enumerate(statuses):
                        if status == secded.UNCORRECTABLE:
                            lost |= 1 << (2 * (line % 8) + w // 2)
                    ram[(target, line)] = reencode(fixed)
            entry.page = target
            entry.mask &= ~lost
        self.bad = set()
        self.ue_slots = {}
        self.masked = set()


# ENGINE
@dataclass
class MaskOut:
    seq: int
    fallback: bool
    codes: list
    data: bytes
    net_codes: list = None        # the network's own codes before the fade-in
    z: list = None
    window: list = None           # per layer and head, frames attended besides the own slot


def mask_bytes(codes):
    return bytes(lns8.mask_byte(code) for code in codes)


def wgt_location(line):
    """(bank, row) of a weight line."""
    return line // BANK_DEPTH, line % BANK_DEPTH


class Engine:
    """Frame-level model of the engine with its weight store and KV cache."""

    def __init__(self):
        self.wgt_ram = {}
        self.kv = KvCache()
        self.counters = self.kv.counters
        self.log = self.kv.log
        self._weights = None
        self._shadow = {}
        self.reset()

    def reset(self):
        self.kv.reset()
        self.weights_valid = False
        self.bypass = True
        self.scrub_bypass = False
        self.scrub_position = 0
        self._corrected = {}
        self.last = [0] * lns8.NET_DIM
        self.fade = 0
        self.expected = None
        self.flush_pending = False

    def _count(self, kind, line=None, word=None, seq=None):
        self.counters[kind] += 1
        self.log.append((kind, 0, None, None, line, word, seq))

    def _enter_bypass(self):
        self.bypass = True
        self.fade = 0

    def _frame_seq(self):
        return 0 if self.kv.seq is None else self.kv.seq

    def _weight_ue(self):
        """An uncorrectable weight word, wherever found, stops the scrubber until a good load."""
        self.weights_valid = False

    # WEIGHT LOAD
    def start_load(self):
        self.weights_valid = False
        self.scrub_bypass = False
        self.scrub_position = 0
        self._corrected = {}
        self._enter_bypass()

    def finish_load(self, image, expected_crc, axi_error=False):
        image = bytes(image)
        assert len(image) == IMAGE_BYTES
        for line in range(IMAGE_LINES):
            self.wgt_ram[line] = image_line(image, line)
        self._weights = Weights.from_image(image)
        self._shadow = {line: self.wgt_ram[line] for line in range(IMAGE_LINES)}
        crc_ok = zlib.crc32(image) == (expected_crc & 0xFFFFFFFF)
        if axi_error:
            self._count("EvAxiErr")
        if not crc_ok:
            self._count("EvCrcFail")
        ok = crc_ok and not axi_error
        if ok:
            self.weights_valid = True
            self.bypass = False
            self.fade = 0
        return ok

    def stray_r(self, beats=1):
        """R beats that arrive while no load is active."""
        for _ in range(beats):
            self._count("EvStrayR")

    # ERROR INJECTION
    def inject_weight(self, line, data_bits=(), check_bits=()):
        """Flip bits of a weight line; returns the new (data, check) for the simulation RAM."""
        data, check = self.wgt_ram.get(line, (0, 0))
        for bit in data_bits:
            data ^= 1 << bit
        for bit in check_bits:
            check ^= 1 << bit
        self.wgt_ram[line] = (data, check)
        return data, check

    def inject_kv(self, half, page, line, data_bits=(), check_bits=()):
        ram = self.kv.k_ram if half == "k" else self.kv.v_ram
        data, check = ram.get((page, line), (0, 0))
        for bit in data_bits:
            data ^= 1 << bit
        for bit in check_bits:
            check ^= 1 << bit
        ram[(page, line)] = (data, check)
        return data, check

    def _read_weights(self, limit):
        """Decode the weight lines that changed since the last clean read.

        Lines below limit are read. Returns the first line with an uncorrectable word
        or None. A corrected line is counted once, with its lowest corrected word, and
        written back; its raw contents are kept for drop_write_backs.
        """
        changed = sorted(line for line in range(IMAGE_LINES)
                         if line < limit and self.wgt_ram.get(line) != self._shadow.get(line))
        self._corrected = {}
        image = None
        for line in changed:
            data, check = self.wgt_ram.get(line, (0, 0))
            statuses, fixed = decode_line(data, check)
            if secded.CORRECTED in statuses:
                self._count("EvWCe", line, statuses.index(secded.CORRECTED), self.kv.seq)
            if secded.UNCORRECTABLE in statuses:
                self._count("EvWUe", line, statuses.index(secded.UNCORRECTABLE), self.kv.seq)
                self._weight_ue()
                return line
            if secded.CORRECTED in statuses:
                self._corrected[line] = (data, check)
            self.wgt_ram[line] = reencode(fixed)
            self._shadow[line] = self.wgt_ram[line]
            if image is None:
                image = bytearray(self._weights.to_image())
            image[line * LINE_BYTES:(line + 1) * LINE_BYTES] = fixed.to_bytes(LINE_BYTES, "little")
        if image is not None:
            self._weights = Weights.from_image(bytes(image))
        return None

    def drop_write_backs(self, lines):
        """Write-backs of the last frame that found the queue full.

        Each named line was corrected by the stream in that frame. It is counted as
        EvWWbDrop and keeps its raw contents in the RAM, so the stream or the scrubber
        finds it again."""
        for line in lines:
            assert line in self._corrected, f"line {line} was not corrected in the last frame"
            raw = self._corrected.pop(line)
            statuses, _ = decode_line(*raw)
            self._count("EvWWbDrop", line, statuses.index(secded.CORRECTED), self._frame_seq())
            self.wgt_ram[line] = raw

    def flip_before_write_back(self, line, data_bits=(), check_bits=()):
        """Bits that flip in a line of the last frame's write-back queue after the stream read it
        and before the engine's re-read.

        The re-read decodes the line as it then is. A line with an uncorrectable word is reported
        like a scrubber find while the weights are valid, and is left as it is. Otherwise it is
        written back corrected, and its corrected word is not counted again."""
        assert line in self._corrected, f"line {line} was not corrected in the last frame"
        data, check = self._corrected.pop(line)
        for bit in data_bits:
            data ^= 1 << bit
        for bit in check_bits:
            check ^= 1 << bit
        statuses, fixed = decode_line(data, check)
        if secded.UNCORRECTABLE not in statuses:
            self.wgt_ram[line] = reencode(fixed)
            self._shadow[line] = self.wgt_ram[line]
            return
        if self.weights_valid:
            self._count("EvWScrubUe", line, statuses.index(secded.UNCORRECTABLE), self._frame_seq())
            self.scrub_bypass = True
            self._weight_ue()
        self.wgt_ram[line] = (data, check)

    def scrub(self, lines=None):
        """Effect of the background scrubber reading weight lines, by default one pass
        from where it stands.

        It reads only while the weights are valid and stops at a line with an
        uncorrectable word, which it reports once."""
        if lines is None:
            lines = [(self.scrub_position + step) % IMAGE_LINES for step in range(IMAGE_LINES)]
        for line in lines:
            if not self.weights_valid:
                return
            self.scrub_position = line
            statuses, fixed = decode_line(*self.wgt_ram.get(line, (0, 0)))
            if secded.UNCORRECTABLE in statuses:
                self._count("EvWScrubUe", line, statuses.index(secded.UNCORRECTABLE), self._frame_seq())
                self.scrub_bypass = True
                self._weight_ue()
                return
            if secded.CORRECTED in statuses:
                self._count("EvWCe", line, statuses.index(secded.CORRECTED), self._frame_seq())
                self.wgt_ram[line] = reencode(fixed)
                self._shadow[line] = self.wgt_ram[line]
            self.scrub_position = (line + 1) % IMAGE_LINES

    def weights(self):
        return self._weights

    # INGRESS
    def _ingress(self, seq, host_flush):
        seq %= SEQ_MOD
        flush = host_flush
        if self.expected is not None and not (host_flush and READING["host_flush_resyncs"]):
            gap = (seq - self.expected) % SEQ_MOD
            if 1 <= gap <= 127:
                self._count("EvSeqGap", seq=seq)
            elif 128 <= gap <= 32767:
                self._count("EvSeqFlush", seq=seq)
                flush = True
            elif gap >= 32768:
                self._count("EvSeqBack", seq=seq)
                flush = True
        self.expected = (seq + 1) % SEQ_MOD
        return flush

    # FRAME
    def frame(self, seq, feat, flush=False, abort=False, bad=False, passes=lns8.LAYERS, kv_flips=()):
        """One dispatched frame. abort cuts it after the given number of KV passes. kv_flips are
        (half, page, line, data bits, check bits) that flip in the KV RAM after the frame's passes
        and before its frame-end work."""
        feat = bytes(feat)
        assert len(feat) == lns8.NET_DIM
        seq %= SEQ_MOD
        if bad:
            self._count("EvFrameBad", seq=seq)
        flush = self._ingress(seq, flush)
        if self.scrub_bypass or not self.weights_valid:
            self.scrub_bypass = False
            self._enter_bypass()
        self.kv.begin(seq, flush)
        self.kv.check()

        if self.bypass:
            self.kv.skip()
            self.kv.check()
            return self._fallback(seq)

        limit = stop_line(passes) if abort else IMAGE_LINES
        bad_line = self._read_weights(limit)
        cut = None
        if bad_line is not None:
            cut = passes_before_line(bad_line)
        elif abort:
            self._count("EvDeadline", seq=seq)
            cut = passes
        windows = [[[] for _ in range(lns8.HEADS)] for _ in range(lns8.LAYERS)]

        def attention(layer, q, k, v):
            streams = self.kv.pass_layer(layer, k, v)
            heads = []
            for k_beats, v_beats in streams:
                blocks = []
                block = []
                for k_beat, v_beat in zip(k_beats, v_beats):
                    block.append((k_beat.data, k_beat.ok, v_beat.data, v_beat.ok))
                    if k_beat.ok and v_beat.ok and not k_beat.own:
                        frame = (k_beat.lpage * PAGE_SLOTS + k_beat.slot) % SEQ_MOD
                        windows[layer][k_beat.head].append(frame)
                    if k_beat.block_last:
                        blocks.append(block)
                        block = []
                heads.append(blocks)
            return heads

        result = network(self._weights, feat, attention, passes=cut)
        for flip in kv_flips:
            self.inject_kv(*flip)
        if cut is not None:
            self.kv.skip()
            self.kv.check()
            out = self._fallback(seq)
            self._enter_bypass()
            return out

        self.kv.commit()
        self.kv.check()
        self.fade = min(self.fade + 1, 8)
        codes = [lns8.fade_in(prev, net, self.fade) for prev, net in zip(self.last, result.codes)]
        self.last = codes
        return MaskOut(seq, False, codes, mask_bytes(codes), result.codes, result.z, windows)

    def _fallback(self, seq):
        codes = [lns8.bypass_step(code) for code in self.last]
        self.last = codes
        return MaskOut(seq, True, codes, mask_bytes(codes))
