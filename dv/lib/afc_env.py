import logging

import afc_regs as regs
import cocotb
from afc_model import AfcModel
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from afc_scoreboard import AfcScoreboard
from apb import ApbDriver
from clock_reset import PERIOD_PS, ClockReset
from valid_ready import Throttle
from watchdog import Watchdog

CLEAR_WALK = 128
PASS_BOUND = 256
LATENCY_BOUND = 4
OUT_DEPTH = 4
FWD_DEPTH = 64
FWD_BLOCK = 32
APB_TIMEOUT = 320  # a COEF_DATA access waits up to a whole pass
PROBE_SETTINGS = (regs.PROBE_SEED, regs.PROBE_RATIO, regs.PROBE_MIN, regs.PROBE_MAX)
PROBE_HOLD = 8
ENABLED = regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT
QUIET_PORTS = (
    "s_axis_mic_tready",
    "s_axis_fwd_tready",
    "m_axis_err_tvalid",
    "m_axis_rcv_tvalid",
    "s_apb_pready",
    "irq_o",
)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def level(handle):
    return int(handle.value)


def word(handle):
    return handle.value.to_unsigned()


def figure(log, text, *args):
    log.info("AFC figure: " + text, *args)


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


# STREAM DRIVERS
class MicDriver:
    """Microphone source. samples(n) gives (y0, y1) for tick n, or None while it is not yet known."""

    MODES = ("back_to_back", "random", "sparse", "bursts")

    def __init__(self, dut, rng):
        self.data = Port(dut.s_axis_mic_tdata)
        self.valid = Port(dut.s_axis_mic_tvalid)
        self.rng = rng
        self.samples = None
        self.limit = 0
        self.sent = 0
        self.mode = "back_to_back"
        self.gap = 0
        self.run_left = 0
        self.current = None
        self.enabled = False

    def load(self, samples, count):
        self.samples = samples
        self.limit = self.sent + count

    def restart(self):
        self.current = None
        self.valid.set(0)
        self.sent = 0
        self.limit = 0
        self.gap = 0

    def finished(self):
        return self.sent >= self.limit and self.current is None

    def _next_gap(self):
        if self.mode == "back_to_back":
            return 0
        if self.mode == "random":
            return self.rng.randint(0, 300)
        if self.mode == "sparse":
            return self.rng.randint(PASS_BOUND, 700)
        if self.run_left > 0:
            self.run_left -= 1
            return 0
        self.run_left = self.rng.randint(0, 15)
        return self.rng.randint(300, 1500)

    def accepted(self):
        """Called when the current sample was taken at this edge."""
        self.sent += 1
        self.current = None
        self.gap = self._next_gap()

    def step(self):
        if self.current is not None or not self.enabled:
            return
        if self.gap > 0:
            self.gap -= 1
        elif self.sent < self.limit:
            sample = self.samples(self.sent)
            if sample is not None:
                self.current = (int(sample[0]), int(sample[1]))
                self.data.set((self.current[0] & 0xFFFF) | ((self.current[1] & 0xFFFF) << 16))
                self.valid.set(1)
                return
        self.valid.set(0)


class ForwardDriver:
    """Forward source in blocks of 1 to 32 samples with gaps, started while the FIFO holds fewer than
    `fill` samples by the count of samples that ticks took."""

    MODES = {"ahead": (FWD_DEPTH + 8, 0, 40), "steady": (40, 0, 120), "starved": (4, 1000, 4000)}

    def __init__(self, dut, rng, taken):
        self.data = Port(dut.s_axis_fwd_tdata)
        self.valid = Port(dut.s_axis_fwd_tvalid)
        self.rng = rng
        self.taken = taken
        self.samples = []
        self.sent = 0
        self.block = 0
        self.gap = 0
        self.current = None
        self.enabled = False
        self.set_mode("steady")

    def set_mode(self, mode):
        self.mode = mode
        self.fill, self.gap_low, self.gap_high = self.MODES[mode]

    def load(self, samples):
        self.samples = [int(sample) for sample in samples]
        self.sent = 0

    def restart(self):
        self.current = None
        self.block = 0
        self.gap = 0
        self.valid.set(0)
        self.load([])

    def accepted(self):
        self.sent += 1
        self.current = None
        self.block -= 1
        if self.block == 0:
            self.gap = self.rng.randint(self.gap_low, self.gap_high)

    def step(self):
        if self.current is not None or not self.enabled:
            return
        if self.block == 0:
            if self.gap > 0:
                self.gap -= 1
            elif self.sent < len(self.samples) and self.sent - self.taken() < self.fill:
                self.block = min(self.rng.randint(1, FWD_BLOCK), len(self.samples) - self.sent)
        if self.block > 0:
            self.current = self.samples[self.sent]
            self.data.set(self.current & 0xFFFF)
            self.valid.set(1)
        else:
            self.valid.set(0)


class ReadyDriver:
    """TREADY of an output stream from a throttle."""

    def __init__(self, handle, rng):
        self.ready = Port(handle)
        self.throttle = Throttle(rng)
        self.enabled = False

    def set(self, stall, max_run=8):
        self.throttle.set(stall, max_run)

    def step(self):
        self.ready.set(1 if self.enabled and self.throttle.go() else 0)


# ENVIRONMENT
class AfcEnv:
    """Drivers, port monitor and scoreboard of lntl_afc, all stepped by one coroutine per clock edge.

    The cycle count runs from the first edge of the test."""

    def __init__(self, dut):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{dut._name}.afc")
        self.clock_reset = ClockReset(dut)
        # The clock toggled from Python takes most of the run time, so the simulator drives it.
        self.clock_reset.clock = Clock(dut.clk_i, PERIOD_PS, unit="ps", impl="gpi")
        self.rng = self.clock_reset.rng
        self.apb = ApbDriver(dut, self.clock_reset, timeout=APB_TIMEOUT)
        self.board = AfcScoreboard(self.log)
        self.mic = MicDriver(dut, self.rng)
        self.fwd = ForwardDriver(dut, self.rng, lambda: self.board.taken)
        self.err_ready = ReadyDriver(dut.m_axis_err_tready, self.rng)
        self.rcv_ready = ReadyDriver(dut.m_axis_rcv_tready, self.rng)
        self.watchdog = None
        self.walk_cycles = []
        self.model = None
        self.cycle = -1  # last edge sampled
        self.walk_end = None
        self.active = False
        self.outputs = (
            ("err", dut.m_axis_err_tvalid, dut.m_axis_err_tdata, self.err_ready),
            ("rcv", dut.m_axis_rcv_tvalid, dut.m_axis_rcv_tdata, self.rcv_ready),
        )
        self.task = None
        self.reset_stats()

    def reset_stats(self):
        self.ticks = 0
        self.mic_cycles = []
        self.beats = {"err": [], "rcv": []}
        self.first_valid = {"err": [], "rcv": []}
        self.accept_cycles = {"err": [], "rcv": []}
        self.gap_start = None
        self.gap_clean = True
        self.gaps = []  # (tick cycle, cycles to the next TREADY, clean)
        self.apb_start = None
        self.apb_waits = []  # (cycle, address, write, cycles in the access phase before PREADY)
        self.last_probe_write = -PROBE_HOLD - 2
        self.fwd_cycles = []
        self.most_waiting = {"err": 0, "rcv": 0}

    def start(self, bound_cycles, stall_cycles=20_000):
        self.clock_reset.start()
        self.task = cocotb.start_soon(self._run())
        self.watchdog = Watchdog(
            self.clock_reset, bound_cycles, stall=stall_cycles, busy=self.busy, name="AFC cycle watchdog"
        ).start()

    def busy(self):
        return not self.mic.finished() or self.board.outstanding() > 0

    # PORT MONITOR
    async def _run(self):
        clk = self.dut.clk_i
        while True:
            await RisingEdge(clk)
            self._edge()

    def _edge(self):
        """Samples every port at this edge, hands the cycle's events to the scoreboard and drives the next cycle.

        Runs once per edge, from the loop or from reset() at the last edge of the clear walk."""
        cycle = self.clock_reset.cycle()
        if not self.active or cycle == self.cycle:
            return
        self.cycle = cycle
        dut = self.dut
        board = self.board

        # microphone
        ready = level(dut.s_axis_mic_tready)
        tick = None
        if ready and self.mic.current is not None:
            tick = self.mic.current
            self.mic.accepted()
            if self._outputs_full():
                board.error(f"cycle {cycle}: microphone transfer taken with {OUT_DEPTH} beats waiting on an output")
        if self.gap_start is not None:
            if self._outputs_full() or (level(dut.s_apb_psel) and word(dut.s_apb_paddr) & regs.ADDR_MASK == regs.COEF_DATA):
                self.gap_clean = False
            if ready:
                clean = self.gap_clean and cycle - self.last_probe_write > PROBE_HOLD + 1
                self.gaps.append((self.gap_start, cycle - self.gap_start, clean))
                self.gap_start = None

        # forward
        push = None
        if self.fwd.current is not None:
            taken = level(dut.s_axis_fwd_tready)
            board.check_fwd_ready(cycle, taken)
            if taken:
                push = self.fwd.current
                self.fwd.accepted()
                self.fwd_cycles.append(cycle)

        # apb
        apb = None
        if level(dut.s_apb_psel) and level(dut.s_apb_penable):
            if self.apb_start is None:
                self.apb_start = cycle
            if level(dut.s_apb_pready):
                write = level(dut.s_apb_pwrite)
                addr = word(dut.s_apb_paddr) & regs.ADDR_MASK
                apb = (
                    write,
                    addr,
                    word(dut.s_apb_pwdata) if write else None,
                    None if write else word(dut.s_apb_prdata),
                    level(dut.s_apb_pslverr),
                )
                self.apb_waits.append((cycle, addr, write, cycle - self.apb_start))
                self.apb_start = None
                if write and addr in PROBE_SETTINGS:
                    self.last_probe_write = cycle
        else:
            self.apb_start = None

        # outputs, matched against the ticks of earlier cycles
        for name, valid, data, sink in self.outputs:
            if not level(valid):
                continue
            index = len(self.beats[name])
            if len(self.first_valid[name]) == index:
                self.first_valid[name].append(cycle)
            if sink.ready.value:
                value = word(data)
                beat = (signed16(value), signed16(value >> 16)) if name == "err" else signed16(value)
                self.beats[name].append(beat)
                self.accept_cycles[name].append(cycle)
                board.on_beat(name, index, beat, cycle)

        board.on_cycle(cycle, tick, push, apb)
        if tick is not None:
            self.mic_cycles.append(cycle)
            self.ticks += 1
            for name in ("err", "rcv"):
                self.most_waiting[name] = max(self.most_waiting[name], self.ticks - len(self.beats[name]))
            self.gap_start = cycle
            self.gap_clean = True
            if self.watchdog is not None:
                self.watchdog.progress()

        # drive the next cycle
        self.mic.step()
        self.fwd.step()
        self.err_ready.step()
        self.rcv_ready.step()

    def _outputs_full(self):
        return any(self.ticks - len(self.beats[name]) >= OUT_DEPTH for name in ("err", "rcv"))

    # FIGURES
    def latencies(self, name):
        """Cycles from each tick to the first TVALID of its beat, where the stream held no older beat."""
        out = []
        accepts = self.accept_cycles[name]
        for index, first in enumerate(self.first_valid[name]):
            if index >= len(self.mic_cycles):
                break
            tick_cycle = self.mic_cycles[index]
            if index == 0 or accepts[index - 1] <= tick_cycle:
                out.append(first - tick_cycle)
        return out

    def check_latency(self):
        """Returns the largest e and u latencies and records a failure above the bound."""
        worst = {}
        for name in ("err", "rcv"):
            values = self.latencies(name)
            worst[name] = max(values) if values else None
            late = [index for index, value in enumerate(values) if value > LATENCY_BOUND]
            if late:
                self.board.error(f"{name}: {len(late)} beats later than {LATENCY_BOUND} cycles, worst {worst[name]}")
        return worst

    def check_pass(self):
        """Gaps from a tick to the next TREADY with both outputs free, no window access and no probe write:
        returns (shortest, longest, count) and records a failure above the bound."""
        clean = [gap for _start, gap, is_clean in self.gaps if is_clean]
        shortest = min(clean, default=None)
        longest = max(clean, default=None)
        if not clean:
            self.board.error("no gap from a tick to TREADY with the outputs free")
        elif longest > PASS_BOUND:
            late = sum(gap > PASS_BOUND for gap in clean)
            self.board.error(f"{late} gaps from a tick to TREADY above {PASS_BOUND} cycles, longest {longest}")
        return shortest, longest, len(clean)

    # RESET
    async def reset(self, cycles=None, early=None):
        """Reset of random length and the clear walk, measured; a fresh model starts at the walk's end.

        early = (samples, count, forward) offers the first microphone pair and forward sample from the
        release of reset on, so that they meet the first cycle after the walk."""
        dut = self.dut
        cycles = self.clock_reset.reset_length() if cycles is None else cycles
        self.active = False
        self.mic.enabled = self.fwd.enabled = False
        self.mic.restart()
        self.fwd.restart()
        self.err_ready.enabled = self.rcv_ready.enabled = False
        self.err_ready.step()
        self.rcv_ready.step()
        await RisingEdge(dut.clk_i)
        self.clock_reset.rst_n.value = 0
        for index in range(cycles):
            await RisingEdge(dut.clk_i)
            if index > 0:
                self._check_quiet(f"reset cycle {index}")
        self.clock_reset.rst_n.value = 1
        self.board.taken = 0
        if early is not None:
            samples, count, forward = early
            self.mic.enabled = self.fwd.enabled = True
            self.mic.load(samples, count)
            self.fwd.load(forward)
            self.mic.step()
            self.fwd.step()

        # the first edge with rst_ni high is walk cycle 0, and TREADY seen high ends the walk
        walk = 0
        while True:
            await RisingEdge(dut.clk_i)
            if level(dut.s_axis_fwd_tready) or level(dut.s_axis_mic_tready):
                break
            self._check_quiet(f"clear walk cycle {walk}")
            walk += 1
            assert walk < 4 * CLEAR_WALK, f"no TREADY {walk} cycles after reset"
        self.walk_cycles.append(walk)
        self.walk_end = self.clock_reset.cycle()
        self.log.info("clear walk: TREADY first seen %d cycles after the first edge out of reset", walk)
        if walk != CLEAR_WALK:
            self.board.error(f"clear walk of {walk} cycles, expected {CLEAR_WALK}")
        if not (level(dut.s_axis_fwd_tready) and level(dut.s_axis_mic_tready)):
            self.board.error("s_axis_fwd_tready and s_axis_mic_tready did not rise together after the walk")

        self.model = AfcModel()
        self.board.attach(self.model)
        self.reset_stats()
        self.mic.enabled = self.fwd.enabled = True
        self.err_ready.enabled = self.rcv_ready.enabled = True
        self.active = True
        self._edge()

    def _check_quiet(self, when):
        for name in QUIET_PORTS:
            if level(getattr(self.dut, name)):
                self.board.error(f"{name} high in {when}")

    # STIMULUS
    def set_streams(self, mic=None, fwd=None, err_stall=None, rcv_stall=None, max_run=8):
        if mic is not None:
            self.mic.mode = mic
        if fwd is not None:
            self.fwd.set_mode(fwd)
        if err_stall is not None:
            self.err_ready.set(err_stall, max_run)
        if rcv_stall is not None:
            self.rcv_ready.set(rcv_stall, max_run)

    def send(self, samples, count):
        """Queue `count` ticks; samples(n) gives the microphone pair of tick n."""
        self.mic.load(samples, count)

    def feed_forward(self, samples):
        self.fwd.load(samples)

    def u_history(self):
        return self.beats["rcv"]

    async def wait_ticks(self, count=None):
        """Wait until `count` ticks (all queued ones by default) are taken and their e and u have left."""
        while True:
            done = self.mic.finished() if count is None else self.ticks >= count
            if done and self.board.outstanding() == 0:
                return
            await self.clock_reset.wait(16)

    async def settle(self):
        """Wait for the queued ticks, then past the end of the last pass."""
        await self.wait_ticks()
        await self.clock_reset.wait(PASS_BOUND + 16)

    # REGISTERS
    async def read(self, addr):
        data, _err = await self.apb.transfer(addr, False)
        return data

    async def write(self, addr, data, strb=0xF):
        _data, err = await self.apb.transfer(addr, True, data & 0xFFFFFFFF, strb)
        return err

    async def apply(self, settings):
        for addr, value in settings.items():
            err = await self.write(addr, value)
            assert not err, f"PSLVERR on the setting {addr:#05x} = {value:#x}"

    @staticmethod
    def coef_addr(bank, channel, tap=0):
        return (regs.COEF_SNAPSHOT if bank else 0) | (regs.COEF_CHANNEL if channel else 0) | tap

    async def read_coefficients(self, bank, channel, first=0, count=64):
        await self.write(regs.COEF_ADDR, self.coef_addr(bank, channel, first))
        return [signed32(await self.read(regs.COEF_DATA)) for _ in range(count)]

    async def write_coefficients(self, bank, channel, values, first=0):
        await self.write(regs.COEF_ADDR, self.coef_addr(bank, channel, first))
        for value in values:
            await self.write(regs.COEF_DATA, value)

    async def check_banks(self):
        """Both banks of both channels through the window, against the model's arrays."""
        for bank in (0, 1):
            for channel in (0, 1):
                seen = await self.read_coefficients(bank, channel)
                expected = [int(value) for value in (self.model.snap if bank else self.model.live)[channel]]
                if seen != expected:
                    wrong = [k for k in range(len(seen)) if seen[k] != expected[k]]
                    self.board.error(f"bank {bank} channel {channel}: taps {wrong[:8]} differ from the model")

    async def check_final(self):
        """Counters, averages, IRQ_STATUS, irq_o and both banks once the block is quiet."""
        await self.settle()
        for addr in regs.COUNTERS + regs.AVERAGES + (regs.IRQ_STATUS,):
            await self.read(addr)
        await self.clock_reset.cycles(2)
        expected = int(self.model.irq())
        if level(self.dut.irq_o) != expected:
            self.board.error(f"irq_o {level(self.dut.irq_o)}, model {expected}")
        await self.check_banks()
        for name in ("err", "rcv"):
            if len(self.beats[name]) != self.ticks:
                self.board.error(f"{len(self.beats[name])} {name} beats for {self.ticks} ticks")
        self.log.info("%d ticks, %d forward samples, APB: %s", self.ticks, len(self.fwd_cycles), dict(self.board.meets))

    def finish(self):
        if self.watchdog is not None:
            self.watchdog.stop()
        self.board.check_done()
