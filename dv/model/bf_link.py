import math
import random
import zlib
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF

# Draws per packet, always taken in this order whatever faults are enabled, so
# that a scripted fault leaves every other packet's timing unchanged.
DRAWS = ("jitter", "drop", "duplicate", "duplicate_after", "corrupt", "corrupt_word", "reorder", "stall")


@dataclass
class Delivery:
    words: list
    sent: float
    due: float
    frame: int
    index: int                 # send order on this link
    copy: int = 0              # 0 the packet itself, 1 a duplicate
    corrupted: bool = False
    order: int = 0             # tie-break among equal due times

    def sort_key(self):
        return (self.due, self.order)


@dataclass
class Script:
    drops: set = field(default_factory=set)
    duplicates: dict = field(default_factory=dict)   # frame -> list of extra delays
    corruptions: dict = field(default_factory=dict)  # frame -> list of (word, bit), None for random
    delays: dict = field(default_factory=dict)       # frame -> extra delay
    reorders: set = field(default_factory=set)
    stalls: list = field(default_factory=list)       # (start, end) in link time


def crc_ok(words):
    """True when the last word is the CRC-32 of the words before it, LSB first."""
    if len(words) < 2:
        return False
    data = b"".join(int(word & MASK32).to_bytes(4, "little") for word in words[:-1])
    return zlib.crc32(data) & MASK32 == words[-1] & MASK32


class Link:
    """One direction of the ear-to-ear link.

    Time is whatever unit the caller uses (cycles, ticks or seconds), the same
    for latency, jitter, send and due times. A packet sent at time t is due at
    t + latency + u, with u uniform in [-jitter, +jitter], never before t. With
    integer=True every due time is rounded half up to a whole unit.

    Scripted faults name a packet by its frame: the frame given to send(), or
    the send index on this link when none is given.
    """

    def __init__(self, seed, latency, jitter=0.0, integer=True, drop=0.0, duplicate=0.0,
                 duplicate_after=None, corrupt=0.0, corrupt_bits=1, reorder=0.0, stall=0.0,
                 stall_length=0.0):
        if latency < 0 or jitter < 0:
            raise ValueError("latency and jitter must not be negative")
        if not 1 <= corrupt_bits <= 4:
            raise ValueError("corrupt_bits must lie in 1 to 4, so that the CRC always fails")
        for name, value in (("drop", drop), ("duplicate", duplicate), ("corrupt", corrupt),
                            ("reorder", reorder), ("stall", stall)):
            if not 0.0 <= value <= 1.0:
                raise ValueError(f"{name} probability {value} outside 0 to 1")
        self.seed = seed
        self.latency = latency
        self.jitter = jitter
        self.integer = integer
        self.drop_probability = drop
        self.duplicate_probability = duplicate
        self.duplicate_after = latency if duplicate_after is None else duplicate_after
        self.corrupt_probability = corrupt
        self.corrupt_bits = corrupt_bits
        self.reorder_probability = reorder
        self.stall_probability = stall
        self.stall_length = stall_length
        self.script = Script()
        self._random = random.Random(seed)
        self._queue = []
        self._held = []            # reordered packets waiting for the next one
        self._sent = 0
        self._order = 0
        self.stats = {"sent": 0, "dropped": 0, "duplicated": 0, "corrupted": 0, "reordered": 0,
                      "stalled": 0, "delivered": 0}

    # SCRIPT
    def drop(self, frame):
        self.script.drops.add(frame)

    def fade(self, first, count):
        """Drop the packets of frames first .. first + count - 1."""
        for frame in range(first, first + count):
            self.script.drops.add(frame)

    def duplicate(self, frame, after):
        """Deliver a second copy of the packet of frame, later by after."""
        self.script.duplicates.setdefault(frame, []).append(after)

    def corrupt(self, frame, word=None, bit=None):
        """Flip one bit of the packet of frame, at a random place unless given."""
        self.script.corruptions.setdefault(frame, []).append((word, bit))

    def delay(self, frame, extra):
        """Deliver the packet of frame later by extra."""
        self.script.delays[frame] = self.script.delays.get(frame, 0) + extra

    def reorder(self, frame):
        """Deliver the packet of frame just after the next packet sent on this link."""
        self.script.reorders.add(frame)

    def stall(self, start, end):
        """Hold every delivery due in [start, end) until end."""
        if end < start:
            raise ValueError("a stall ends before it starts")
        self.script.stalls.append((start, end))

    # SENDING
    def _round(self, time):
        return math.floor(time + 0.5) if self.integer else time

    def _stalled_until(self, due):
        """The end of the stall that holds a delivery due at due, or due itself."""
        moved = True
        while moved:
            moved = False
            for start, end in self.script.stalls:
                if start <= due < end:
                    due = end
                    moved = True
        return due

    def _corrupted(self, words, places, draw):
        """A copy of words with the named bits flipped, a random place for each None.

        The places are kept distinct, because a bit flipped twice would leave the
        CRC intact. Up to 4 flips in one packet of at most 41 words always fail
        the CRC-32.
        """
        chooser = random.Random(draw)
        chosen = set()
        for word, bit in places:
            while True:
                place = (chooser.randrange(len(words)) if word is None else word % len(words),
                         chooser.randrange(32) if bit is None else bit % 32)
                if place not in chosen or (word is not None and bit is not None):
                    break
            chosen ^= {place}
        copy = [int(word) & MASK32 for word in words]
        for word, bit in chosen:
            copy[word] ^= 1 << bit
        if crc_ok(words) and crc_ok(copy):
            raise ValueError("corruption left the CRC valid")
        return copy

    def _push(self, delivery):
        self._order += 1
        delivery.order = self._order
        self._queue.append(delivery)

    def send(self, words, time, frame=None):
        """Take one packet sent at time. Returns its frame key."""
        index = self._sent
        self._sent += 1
        self.stats["sent"] += 1
        key = index if frame is None else frame
        draws = {name: self._random.random() for name in DRAWS}
        words = [int(word) & MASK32 for word in words]

        jitter = (2.0 * draws["jitter"] - 1.0) * self.jitter
        due = max(time, self._round(time + self.latency + jitter))
        due += self.script.delays.get(key, 0)

        # faults by script or by chance
        dropped = key in self.script.drops or draws["drop"] < self.drop_probability
        duplicates = list(self.script.duplicates.get(key, []))
        if draws["duplicate"] < self.duplicate_probability:
            duplicates.append(self._round(draws["duplicate_after"] * self.duplicate_after))
        places = list(self.script.corruptions.get(key, []))
        if draws["corrupt"] < self.corrupt_probability:
            places += [(None, None)] * self.corrupt_bits
        reordered = key in self.script.reorders or draws["reorder"] < self.reorder_probability
        if draws["stall"] < self.stall_probability:
            self.script.stalls.append((due, due + self.stall_length))

        # a held packet follows this one
        released = self._held
        self._held = []

        if dropped:
            self.stats["dropped"] += 1
        else:
            corrupted = bool(places)
            body = self._corrupted(words, places, draws["corrupt_word"]) if corrupted else words
            if corrupted:
                self.stats["corrupted"] += 1
            packet = Delivery(body, time, due, key, index, corrupted=corrupted)
            if reordered:
                self.stats["reordered"] += 1
                self._held.append(packet)
            else:
                self._push(packet)
            for after in duplicates:
                self.stats["duplicated"] += 1
                self._push(Delivery(list(body), time, due + after, key, index, copy=1,
                                    corrupted=corrupted))

        for packet in released:
            packet.due = max(packet.due, due)
            self._push(packet)
        return key

    def flush(self):
        """Release packets held for reordering when no packet follows them."""
        for packet in self._held:
            self._push(packet)
        self._held = []

    # DELIVERY
    def due(self, time):
        """Deliveries due at or before time, in delivery order, each once."""
        ready = []
        waiting = []
        for delivery in self._queue:
            actual = self._stalled_until(delivery.due)
            if actual != delivery.due:
                self.stats["stalled"] += 1
                delivery.due = actual
            (ready if delivery.due <= time else waiting).append(delivery)
        self._queue = waiting
        ready.sort(key=Delivery.sort_key)
        self.stats["delivered"] += len(ready)
        return ready

    def next_due(self):
        """The earliest due time of a packet in flight, or None."""
        if not self._queue:
            return None
        return min(self._stalled_until(delivery.due) for delivery in self._queue)

    def stalled(self, time):
        """True while a stall holds this direction."""
        return any(start <= time < end for start, end in self.script.stalls)

    def in_flight(self):
        return len(self._queue) + len(self._held)


def link_pair(seed, latency, jitter=0.0, **faults):
    """Two independent directions (left to right, right to left) from one seed."""
    chooser = random.Random(seed)
    seeds = (chooser.getrandbits(32), chooser.getrandbits(32))
    return tuple(Link(each, latency, jitter, **faults) for each in seeds)
