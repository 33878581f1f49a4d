"""Top-level test environment: drivers, monitors, model and scoreboard around lntl_attn."""

import logging
import zlib

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from apb import ApbDriver
from axi_mem import AxiReadMemory
from axis import AxisSink, AxisSource, frame_beats, padded_features
from clock_reset import ClockReset
from ram_access import RamAccess
from scoreboard import MaskScoreboard
from watchdog import Watchdog

LOAD_BASE = 0x4000_0000
LOAD_POLL = 256


class TopEnv:
    def __init__(self, dut, engine, seed=1, registers=None):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{dut._name}.env")
        self.clock_reset = ClockReset(dut)
        self.source = AxisSource(dut, self.clock_reset, seed=seed)
        self.sink = AxisSink(dut, self.clock_reset, seed=seed + 1)
        self.memory = AxiReadMemory(dut, self.clock_reset, seed=seed + 2)
        self.apb = ApbDriver(dut, self.clock_reset)
        self.ram = RamAccess(dut)
        self.registers = registers
        self.engine = engine
        self.board = MaskScoreboard(engine, self.log)
        self.sink.listeners.append(self.board.on_mask)
        self.sink.listeners.append(self._progress)
        self.watchdog = None

    def _progress(self, _mask):
        if self.watchdog is not None:
            self.watchdog.progress()

    async def start(self, bound_cycles, stall_cycles=60_000):
        self.clock_reset.start()
        await self.clock_reset.reset()
        self.sink.start()
        self.memory.start()
        self.watchdog = Watchdog(
            self.clock_reset, bound_cycles, stall=stall_cycles, busy=lambda: self.board.outstanding() > 0
        ).start()

    # FRAMES
    def send_frame(self, seq, features, shape="good", count=4, extra=0, variants=None, **model_args):
        beats = frame_beats(seq, features, shape, count, extra)
        if shape != "good":
            model_args.setdefault("bad", True)
        self.board.frame(seq, padded_features(features, shape, count), variants=variants, **model_args)
        return self.source.send(beats, tag=seq)

    async def wait_masks(self, count=None):
        """Wait until every queued frame has its mask (or `count` masks have been seen)."""
        while True:
            if count is None and self.board.outstanding() == 0 and self.source.idle.is_set():
                return
            if count is not None and self.board.masks_seen >= count:
                return
            await ClockCycles(self.clock_reset.clk, 64)

    async def wait_idle(self):
        await self.source.idle.wait()
        await self.wait_masks()

    # CHECKS
    def check(self):
        """Fail on every recorded protocol or scoreboard error."""
        problems = self.sink.errors + self.memory.errors
        for text in problems[:10]:
            self.log.error(text)
        self.board.check_done()
        assert not problems, f"{len(problems)} protocol errors, first: {problems[0]}"
        if self.watchdog is not None:
            self.watchdog.stop()

    async def settle_cycles(self, cycles):
        await ClockCycles(self.clock_reset.clk, cycles)

    async def first_rising(self, signal, limit):
        """Cycles until `signal` is high at a rising edge, or None after `limit` cycles."""
        for cycle in range(limit):
            await RisingEdge(self.clock_reset.clk)
            if int(signal.value):
                return cycle
        return None


def image_crc(image):
    return zlib.crc32(bytes(image)) & 0xFFFF_FFFF


def start_task(coro):
    return cocotb.start_soon(coro)
