import collections
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge

BEAT_BYTES = 8
SIZE_8_BYTES = 3
BURST_INCR = 1
CACHE_BUFFERABLE_MODIFIABLE = 0b0011
RESP_OKAY = 0
RESP_SLVERR = 2
PAGE_BYTES = 4096


class Burst:
    __slots__ = ("id", "addr", "len", "size", "burst", "cache", "prot", "cycle")

    def __init__(self, **fields):
        for name, value in fields.items():
            setattr(self, name, value)


class AxiReadMemory:
    """Answers AR requests from an image in memory, in order, after `latency` cycles.

    Every request is checked: 8-byte beats, INCR bursts, aligned, inside the image,
    and not crossing a 4 KiB boundary.
    """

    def __init__(self, dut, clock_reset, prefix="m_axi", seed=3):
        self.clock_reset = clock_reset
        self.clk = clock_reset.clk
        sig = lambda name: getattr(dut, f"{prefix}_{name}")  # noqa: E731
        self.arid, self.araddr, self.arlen = sig("arid"), sig("araddr"), sig("arlen")
        self.arsize, self.arburst = sig("arsize"), sig("arburst")
        self.arcache, self.arprot = sig("arcache"), sig("arprot")
        self.arvalid, self.arready = sig("arvalid"), sig("arready")
        self.rid, self.rdata, self.rresp = sig("rid"), sig("rdata"), sig("rresp")
        self.rlast, self.rvalid, self.rready = sig("rlast"), sig("rvalid"), sig("rready")
        self.rng = random.Random(seed)
        self.base = 0
        self.image = b""
        self.latency = 4
        self.ar_ready_probability = 1.0
        self.r_gap_probability = 0.0
        self.error_addresses = set()
        self.bursts = []
        self.errors = []
        self.beats_sent = 0
        self.error_beats_sent = 0
        self.stray_accepted = 0
        self.fetched = collections.Counter()
        self.queue = collections.deque()
        self.wakeup = Event()
        self.tasks = []
        self._idle_outputs()
        clock_reset.reset_listeners.append(self.on_reset)

    def load_image(self, base, image):
        self.base = base
        self.image = bytes(image)
        self.fetched.clear()
        self.error_beats_sent = 0

    def _idle_outputs(self):
        self.arready.value = 0
        self.rvalid.value = 0
        self.rlast.value = 0
        self.rresp.value = 0
        self.rid.value = 0
        self.rdata.value = 0

    def start(self):
        self.tasks = [cocotb.start_soon(self._ar_loop()), cocotb.start_soon(self._r_loop())]
        return self

    def on_reset(self):
        """The interconnect is reset with the block: drop every outstanding burst."""
        for task in self.tasks:
            task.cancel()
        self.queue.clear()
        self._idle_outputs()
        if self.tasks:
            self.start()

    def error(self, text):
        self.errors.append(f"cycle {self.clock_reset.cycle()}: {text}")

    def send_stray(self, count):
        """R beats that answer no request, as an interconnect may deliver after a reset."""
        beats = [(0, self.rng.getrandbits(64), RESP_OKAY, 1) for _ in range(count)]
        self.queue.append(("stray", self.clock_reset.cycle(), beats))
        self.wakeup.set()

    def check_request(self, burst):
        beats = burst.len + 1
        if burst.size != SIZE_8_BYTES:
            self.error(f"ARSIZE {burst.size}, expected {SIZE_8_BYTES}")
        if burst.burst != BURST_INCR:
            self.error(f"ARBURST {burst.burst}, expected INCR")
        if burst.cache != CACHE_BUFFERABLE_MODIFIABLE or burst.prot != 0:
            self.error(f"ARCACHE {burst.cache:#06b} ARPROT {burst.prot}, expected 0b0011 and 0")
        if self.bursts and burst.id != self.bursts[0].id:
            self.error(f"ARID {burst.id} differs from the first burst's {self.bursts[0].id}")
        if burst.addr % BEAT_BYTES:
            self.error(f"ARADDR {burst.addr:#x} not 8-byte aligned")
        if burst.addr % PAGE_BYTES + beats * BEAT_BYTES > PAGE_BYTES:
            self.error(f"burst at {burst.addr:#x} of {beats} beats crosses a 4 KiB boundary")
        if burst.addr < self.base or burst.addr + beats * BEAT_BYTES > self.base + len(self.image):
            self.error(f"burst at {burst.addr:#x} of {beats} beats leaves the image")

    def beat_data(self, addr):
        offset = addr - self.base
        if 0 <= offset and offset + BEAT_BYTES <= len(self.image):
            return int.from_bytes(self.image[offset:offset + BEAT_BYTES], "little")
        return 0

    async def _ar_loop(self):
        while True:
            ready = 1 if self.ar_ready_probability >= 1.0 else int(self.rng.random() < self.ar_ready_probability)
            self.arready.value = ready
            if ready and self.ar_ready_probability >= 1.0:
                await ReadOnly()
                if int(self.arvalid.value) == 0:
                    await RisingEdge(self.arvalid)
            await RisingEdge(self.clk)
            if self.clock_reset.in_reset():
                if int(self.arvalid.value):
                    self.error("ARVALID high in reset")
                continue
            if not (ready and int(self.arvalid.value)):
                continue
            burst = Burst(
                id=self.arid.value.to_unsigned(),
                addr=self.araddr.value.to_unsigned(),
                len=self.arlen.value.to_unsigned(),
                size=self.arsize.value.to_unsigned(),
                burst=self.arburst.value.to_unsigned(),
                cache=self.arcache.value.to_unsigned(),
                prot=self.arprot.value.to_unsigned(),
                cycle=self.clock_reset.cycle(),
            )
            self.bursts.append(burst)
            self.check_request(burst)
            beats = []
            for index in range(burst.len + 1):
                addr = burst.addr + BEAT_BYTES * index
                self.fetched[addr] += 1
                resp = RESP_SLVERR if addr in self.error_addresses else RESP_OKAY
                beats.append((burst.id, self.beat_data(addr), resp, int(index == burst.len)))
            self.queue.append(("burst", burst.cycle + self.latency, beats))
            self.wakeup.set()

    async def _r_loop(self):
        while True:
            if not self.queue:
                self.rvalid.value = 0
                self.wakeup.clear()
                await self.wakeup.wait()
                continue
            kind, due, beats = self.queue.popleft()
            wait = due - self.clock_reset.cycle()
            if wait > 0:
                self.rvalid.value = 0
                await ClockCycles(self.clk, wait)
            driven = [None, None, None]
            for rid, data, resp, last in beats:
                if self.r_gap_probability > 0 and self.rng.random() < self.r_gap_probability:
                    self.rvalid.value = 0
                    await ClockCycles(self.clk, self.rng.randint(1, 4))
                # write only what changes: every signal write costs a callback
                for index, (signal, value) in enumerate(((self.rid, rid), (self.rresp, resp), (self.rlast, last))):
                    if driven[index] != value:
                        signal.value = value
                        driven[index] = value
                self.rdata.value = data
                self.rvalid.value = 1
                await self._handshake()
                self.beats_sent += 1
                if resp != RESP_OKAY:
                    self.error_beats_sent += 1
                if kind == "stray":
                    self.stray_accepted += 1
            self.rlast.value = 0
            if not self.queue:
                self.rvalid.value = 0

    async def _handshake(self):
        while True:
            await RisingEdge(self.clk)
            if int(self.rready.value) == 1 and not self.clock_reset.in_reset():
                return
            await ReadOnly()
            if int(self.rready.value) == 0:
                await RisingEdge(self.rready)

    def image_fetched_once(self):
        """True when every beat of the image was requested exactly once since load_image."""
        wanted = range(self.base, self.base + len(self.image), BEAT_BYTES)
        return all(self.fetched[a] == 1 for a in wanted) and sum(self.fetched.values()) == len(wanted)
