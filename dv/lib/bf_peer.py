import dataclasses
import random
import zlib

VERSION = 1
HEADER_WORDS = 8
PAYLOAD_WORDS = 16
SHORT_WORDS = HEADER_WORDS + PAYLOAD_WORDS + 1
LONG_WORDS = HEADER_WORDS + 2 * PAYLOAD_WORDS + 1
STAGING_WORDS = LONG_WORDS
FRAME_TICKS = 32
SLOTS = 256

# link states as sent in word 0
OFF, ACQUIRE, LOCKED, LOST = range(4)


def crc32_words(words):
    data = b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def serial_newer(a, b, bits=16):
    """True when a is newer than b by serial comparison on `bits` bits."""
    diff = (a - b) % (1 << bits)
    return 1 <= diff <= (1 << (bits - 1)) - 1


def serial_diff(a, b, bits=16):
    diff = (a - b) % (1 << bits)
    return diff - (1 << bits) if diff >= 1 << (bits - 1) else diff


def pack_samples(samples):
    return [(samples[2 * j] & 0xFFFF) | ((samples[2 * j + 1] & 0xFFFF) << 16) for j in range(PAYLOAD_WORDS)]


def unpack_samples(words):
    out = []
    for word in words:
        out += [signed16(word), signed16(word >> 16)]
    return out


# PACKET FORMAT
@dataclasses.dataclass
class Packet:
    seq: int = 0
    side: int = 0
    fresh: int = 0
    link_state: int = ACQUIRE
    prev_valid: int = 0
    echo_valid: int = 0
    pending_valid: int = 0
    d: int = 128
    pending_frame: int = 0
    prev_tx_time: int = 0
    prev_seq: int = 0
    echo_seq: int = 0
    echo_rx_time: int = 0
    active_settings: int = 0x40
    active_epoch: int = 0
    pending_epoch: int = 0
    pending_settings: int = 0
    payload: list = dataclasses.field(default_factory=lambda: [0] * FRAME_TICKS)
    redundant: list = None  # samples of frame seq - 1, or None
    version: int = VERSION

    def header(self):
        word0 = (
            (self.version & 0xF)
            | (self.side & 1) << 4
            | (self.fresh & 1) << 5
            | (1 if self.redundant is not None else 0) << 6
            | (self.link_state & 3) << 7
            | (self.prev_valid & 1) << 9
            | (self.echo_valid & 1) << 10
            | (self.pending_valid & 1) << 11
            | (self.seq & 0xFFFF) << 16
        )
        pending = self.pending_valid
        return [
            word0,
            (self.d & 0xFF) | ((self.pending_frame & 0xFFFF) << 16 if pending else 0),
            self.prev_tx_time & 0xFFFFFFFF if self.prev_valid else 0,
            (self.prev_seq & 0xFFFF if self.prev_valid else 0)
            | ((self.echo_seq & 0xFFFF) << 16 if self.echo_valid else 0),
            self.echo_rx_time & 0xFFFFFFFF if self.echo_valid else 0,
            self.active_settings & 0xFFFFFF,
            (self.active_epoch & 0xFFFF) | ((self.pending_epoch & 0xFFFF) << 16 if pending else 0),
            self.pending_settings & 0xFFFFFF if pending else 0,
        ]

    def words(self):
        body = self.header() + pack_samples(self.payload)
        if self.redundant is not None:
            body += pack_samples(self.redundant)
        return body + [crc32_words(body)]


def decode(words):
    """Fields of a well-formed packet; raises ValueError on a bad length, CRC or version."""
    problem = check(words)
    if problem:
        raise ValueError(problem)
    word0 = words[0]
    redundant = bool(word0 >> 6 & 1)
    return Packet(
        version=word0 & 0xF,
        side=word0 >> 4 & 1,
        fresh=word0 >> 5 & 1,
        link_state=word0 >> 7 & 3,
        prev_valid=word0 >> 9 & 1,
        echo_valid=word0 >> 10 & 1,
        pending_valid=word0 >> 11 & 1,
        seq=word0 >> 16,
        d=words[1] & 0xFF,
        pending_frame=words[1] >> 16,
        prev_tx_time=words[2],
        prev_seq=words[3] & 0xFFFF,
        echo_seq=words[3] >> 16,
        echo_rx_time=words[4],
        active_settings=words[5] & 0xFFFFFF,
        active_epoch=words[6] & 0xFFFF,
        pending_epoch=words[6] >> 16,
        pending_settings=words[7] & 0xFFFFFF,
        payload=unpack_samples(words[8:24]),
        redundant=unpack_samples(words[24:40]) if redundant else None,
    )


def check(words):
    """The receiver's checks in their order: length, then CRC, then version. Returns None when all pass."""
    if not words:
        return "length"
    redundant = words[0] >> 6 & 1
    if len(words) != (LONG_WORDS if redundant else SHORT_WORDS):
        return "length"
    if crc32_words(words[:-1]) != words[-1]:
        return "crc"
    if words[0] & 0xF != VERSION:
        return "version"
    return None


def reserved_bits(words):
    """Reserved bits that are set in a packet the block sent (they must be zero)."""
    masks = {0: 0xF000, 1: 0xFF00, 5: 0xFF000000, 7: 0xFF000000}
    return {index: words[index] & mask for index, mask in masks.items() if words[index] & mask}


def valid_field_zeros(packet, words):
    """Fields that must be zero because their valid flag is clear, and are not."""
    wrong = []
    if not packet.prev_valid and (words[2] or words[3] & 0xFFFF):
        wrong.append("PREV fields without PREV_VALID")
    if not packet.echo_valid and (words[4] or words[3] >> 16):
        wrong.append("ECHO fields without ECHO_VALID")
    if not packet.pending_valid and (words[1] >> 16 or words[6] >> 16 or words[7]):
        wrong.append("pending fields without PENDING_VALID")
    return wrong


# CORRUPTIONS
def corrupt(words, kind, rng):
    """A copy of a packet damaged in one way: crc, length (short or long), version, or bit (one bit of the body,
    which the CRC then catches)."""
    words = list(words)
    if kind == "crc":
        words[-1] ^= 1 << rng.randrange(32)
    elif kind == "bit":
        index = rng.randrange(len(words) - 1)
        words[index] ^= 1 << rng.randrange(32)
    elif kind == "short":
        words = words[: rng.randrange(1, len(words))]
    elif kind == "long":
        words = words + [rng.getrandbits(32) for _ in range(rng.randint(1, 20))]
    elif kind == "version":
        words[0] = (words[0] & ~0xF) | rng.choice([v for v in range(16) if v != VERSION])
        words[-1] = crc32_words(words[:-1])
    else:
        raise ValueError(kind)
    return words


# REMOTE CLOCK
class RemoteClock:
    """Tick schedule and local time of a side that the testbench plays: tick r at cycle start + floor(r period)."""

    def __init__(self, start, period, recip, first_tick=0):
        self.start = start
        self.period = period
        self.recip = recip
        self.first_tick = first_tick

    def tick_cycle(self, r):
        return self.start + int((r - self.first_tick) * self.period)

    def last_tick(self, cycle):
        if cycle < self.start:
            return None
        r = self.first_tick + int((cycle - self.start) / self.period)
        while self.tick_cycle(r + 1) <= cycle:
            r += 1
        while r > self.first_tick and self.tick_cycle(r) > cycle:
            r -= 1
        return r

    def time(self, cycle):
        """The 32-bit local time {n_last, frac} in a cycle, as the block forms its own."""
        r = self.last_tick(cycle)
        if r is None:
            return (((self.first_tick - 1) & 0xFFFFFF) << 8) | 0xFF
        c = min(cycle - self.tick_cycle(r), 0xFFFF)
        frac = min(255, (c * self.recip) >> 16)
        return ((r & 0xFFFFFF) << 8) | frac


def remote_sample(r, seed=0):
    """The remote beam y at remote tick r: a deterministic pseudo-random sample, so a copy always matches."""
    return random.Random((seed << 32) ^ (r & 0xFFFFFF) ^ 0x5A5A5A).randint(-12000, 12000)


# SCRIPTED PEER
class ScriptedPeer:
    """The other ear as a script: one packet per remote frame, timestamps from its own clock, echoes of the
    block's packets, agreement fields as the test sets them, and its own corruptions.

    The packet of frame k leaves build_delay cycles after remote tick 32k + 31 and is timed then. The link
    model carries it to the block. The block's packets reach the peer `latency` cycles after their first
    word. Taken in the order of arrival, each one newer than all before it becomes the newest, and the peer
    echoes the one that was newest before it."""

    def __init__(self, clock, rng, side=0, d=128, redundant=False, seed=0, build_delay=150):
        self.clock = clock
        self.rng = rng
        self.side = side
        self.d = d
        self.latency = 0  # cycles from the block's first word to the peer's RX time, set by the harness
        self.redundant = redundant
        self.seed = seed
        self.build_delay = build_delay
        self.fresh = 0
        self.link_state = ACQUIRE
        self.active_settings = 0x40
        self.active_epoch = 0
        self.pending = None  # (epoch, settings, frame)
        self.next_frame = 0
        self.prev = None  # (seq, tx time) of the last packet sent
        self.arrivals = []  # (arrival cycle, seq, rx time) of the block's packets
        self.corruptions = {}  # frame -> kind of damage (see corrupt)
        self.silent = set()
        self.sent = []  # (frame, leave cycle, words)
        self.echo_enabled = True
        self.timestamps_enabled = True

    # the block's packets
    def hear(self, words, first_cycle):
        """A packet the block sent, with the cycle of its first word; arrives latency cycles later."""
        if check(words):
            return
        seq = words[0] >> 16
        arrival = first_cycle + self.latency
        self.arrivals.append((arrival, seq, self.clock.time(arrival)))

    def echo(self, cycle):
        newest = None
        echo = None
        for arrival, seq, rx_time in sorted(self.arrivals):
            if arrival > cycle:
                break
            if newest is None or serial_newer(seq, newest[0]):
                echo = newest
                newest = (seq, rx_time)
        return echo

    # the peer's packets
    def frame_samples(self, frame):
        base = FRAME_TICKS * frame
        return [remote_sample(base + i, self.seed) for i in range(FRAME_TICKS)]

    def build(self, frame, cycle):
        echo = self.echo(cycle) if self.echo_enabled else None
        packet = Packet(
            seq=frame & 0xFFFF,
            side=self.side,
            fresh=self.fresh,
            link_state=self.link_state,
            d=self.d,
            active_settings=self.active_settings,
            active_epoch=self.active_epoch,
            payload=self.frame_samples(frame),
            redundant=self.frame_samples(frame - 1) if self.redundant else None,
        )
        if self.prev is not None and self.timestamps_enabled:
            packet.prev_valid = 1
            packet.prev_seq, packet.prev_tx_time = self.prev
        if echo is not None and self.timestamps_enabled:
            packet.echo_valid = 1
            packet.echo_seq, packet.echo_rx_time = echo
        if self.pending is not None:
            packet.pending_valid = 1
            packet.pending_epoch, packet.pending_settings, packet.pending_frame = self.pending
        self.prev = (frame & 0xFFFF, self.clock.time(cycle))
        return packet

    def leave_cycle(self, frame):
        return self.clock.tick_cycle(FRAME_TICKS * frame + FRAME_TICKS - 1) + self.build_delay

    def build_due(self, cycle):
        """Packets that leave by this cycle, as (frame, leave cycle, words), with the peer's own corruptions."""
        out = []
        while self.leave_cycle(self.next_frame) <= cycle:
            frame = self.next_frame
            self.next_frame += 1
            if frame in self.silent:
                continue
            leave = self.leave_cycle(frame)
            words = self.build(frame, leave).words()
            self.sent.append((frame, leave, words))
            kind = self.corruptions.get(frame)
            if kind is not None:
                words = corrupt(words, kind, self.rng)
            out.append((frame, leave, words))
        return out

    def restart(self, cycle, new_frame):
        """The peer resets: fresh, timestamps and echoes forgotten, and its frames start again at new_frame."""
        self.fresh = 1
        self.active_epoch = 0
        self.active_settings = 0x40
        self.pending = None
        self.prev = None
        self.arrivals = []
        first_tick = FRAME_TICKS * new_frame
        self.clock = RemoteClock(cycle, self.clock.period, self.clock.recip, first_tick)
        self.next_frame = new_frame
