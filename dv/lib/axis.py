import collections
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge

ZERO_BYTE = 0x40
BEATS = 4
BEAT_BYTES = 16


def feature_beat_data(feat, beat):
    """Band 16b+m of the frame sits in bits [8m+7:8m] of beat b."""
    return int.from_bytes(bytes(feat[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)]), "little")


class Beat:
    __slots__ = ("data", "user", "last")

    def __init__(self, data, user, last):
        self.data = data
        self.user = user
        self.last = last


def frame_beats(seq, feat, shape="good", count=BEATS, extra=0):
    """Beats of one feature frame.

    shape: good (4 beats, TLAST on the fourth), early (count beats, TLAST on the
    last), cut (count beats without TLAST, the next frame's TUSER ends it),
    no_last (4 beats without TLAST), late (4 beats, then `extra` beats with the
    same TUSER, TLAST on the last of them).
    """
    seq &= 0xFFFF
    data = [feature_beat_data(feat, b) for b in range(BEATS)]
    if shape == "good":
        return [Beat(data[b], seq, b == BEATS - 1) for b in range(BEATS)]
    if shape == "early":
        return [Beat(data[b], seq, b == count - 1) for b in range(count)]
    if shape == "cut":
        return [Beat(data[b], seq, False) for b in range(count)]
    if shape == "no_last":
        return [Beat(data[b], seq, False) for b in range(BEATS)]
    if shape == "late":
        beats = [Beat(data[b], seq, False) for b in range(BEATS)]
        for k in range(extra):
            beats.append(Beat(data[k % BEATS] ^ 0x5A5A, seq, k == extra - 1))
        return beats
    raise ValueError(shape)


def padded_features(feat, shape="good", count=BEATS):
    """Feature bytes the engine sees: a short frame is padded with the zero code."""
    if shape in ("early", "cut"):
        kept = BEAT_BYTES * count
        return bytes(feat[:kept]) + bytes([ZERO_BYTE] * (BEATS * BEAT_BYTES - kept))
    return bytes(feat)


class SourceItem:
    def __init__(self, beats, tag):
        self.beats = beats
        self.tag = tag
        self.first_cycle = None
        self.last_cycle = None
        self.done = Event()


class AxisSource:
    """Drives s_axis_feat_*: queued frames, optional random valid gaps."""

    def __init__(self, dut, clock_reset, prefix="s_axis_feat", seed=1):
        self.clock_reset = clock_reset
        self.clk = clock_reset.clk
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.rng = random.Random(seed)
        self.gap_probability = 0.0
        self.max_gap = 3
        self.queue = collections.deque()
        self.wakeup = Event()
        self.beats_sent = 0
        self.idle = Event()
        self.idle.set()
        self.tvalid.value = 0
        self.tlast.value = 0
        self.tdata.value = 0
        self.tuser.value = 0
        self.task = cocotb.start_soon(self._run())

    def send(self, beats, tag=None):
        item = SourceItem(beats, tag)
        self.queue.append(item)
        self.idle.clear()
        self.wakeup.set()
        return item

    def flush(self):
        """Drop queued frames and release TVALID, for a reset in mid-traffic."""
        self.queue.clear()
        self.task.cancel()
        self.tvalid.value = 0
        self.idle.set()
        self.task = cocotb.start_soon(self._run())

    async def _handshake(self):
        while True:
            await RisingEdge(self.clk)
            if int(self.tready.value) == 1:
                return
            await ReadOnly()
            if int(self.tready.value) == 0:
                await RisingEdge(self.tready)

    async def _run(self):
        while True:
            if not self.queue:
                self.tvalid.value = 0
                self.idle.set()
                self.wakeup.clear()
                await self.wakeup.wait()
                continue
            item = self.queue.popleft()
            for index, beat in enumerate(item.beats):
                if self.gap_probability > 0 and self.rng.random() < self.gap_probability:
                    self.tvalid.value = 0
                    await ClockCycles(self.clk, self.rng.randint(1, self.max_gap))
                self.tdata.value = beat.data
                self.tuser.value = beat.user
                self.tlast.value = int(beat.last)
                self.tvalid.value = 1
                await self._handshake()
                self.beats_sent += 1
                cycle = self.clock_reset.cycle()
                if index == 0:
                    item.first_cycle = cycle
                if index == len(item.beats) - 1:
                    item.last_cycle = cycle
            item.done.set()
            if not self.queue:
                self.tvalid.value = 0


class Mask:
    __slots__ = ("seq", "fallback", "data", "cycle", "index")

    def __init__(self, seq, fallback, data, cycle, index):
        self.seq = seq
        self.fallback = fallback
        self.data = data
        self.cycle = cycle
        self.index = index

    def codes(self):
        """Mask exponents, one per band (bytes are positive LNS8 codes)."""
        out = []
        for byte in self.data:
            exp = byte & 0x7F
            out.append(exp - 128 if exp >= 64 else exp)
        return out


class AxisSink:
    """Drives m_axis_mask_tready and assembles masks from the accepted beats.

    Checks the stream rules on the way: TLAST only on the fourth beat, TUSER held
    for the frame, and TVALID with stable payload while a beat is stalled.
    """

    LONG_HOLD = 32

    def __init__(self, dut, clock_reset, prefix="m_axis_mask", seed=2):
        self.clock_reset = clock_reset
        self.clk = clock_reset.clk
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.rng = random.Random(seed)
        self.ready_probability = 1.0
        self.hold_cycles = 0
        self.hold_after = None  # (beats accepted, cycles)
        self.beats = []
        self.masks = []
        self.errors = []
        self.listeners = []
        self.beat_count = 0
        self.stalled = None
        self.tready.value = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.tready.value = 0

    def restart(self):
        """Forget a partly received mask, for a reset in mid-traffic."""
        self.stop()
        self.beats = []
        self.stalled = None
        self.start()

    def hold(self, cycles):
        self.hold_cycles = cycles

    def hold_after_beats(self, beats, cycles):
        self.hold_after = (beats, cycles)

    def error(self, text):
        self.errors.append(f"cycle {self.clock_reset.cycle()}: {text}")

    def _ready(self):
        if self.hold_after is not None and self.beat_count >= self.hold_after[0]:
            self.hold_cycles = self.hold_after[1]
            self.hold_after = None
        if self.hold_cycles > 0:
            self.hold_cycles -= 1
            return 0
        if self.ready_probability >= 1.0:
            return 1
        return int(self.rng.random() < self.ready_probability)

    async def _run(self):
        while True:
            if self.hold_cycles > self.LONG_HOLD:
                # long holds wait on a timer rather than on every edge
                cycles = self.hold_cycles
                self.hold_cycles = 0
                self.tready.value = 0
                await self.clock_reset.wait(cycles)
                self._sample(0)
                continue
            ready = self._ready()
            self.tready.value = ready
            if (
                ready
                and self.hold_cycles == 0
                and self.hold_after is None
                and self.ready_probability >= 1.0
                and self.stalled is None
            ):
                await ReadOnly()
                if int(self.tvalid.value) == 0:
                    await RisingEdge(self.tvalid)
            await RisingEdge(self.clk)
            self._sample(ready)

    def _sample(self, ready):
        """Check and take the beat at this rising edge (values are those before the edge)."""
        if self.clock_reset.in_reset():
            if int(self.tvalid.value):
                self.error("TVALID high in reset")
            self.stalled = None
            return
        valid = int(self.tvalid.value)
        payload = None
        if valid:
            payload = (self.tdata.value.to_unsigned(), self.tuser.value.to_unsigned(), int(self.tlast.value))
        if self.stalled is not None:
            if not valid:
                self.error("TVALID dropped while the beat was stalled")
            elif payload != self.stalled:
                self.error("payload changed while the beat was stalled")
        if not valid:
            self.stalled = None
            return
        if not ready:
            self.stalled = payload
            return
        self.stalled = None
        self._accept(*payload)

    def _accept(self, data, user, last):
        self.beat_count += 1
        self.beats.append((data, user, last))
        position = len(self.beats)
        if position > 1 and user != self.beats[0][1]:
            self.error(f"TUSER changed inside a mask: {self.beats[0][1]:#x} then {user:#x}")
        if last != (position == BEATS):
            self.error(f"TLAST {last} on mask beat {position - 1}")
        if position < BEATS and not last:
            return
        data_bytes = b"".join(d.to_bytes(BEAT_BYTES, "little") for d, _, _ in self.beats)
        data_bytes = data_bytes.ljust(BEATS * BEAT_BYTES, bytes([ZERO_BYTE]))
        first_user = self.beats[0][1]
        mask = Mask(first_user & 0xFFFF, (first_user >> 16) & 1, data_bytes, self.clock_reset.cycle(), len(self.masks))
        self.beats = []
        self.masks.append(mask)
        for listener in self.listeners:
            listener(mask)
