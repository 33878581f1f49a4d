import bisect
import heapq
import logging
import pathlib
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer

import bf_regs as regs
from apb import ApbDriver
from bf_link import link_pair
from bf_scoreboard import BfScoreboard
from clock_reset import PERIOD_PS, ClockReset
from valid_ready import Throttle
from watchdog import Watchdog

CLEAR_WALK = 256
PASS_BOUND = 256
OUT_DEPTH = 4
APB_TIMEOUT = 600  # an access set up in reset waits over the clear walk
TICK_PERIOD = 260  # cycles of a paced tick until a test sets its own
SLEEP_MAX = 4096  # cycles the monitor may skip at once
SIM_LOG = pathlib.Path("sim.log")  # the runner's copy of the simulator output, in the build folder
CHECKER_ERROR = re.compile(r"^ERROR: \S+:\d+:")
QUIET_PORTS = (
    "s_axis_mic_tready",
    "m_axis_out_tvalid",
    "m_axis_link_tx_tvalid",
    "s_axis_link_rx_tready",
    "s_apb_pready",
    "irq_o",
)


def tick_recip(period):
    """TICK_RECIP for a tick period in cycles, round(2^24 / P) half up."""
    return ((1 << 25) // period + 1) >> 1


def level(handle):
    return int(handle.value)


def word(handle):
    return handle.value.to_unsigned()


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def figure(log, text, *args):
    log.info("BF figure: " + text, *args)


class Port:
    """An input of the block that is written only when its value changes."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = value
        handle.value = value

    def set(self, value):
        if value != self.value:
            self.value = value
            self.handle.value = value


# MICROPHONE SOURCE
class MicDriver:
    """Microphone pairs from samples(n), offered paced at a tick period, back to back, at random gaps or in bursts."""

    MODES = ("paced", "back_to_back", "random", "bursts")

    def __init__(self, ports, rng):
        self.data = Port(ports.s_axis_mic_tdata)
        self.valid = Port(ports.s_axis_mic_tvalid)
        self.rng = rng
        self.samples = lambda n: (0, 0)
        self.mode = "paced"
        self.period = TICK_PERIOD
        self.start = 0
        self.paced_base = 0
        self.limit = 0
        self.sent = 0
        self.run_left = 0
        self.current = None
        self.enabled = False
        self.due = 0
        self.late = 0  # paced ticks offered after their cycle

    def restart(self):
        self.current = None
        self.valid.set(0)
        self.sent = 0
        self.limit = 0
        self.due = 0

    def pace(self, period, start_cycle):
        """Paced ticks: tick sent + i is offered from cycle start_cycle + floor(i period)."""
        self.mode = "paced"
        self.period = period
        self.start = start_cycle
        self.paced_base = self.sent

    def load(self, samples, count):
        self.samples = samples
        self.limit = self.sent + count

    def finished(self):
        return self.sent >= self.limit and self.current is None

    def due_cycle(self, index):
        return self.start + int((index - self.paced_base) * self.period)

    def _next_gap(self):
        if self.mode == "back_to_back":
            return 0
        if self.mode == "random":
            return self.rng.randint(0, 400)
        if self.run_left > 0:
            self.run_left -= 1
            return 0
        self.run_left = self.rng.randint(0, 12)
        return self.rng.randint(300, 1500)

    def accepted(self, cycle):
        self.sent += 1
        self.current = None
        if self.mode != "paced":
            self.due = cycle + 1 + self._next_gap()

    def next_due(self):
        """The cycle from which the next sample is offered, or None when none is queued."""
        if not self.enabled or self.current is not None or self.sent >= self.limit:
            return None
        return self.due_cycle(self.sent) if self.mode == "paced" else self.due

    def step(self, cycle):
        """Drives the beat for cycle + 1."""
        if self.current is not None or not self.enabled:
            return
        due = self.next_due()
        if due is None or cycle + 1 < due:
            self.valid.set(0)
            return
        if self.mode == "paced" and cycle + 1 > due + 1:
            self.late += 1
        x_front, x_rear = self.samples(self.sent)
        self.current = (int(x_front), int(x_rear))
        self.data.set((self.current[0] & 0xFFFF) | ((self.current[1] & 0xFFFF) << 16))
        self.valid.set(1)


class ReadyDriver:
    """TREADY of an output stream from a throttle, with forced stalls over cycle windows."""

    def __init__(self, handle, rng):
        self.ready = Port(handle)
        self.throttle = Throttle(rng)
        self.enabled = False
        self.stalls = []  # (first cycle, last cycle) with TREADY low

    def set(self, stall, max_run=8):
        self.throttle.set(stall, max_run)

    def step(self, cycle):
        blocked = any(first <= cycle + 1 <= last for first, last in self.stalls)
        self.ready.set(1 if self.enabled and not blocked and self.throttle.go() else 0)


# LINK RX SOURCE
class RxSource:
    """Sends packets given as word lists, each from its release cycle on, in release order, with TLAST on the last
    word and optional idle cycles between words."""

    def __init__(self, ports, rng):
        self.data = Port(ports.s_axis_link_rx_tdata)
        self.valid = Port(ports.s_axis_link_rx_tvalid)
        self.last = Port(ports.s_axis_link_rx_tlast)
        self.rng = rng
        self.heap = []
        self.order = 0
        self.current = None  # [words, index, first cycle, tag]
        self.word_gap = 0.0
        self.enabled = False
        self.delivered = []  # (tag, words, first cycle, last cycle)

    def restart(self):
        self.heap = []
        self.current = None
        self.valid.set(0)
        self.last.set(0)

    def send(self, words, release=0, tag=None):
        self.order += 1
        heapq.heappush(self.heap, (release, self.order, list(words), tag))

    def pending(self):
        return len(self.heap) + (self.current is not None)

    def next_release(self):
        if not self.enabled or self.current is not None or not self.heap:
            return None
        return self.heap[0][0]

    def beat(self):
        """The (data, last) driven in this cycle, or None."""
        if self.current is None or not self.valid.value:
            return None
        words, index = self.current[0], self.current[1]
        return words[index], index == len(words) - 1

    def taken(self, cycle):
        """The driven word was taken at this edge; returns (words, first cycle, last cycle) at the last word."""
        current = self.current
        if current[1] == 0:
            current[2] = cycle
        current[1] += 1
        if current[1] < len(current[0]):
            return None
        self.current = None
        done = (current[3], current[0], current[2], cycle)
        self.delivered.append(done)
        return done

    def step(self, cycle):
        if not self.enabled:
            self.valid.set(0)
            return
        if self.current is None and self.heap and self.heap[0][0] <= cycle + 1:
            _release, _order, words, tag = heapq.heappop(self.heap)
            self.current = [words, 0, None, tag]
        if self.current is None or (self.word_gap and self.rng.random() < self.word_gap):
            self.valid.set(0)
            return
        words, index = self.current[0], self.current[1]
        self.data.set(words[index] & 0xFFFFFFFF)
        self.last.set(1 if index == len(words) - 1 else 0)
        self.valid.set(1)


class Ports:
    """The ports of one instance, named with an optional prefix (left_, right_)."""

    NAMES = (
        "rst_ni",
        "s_axis_mic_tdata", "s_axis_mic_tvalid", "s_axis_mic_tready",
        "m_axis_out_tdata", "m_axis_out_tvalid", "m_axis_out_tready",
        "m_axis_link_tx_tdata", "m_axis_link_tx_tvalid", "m_axis_link_tx_tready", "m_axis_link_tx_tlast",
        "s_axis_link_rx_tdata", "s_axis_link_rx_tvalid", "s_axis_link_rx_tready", "s_axis_link_rx_tlast",
        "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_prdata",
        "s_apb_pready", "s_apb_pslverr", "irq_o",
    )  # fmt: skip

    def __init__(self, dut, prefix):
        for name in self.NAMES:
            setattr(self, name, getattr(dut, prefix + name))


# ONE INSTANCE
class BfSide:
    """Drivers, port monitor and scoreboard of one lntl_bf instance, stepped once per clock edge."""

    def __init__(self, env, prefix="", name="bf"):
        dut = env.dut
        self.env = env
        self.name = name
        self.prefix = prefix
        self.ports = ports = Ports(dut, prefix)
        self.log = logging.getLogger(f"cocotb.{dut._name}.{name}")
        self.rng = env.rng
        self.clock_reset = ClockReset(dut, reset=prefix + "rst_ni", own_clock=True)
        self.apb = ApbDriver(dut, self.clock_reset, prefix=prefix + "s_apb", timeout=APB_TIMEOUT)
        self.apb_idle = (0, 0)
        self.board = BfScoreboard(self.log, name)
        self.mic = MicDriver(ports, self.rng)
        self.out_ready = ReadyDriver(ports.m_axis_out_tready, self.rng)
        self.tx_ready = ReadyDriver(ports.m_axis_link_tx_tready, self.rng)
        self.rx = RxSource(ports, self.rng)
        self.on_tx_packet = []  # callbacks (words, first cycle, offer cycle)
        self.active = False
        self.last_edge = -1
        self.walk_cycles = []
        self.walk_end = None
        self.reset_stats()

    def reset_stats(self):
        self.ticks = 0
        self.mic_cycles = []
        self.outs = []
        self.out_first_valid = []
        self.out_accept = []
        self.out_held = None  # (data) offered and not taken
        self.tx_words = []
        self.tx_held = None
        self.tx_packet = []
        self.tx_packets = []  # (words, first cycle, offer cycle)
        self.tx_offer = None
        self.tx_valid_before = 0
        self.apb_start = None
        self.apb_log = []  # (cycle, write, addr, data, pslverr, wait cycles)
        self.rx_packets = []
        self.rx_blocked = []  # cycles with an RX word offered and TREADY low

    # PORT MONITOR
    def edge(self, cycle):
        # reset() samples the walk's last edge itself, which the monitor loop may reach again
        if not self.active or cycle <= self.last_edge:
            return
        self.last_edge = cycle
        ports = self.ports
        board = self.board
        in_reset = not level(ports.rst_ni)

        # microphone
        tick = None
        if self.mic.current is not None and level(ports.s_axis_mic_tready):
            tick = self.mic.current
            self.mic.accepted(cycle)
            if self.ticks - len(self.outs) >= OUT_DEPTH:
                board.error(f"cycle {cycle}: microphone transfer taken with {OUT_DEPTH} outputs waiting")

        # output stream
        if level(ports.m_axis_out_tvalid):
            value = signed16(word(ports.m_axis_out_tdata))
            index = len(self.outs)
            if len(self.out_first_valid) == index:
                self.out_first_valid.append(cycle)
                board.out_offered = len(self.out_first_valid)
            if self.out_held is not None and self.out_held != value:
                board.error(f"cycle {cycle}: m_axis_out_tdata changed from {self.out_held} to {value} "
                            "before its transfer")
            if self.out_ready.ready.value:
                self.outs.append(value)
                self.out_accept.append(cycle)
                self.out_held = None
                board.on_out(index, value, cycle)
            else:
                self.out_held = value
        elif self.out_held is not None:
            board.error(f"cycle {cycle}: m_axis_out_tvalid fell before its transfer")
            self.out_held = None

        # link tx
        tx = None
        offer = None
        if level(ports.m_axis_link_tx_tvalid):
            data = word(ports.m_axis_link_tx_tdata)
            last = level(ports.m_axis_link_tx_tlast)
            if self.tx_offer is None:
                self.tx_offer = offer = cycle
            if self.tx_held is not None and self.tx_held != (data, last):
                board.error(f"cycle {cycle}: link TX word changed before its transfer")
            if self.tx_ready.ready.value:
                tx = (data, last)
                self.tx_held = None
            else:
                self.tx_held = (data, last)
        elif self.tx_held is not None:
            board.error(f"cycle {cycle}: m_axis_link_tx_tvalid fell before its transfer")
            self.tx_held = None

        # link rx
        rx = None
        beat = self.rx.beat()
        rx_ready = level(ports.s_axis_link_rx_tready) if beat is not None else 0
        if beat is not None and not rx_ready:
            self.rx_blocked.append(cycle)
        if beat is not None and rx_ready:
            rx = beat
            done = self.rx.taken(cycle)
            if done is not None:
                self.rx_packets.append(done)

        # apb
        apb = None
        if level(ports.s_apb_psel) and level(ports.s_apb_penable):
            if self.apb_start is None:
                self.apb_start = cycle
            if level(ports.s_apb_pready):
                write = level(ports.s_apb_pwrite)
                addr = word(ports.s_apb_paddr)
                data = word(ports.s_apb_pwdata) if write else word(ports.s_apb_prdata)
                apb = (write, addr, data, level(ports.s_apb_pslverr))
                self.apb_log.append((cycle, *apb, cycle - self.apb_start))
                self.apb_start = None
        else:
            self.apb_start = None

        if in_reset and (tick or tx or rx or apb):
            board.error(f"cycle {cycle}: a transfer during reset")
        board.on_cycle(cycle, tick, rx, tx, apb, offer)

        if tick is not None:
            self.mic_cycles.append(cycle)
            self.ticks += 1
            self.env.progress()
        if tx is not None:
            self.tx_packet.append(tx[0])
            if len(self.tx_packet) == 1:
                first = cycle
                self.tx_first = first
            if tx[1]:
                packet = (self.tx_packet, self.tx_first, self.tx_offer)
                self.tx_packets.append(packet)
                self.tx_packet = []
                self.tx_offer = None
                for callback in self.on_tx_packet:
                    callback(*packet)

    def busy_now(self):
        """True while a beat is offered on any port or an APB transfer runs, so every edge must be sampled."""
        ports = self.ports
        return (
            self.mic.current is not None
            or self.rx.current is not None
            or self.apb.lock.locked()
            or level(ports.s_apb_psel)
            or level(ports.m_axis_out_tvalid)
            or level(ports.m_axis_link_tx_tvalid)
        )

    def next_event(self):
        if not self.active:
            return None
        events = [self.mic.next_due(), self.rx.next_release()]
        events = [event for event in events if event is not None]
        return min(events) if events else None

    def wake_triggers(self):
        ports = self.ports
        return [ports.m_axis_out_tvalid.value_change, ports.m_axis_link_tx_tvalid.value_change,
                ports.s_apb_psel.value_change, ports.rst_ni.value_change]

    def drive(self, cycle):
        if not self.active:
            return
        self.mic.step(cycle)
        self.out_ready.step(cycle)
        self.tx_ready.step(cycle)
        self.rx.step(cycle)

    # RESET
    def check_quiet(self, when):
        for name in QUIET_PORTS:
            if level(getattr(self.ports, name)):
                self.board.error(f"{self.prefix}{name} high in {when}")

    async def reset(self, cycles=None, during=None, early=None, coef_first=False):
        """Reset of random length and the clear walk, measured, with the ports checked quiet; a fresh model
        starts at the walk's end. `during()` may start an access that meets the walk, `early` = (samples, count)
        offers back-to-back microphone pairs from the release of reset on, and `coef_first` allows the
        microphone TREADY to follow the RX one while a COEF_DATA access waiting over the walk goes first."""
        ports = self.ports
        clk = self.env.clk
        cycles = self.clock_reset.reset_length() if cycles is None else cycles
        self.active = False
        self.mic.enabled = False
        self.mic.restart()
        self.rx.restart()
        self.rx.enabled = False
        self.out_ready.enabled = self.tx_ready.enabled = False
        self.out_ready.step(0)
        self.tx_ready.step(0)
        await RisingEdge(clk)
        ports.rst_ni.value = 0
        for index in range(cycles):
            await RisingEdge(clk)
            if index > 0:
                self.check_quiet(f"reset cycle {index}")
        ports.rst_ni.value = 1
        if during is not None:
            during()
        if early is not None:
            self.mic.mode = "back_to_back"
            self.mic.enabled = True
            self.mic.load(*early)
            self.mic.step(self.env.cycle_now())
        walk = 0
        while True:
            await RisingEdge(clk)
            if level(ports.s_axis_mic_tready) or level(ports.s_axis_link_rx_tready):
                break
            self.check_quiet(f"clear walk cycle {walk}")
            walk += 1
            if walk >= 4 * CLEAR_WALK:
                self.board.error(f"no TREADY {walk} cycles after reset")
                break
        self.walk_cycles.append(walk)
        self.walk_end = self.env.cycle_now()
        self.log.info("%s clear walk: TREADY first seen %d cycles after the release of reset", self.name, walk)
        if walk != CLEAR_WALK:
            self.board.error(f"clear walk of {walk} cycles, expected {CLEAR_WALK}")
        if not level(ports.s_axis_link_rx_tready) or not (coef_first or level(ports.s_axis_mic_tready)):
            self.board.error("s_axis_mic_tready and s_axis_link_rx_tready did not rise together after the walk")
        self.board.start_model(self.walk_end)
        self.reset_stats()
        self.mic.enabled = True
        self.rx.enabled = True
        self.out_ready.enabled = self.tx_ready.enabled = True
        self.active = True
        self.edge(self.walk_end)
        self.drive(self.walk_end)

    # REGISTERS
    async def _idle(self):
        low, high = self.apb_idle
        if high:
            await ClockCycles(self.env.clk, self.rng.randint(low, high))

    async def transfer(self, addr, write, data=0, strb=0xF, aligned=False):
        """One APB transfer that returns once the monitor has handed its completion to the model, so a test may
        read the model's state right after it."""
        count = len(self.apb_log)
        result = await self.apb.transfer(addr, write, data & 0xFFFFFFFF, strb, aligned=aligned)
        for _ in range(4):
            if not self.active or len(self.apb_log) > count:
                break
            await Timer(1, unit="ps")
        return result

    async def read(self, addr):
        await self._idle()
        data, _err = await self.transfer(addr, False)
        return data

    async def read_err(self, addr):
        await self._idle()
        return await self.transfer(addr, False)

    async def write(self, addr, data):
        """Returns PSLVERR."""
        await self._idle()
        _data, err = await self.transfer(addr, True, data)
        return err

    async def apply(self, settings):
        for addr, value in settings:
            err = await self.write(addr, value)
            assert not err, f"{self.name}: PSLVERR on the setting {addr:#05x} = {value:#x}"

    # STIMULUS
    def send(self, samples, count):
        self.mic.load(samples, count)
        self.env.kick()

    def pace(self, period, delay=4):
        self.mic.pace(period, self.env.cycle_now() + delay)
        self.env.kick()

    def set_streams(self, mic=None, out_stall=None, tx_stall=None, max_run=8, word_gap=None):
        if mic is not None:
            self.mic.mode = mic
        if out_stall is not None:
            self.out_ready.set(out_stall, max_run)
        if tx_stall is not None:
            self.tx_ready.set(tx_stall, max_run)
        if word_gap is not None:
            self.rx.word_gap = word_gap
        self.env.kick()

    def outstanding(self):
        return self.ticks - len(self.outs)

    # FIGURES
    def pass_latencies(self):
        """Cycles from each transfer to the first TVALID of its output beat, where no older beat was waiting
        and TREADY did not hold the stream between them."""
        out = []
        for index, first in enumerate(self.out_first_valid):
            if index >= len(self.mic_cycles):
                break
            tick = self.mic_cycles[index]
            if index == 0 or self.out_accept[index - 1] <= tick:
                out.append(first - tick)
        return out

    def check_pass(self):
        values = self.pass_latencies()
        if not values:
            self.board.error("no output beat to measure the pass bound on")
            return None
        worst = max(values)
        late = sum(value > PASS_BOUND for value in values)
        if late:
            self.board.error(f"{late} output beats later than {PASS_BOUND} cycles after their transfer, worst {worst}")
        return worst

    def check_order(self):
        if len(self.outs) != self.ticks:
            self.board.error(f"{len(self.outs)} output beats for {self.ticks} microphone transfers")


def checker_errors():
    """Assertion messages of the bound checkers in the simulator output so far, or None without the log."""
    if not SIM_LOG.exists():
        return None
    with SIM_LOG.open(errors="replace") as log:
        return [line.rstrip() for line in log if CHECKER_ERROR.match(line)]


def park(dut, prefix):
    """Holds an instance that a test does not use in reset with its inputs low."""
    getattr(dut, prefix + "rst_ni").value = 0
    for name in ("s_axis_mic_tdata", "s_axis_mic_tvalid", "m_axis_out_tready", "m_axis_link_tx_tready",
                 "s_axis_link_rx_tdata", "s_axis_link_rx_tvalid", "s_axis_link_rx_tlast", "s_apb_psel",
                 "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot"):
        getattr(dut, prefix + name).value = 0


# ENVIRONMENT
class BfEnv:
    """The clock, the cycle watchdog and one or two instances; one coroutine samples every port at each edge, then
    the scripted peer or the link model moves packets, then the drivers set up the next cycle."""

    def __init__(self, dut, prefixes=("",), names=("bf",), parked=()):
        self.dut = dut
        for prefix in parked:
            park(dut, prefix)
        self.clk = dut.clk_i
        self.log = logging.getLogger(f"cocotb.{dut._name}.bf")
        self.clock = Clock(self.clk, PERIOD_PS, unit="ps", impl="gpi")
        self.clock_reset = ClockReset(dut, reset=prefixes[0] + "rst_ni", own_clock=True)
        self.rng = self.clock_reset.rng
        self.sides = [BfSide(self, prefix, name) for prefix, name in zip(prefixes, names)]
        self.watchdog = None
        self.routes = []  # callables(cycle) that move packets between sides and peers
        self.wakes = []  # callables giving the next cycle a route needs, or None
        self.kicked = Event()
        self.task = None
        self.cycle = -1

    @property
    def side(self):
        return self.sides[0]

    def cycle_now(self):
        return self.clock_reset.cycle()

    def start(self, bound_cycles, stall_cycles=30_000):
        # the simulator reports a failed assertion in its log and carries on, so the test reads the log
        self.checker_base = checker_errors()
        self.clock.start(start_high=False)
        for side in self.sides:
            side.ports.rst_ni.value = 0
        self.task = cocotb.start_soon(self._run())
        self.watchdog = Watchdog(self.clock_reset, bound_cycles, stall=stall_cycles, busy=self.busy,
                                 name="BF cycle watchdog").start()

    def busy(self):
        return any(not side.mic.finished() and side.active for side in self.sides)

    def kick(self):
        """Wakes the monitor after a test changed a driver's schedule."""
        self.kicked.set()

    def progress(self):
        if self.watchdog is not None:
            self.watchdog.progress()

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            cycle = self.cycle_now()
            if cycle == self.cycle:
                continue
            self.cycle = cycle
            self._step(cycle)
            await self._sleep(cycle)

    def _step(self, cycle):
        for side in self.sides:
            side.edge(cycle)
        for route in self.routes:
            route(cycle)
        for side in self.sides:
            side.drive(cycle)

    async def _sleep(self, cycle):
        """Skips edges at which nothing can happen: no beat offered either way, no APB transfer, and no scheduled
        event. A DUT TVALID, a PSEL or a reset wakes the loop, which then drives the next cycle as the edge would
        have; the clock runs in the simulator meanwhile."""
        if any(side.busy_now() or not side.active for side in self.sides):
            return
        events = [side.next_event() for side in self.sides] + [wake() for wake in self.wakes]
        events = [event for event in events if event is not None]
        wake = min(events) if events else cycle + SLEEP_MAX
        wake = min(wake, cycle + SLEEP_MAX)
        if wake - cycle <= 2:
            return
        triggers = [trigger for side in self.sides for trigger in side.wake_triggers()]
        triggers.append(self.kicked.wait())
        # land half a cycle before the edge ahead of the event, away from any rising edge
        timer = Timer(((wake - 1 - cycle) * PERIOD_PS) - PERIOD_PS // 2, unit="ps")
        fired = await First(timer, *triggers)
        self.kicked.clear()
        if fired is not timer:
            now = self.cycle_now()
            self.cycle = now
            for side in self.sides:
                side.drive(now)

    async def wait(self, cycles):
        await Timer(cycles * PERIOD_PS, unit="ps")

    async def wait_ticks(self, count, side=None):
        side = side or self.side
        while side.ticks < count or side.outstanding() > 0:
            await self.wait(64)

    async def wait_until(self, predicate, step=64):
        while not predicate():
            await self.wait(step)

    async def settle(self):
        for side in self.sides:
            while not side.mic.finished() or side.outstanding():
                await self.wait(64)
        await self.wait(PASS_BOUND + 16)

    # PEER AND LINK
    def connect_peer(self, peer, link, side=None):
        """A scripted peer on one instance: its packets go through `link` (cycles) to the RX source, and the
        instance's packets are heard by the peer."""
        side = side or self.side
        side.on_tx_packet.append(lambda words, first, offer: peer.hear(words, first))

        peer.latency = int(link.latency)
        self.wakes.append(lambda: peer.leave_cycle(peer.next_frame))
        self.wakes.append(link.next_due)

        def route_peer(cycle):
            for frame, leave, words in peer.build_due(cycle):
                link.send(words, leave, frame)
            for delivery in link.due(cycle):
                side.rx.send(delivery.words, delivery.due, tag=delivery.frame)

        self.routes.append(route_peer)

    def connect_pair(self, left_to_right, right_to_left):
        """The link model between the two instances, in cycles: a packet is sent at its first word's cycle and
        put on the other RX port when due."""
        left, right = self.sides

        def hook(source, link):
            def on_packet(words, first, _offer):
                link.send(words, first, words[0] >> 16)

            source.on_tx_packet.append(on_packet)

        hook(left, left_to_right)
        hook(right, right_to_left)

        def route(cycle):
            for delivery in left_to_right.due(cycle):
                right.rx.send(delivery.words, delivery.due, tag=delivery.frame)
            for delivery in right_to_left.due(cycle):
                left.rx.send(delivery.words, delivery.due, tag=delivery.frame)

        self.routes.append(route)
        self.wakes.append(left_to_right.next_due)
        self.wakes.append(right_to_left.next_due)

    def finish(self):
        if self.watchdog is not None:
            self.watchdog.stop()
        errors = []
        messages = checker_errors()
        if messages is None or self.checker_base is None:
            errors.append(f"{SIM_LOG} not found, so the bound checkers' messages could not be read")
        elif len(messages) > len(self.checker_base):
            new = messages[len(self.checker_base):]
            errors.append(f"{len(new)} assertion messages of the bound checkers, first: {new[0]}")
        for side in self.sides:
            try:
                side.board.check_done()
            except AssertionError as error:
                errors.append(str(error))
        if errors:
            raise AssertionError("; ".join(errors))


# STIMULUS
def noise_pairs(rng, count, scale=6000):
    return [(rng.randint(-scale, scale), rng.randint(-scale, scale)) for _ in range(count)]


def from_list(pairs):
    return lambda n: pairs[n] if n < len(pairs) else (0, 0)


def seeded_pairs(seed, scale=6000):
    """Microphone pairs drawn per tick from a seed, so that two runs see the same samples."""

    def samples(n):
        draw = random.Random(seed * 1_000_003 + n)
        return draw.randint(-scale, scale), draw.randint(-scale, scale)

    return samples


CARDIOID_FRONT = [0x4000] + [0] * 15  # h_f[0] = 1.0
CARDIOID_REAR = [0, -0x3000] + [0] * 14  # h_r[1] = -0.75


async def load_beam(side, front=CARDIOID_FRONT, rear=CARDIOID_REAR):
    await side.write(regs.COEF_ADDR, regs.COEF_FRONT)
    for value in list(front) + list(rear):
        await side.write(regs.COEF_DATA, value & 0xFFFF)


async def link_settings(side, period, acq_count=4, timeout=None, delay=None, redundant=False, left=False,
                        tick_count=None, lead=3):
    """Settings of a link test, then LINK_EN. LEAD 3 keeps runs short and still covers a crossing at the
    latencies used (3 frames and D against two trips). LEAD or ACQ_COUNT given as None keeps its reset value."""
    await side.write(regs.TICK_RECIP, tick_recip(period))
    if lead is not None:
        await side.write(regs.LEAD, lead)
    if acq_count is not None:
        await side.write(regs.ACQ_COUNT, acq_count)
    if timeout is not None:
        await side.write(regs.LINK_TIMEOUT, timeout)
    if delay is not None:
        assert not await side.write(regs.DELAY, delay)
    if tick_count is not None:
        assert not await side.write(regs.TICK_COUNT, tick_count)
    await side.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    ctrl = regs.CTRL_LINK_EN | (regs.CTRL_SIDE if left else 0) | (regs.CTRL_REDUNDANT if redundant else 0)
    await side.write(regs.CTRL, ctrl)


async def read_state(side):
    """The readback the targets name: STATUS, theta, epsilon, latency and every counter, compared by the
    scoreboard; returns STATUS."""
    status = await side.read(regs.STATUS)
    await side.read(regs.THETA_INT)
    await side.read(regs.THETA_FRAC)
    await side.read(regs.EPSILON)
    await side.read(regs.LATENCY)
    for addr in (regs.ACTIVE, regs.EPOCHS, regs.PENDING, regs.PENDING_FRAME, regs.PEER, regs.IRQ_STATUS):
        await side.read(addr)
    for addr in sorted(regs.COUNTERS):
        await side.read(addr)
    return status


async def quiet_read_state(env, side):
    """read_state once the instance is between passes, so that every read is compared exactly."""
    await env.wait_until(lambda: not side.board.pass_may_run(env.cycle_now()) and
                         side.mic.current is None, step=8)
    expected = int(side.board.model.irq_line())
    if level(side.ports.irq_o) != expected:
        side.board.error(f"cycle {env.cycle_now()}: irq_o {level(side.ports.irq_o)}, model {expected}")
    return await read_state(side)


def alignment_errors(records, tick_cycles, remote_index):
    """theta minus the true offset of the two tick counters at each local transfer, in ticks, for the ticks
    in LOCKED. remote_index(cycle) is the other side's continuous tick index."""
    errors = []
    for record, cycle in zip(records, tick_cycles):
        if record.link_state != 2:
            continue
        theta = record.theta
        if theta >= 1 << 47:
            theta -= 1 << 48
        true = record.n - remote_index(cycle)
        error = theta / (1 << 24) - true
        errors.append(((error + (1 << 23)) % (1 << 24)) - (1 << 23))
    return errors


def local_time(tick_cycles, cycle, recip, first_tick=0):
    """The block's 32-bit local time in a cycle, from its transfer cycles: the last tick taken (a transfer in
    that cycle included) and the fraction min(255, (c TICK_RECIP) >> 16)."""
    position = bisect.bisect_right(tick_cycles, cycle) - 1
    if position < 0:
        return (((first_tick - 1) & 0xFFFFFF) << 8) | 0xFF
    count = min(cycle - tick_cycles[position], 0xFFFF)
    return (((first_tick + position) & 0xFFFFFF) << 8) | min(255, (count * recip) >> 16)


def interpolated_index(tick_cycles, first_tick=0):
    """Continuous tick index at a cycle from the transfer cycles of a paced side."""

    def index(cycle):
        position = bisect.bisect_right(tick_cycles, cycle) - 1
        position = max(0, min(position, len(tick_cycles) - 2))
        start, end = tick_cycles[position], tick_cycles[position + 1]
        return first_tick + position + (cycle - start) / (end - start)

    return index


# HARNESS OF THE TWO-INSTANCE BENCH
def single_env(dut):
    """One instance (the left one of the pair top) against the scripted peer, the other held in reset."""
    return BfEnv(dut, ("left_",), ("left",), parked=("right_",))


async def single_start(dut, bound_cycles):
    env = single_env(dut)
    env.start(bound_cycles)
    await env.side.reset()
    return env


async def pair_start(dut, bound_cycles):
    env = BfEnv(dut, ("left_", "right_"), ("left", "right"))
    env.start(bound_cycles)
    resets = [cocotb.start_soon(side.reset()) for side in env.sides]
    for task in resets:
        await task
    for side in env.sides:
        side.apb_idle = (0, 4)
    return env


async def pair_up(env, seed, ticks, period, latency_ticks, ppm=250.0, jitter=True, acq_count=4, timeout=None,
                  redundant=False, lead=3, right_delay=None, **faults):
    """Both ears with a fixed beam and the link on; the right ear's ticks are ppm slower than the left's. The right
    ear's first tick comes right_delay cycles after the left's, or 0 to a tick less 4 cycles drawn from the test's
    seed when it is None."""
    left, right = env.sides
    for side, is_left in ((left, True), (right, False)):
        await load_beam(side)
        await link_settings(side, period, acq_count=acq_count, timeout=timeout, left=is_left, redundant=redundant,
                            lead=lead)
    l2r, r2l = link_pair(seed, latency_ticks * period, period if jitter else 0, **faults)
    env.connect_pair(l2r, r2l)
    left.send(seeded_pairs(seed), ticks)
    right.send(seeded_pairs(seed + 1), ticks)
    left.pace(period)
    delay = env.rng.randint(4, period) if right_delay is None else right_delay + 4
    right.pace(period * (1 + ppm * 1e-6), delay=delay)
    return l2r, r2l
