import collections

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time


def read_int(handle):
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return int(value.to_unsigned())
    return int(value)


class Throttle:
    """Random stall pattern: runs of go cycles and stall cycles."""

    def __init__(self, rng, stall=0.0, max_run=8):
        self.rng = rng
        self.stall = stall
        self.max_run = max_run
        self.hold = 0
        self.holding = False

    def set(self, stall, max_run=None):
        self.stall = stall
        if max_run is not None:
            self.max_run = max_run
        self.hold = 0
        self.holding = False

    def go(self):
        if self.stall <= 0.0:
            return True
        if self.hold > 0:
            self.hold -= 1
            return not self.holding
        self.holding = self.rng.random() < self.stall
        self.hold = self.rng.randint(0, self.max_run - 1)
        return not self.holding


class Clocked:
    def __init__(self, clk, period_ns):
        self.clk = clk
        self.period = period_ns

    def cycle(self):
        return int(round(get_sim_time(unit="ns") / self.period))


class Source(Clocked):
    """Drives valid and the beat fields; holds a beat until it is accepted."""

    def __init__(self, clk, period_ns, valid, ready, fields, throttle, name):
        super().__init__(clk, period_ns)
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.throttle = throttle
        self.name = name
        self.queue = collections.deque()
        self.current = None
        self.accepted = []  # cycles of accepted beats
        self.on_accept = None
        self.enabled = True
        valid.value = 0

    def put(self, beat):
        self.queue.append(beat)

    def pending(self):
        return len(self.queue) + (self.current is not None)

    def flush(self):
        """Drops every beat not yet accepted, as an aborted source does."""
        self.queue.clear()
        self.current = None
        self.valid.value = 0

    def offer_now(self):
        """Drives the next beat in this cycle, ahead of the next clock edge and the throttle."""
        if self.current is None and self.queue and self.enabled:
            self.current = self.queue.popleft()
        self._drive()

    def _drive(self):
        if self.current is None and self.queue and self.enabled and self.throttle.go():
            self.current = self.queue.popleft()
        if self.current is None:
            self.valid.value = 0
            return
        for key, value in self.current.items():
            if key in self.fields:
                self.fields[key].value = value
        self.valid.value = 1

    async def run(self):
        self._drive()
        while True:
            await RisingEdge(self.clk)
            if self.current is not None and read_int(self.ready):
                self.accepted.append(self.cycle())
                if self.on_accept is not None:
                    self.on_accept(self.current)
                self.current = None
            self._drive()


class Sink(Clocked):
    """Drives ready from a throttle and collects accepted beats."""

    def __init__(self, clk, period_ns, valid, ready, fields, throttle, name, callback=None):
        super().__init__(clk, period_ns)
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.throttle = throttle
        self.name = name
        self.callback = callback
        self.beats = []
        self.ready_now = 0
        ready.value = 0

    async def run(self):
        while True:
            self.ready_now = 1 if self.throttle.go() else 0
            self.ready.value = self.ready_now
            await RisingEdge(self.clk)
            if self.ready_now and read_int(self.valid):
                beat = {key: read_int(handle) for key, handle in self.fields.items()}
                beat["cycle"] = self.cycle()
                self.beats.append(beat)
                if self.callback is not None:
                    self.callback(beat)


class Handshake(Clocked):
    """Records the cycles in which a valid/ready pair fires."""

    def __init__(self, clk, period_ns, valid, ready):
        super().__init__(clk, period_ns)
        self.valid = valid
        self.ready = ready
        self.cycles = []

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            if read_int(self.valid) and read_int(self.ready):
                self.cycles.append(self.cycle())


async def cycle_watchdog(clk, limit):
    """Fails the test once it has run limit cycles."""
    for _ in range(limit):
        await RisingEdge(clk)
    raise AssertionError(f"cycle watchdog: test still running after {limit} cycles")


async def watch_reset_transfers(clk, rst_n, streams, report, cycle):
    """Reports any transfer on the (name, valid, ready) streams after the first cycle of reset."""
    in_reset = 0
    while True:
        await RisingEdge(clk)
        in_reset = in_reset + 1 if not read_int(rst_n) else 0
        if in_reset < 2:
            continue
        for name, valid, ready in streams:
            if read_int(valid) and read_int(ready):
                report(f"cycle {cycle()}: {name} transfer during reset")


def bytes_to_int(values):
    word = 0
    for index, byte in enumerate(values):
        word |= (byte & 0xFF) << (8 * index)
    return word


def int_to_bytes(word, count):
    return [(word >> (8 * index)) & 0xFF for index in range(count)]


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value
