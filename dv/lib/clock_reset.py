import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

PERIOD_PS = 1876  # 533 MHz
RESET_CYCLES = (1, 16)  # range of a drawn reset length


class ClockReset:
    """Drives the clock unless the testbench shell runs its own (`own_clock`)."""

    def __init__(self, dut, clock="clk_i", reset="rst_ni", own_clock=False):
        self.dut = dut
        self.clk = getattr(dut, clock)
        self.rst_n = getattr(dut, reset)
        self.clock = None if own_clock else Clock(self.clk, PERIOD_PS, unit="ps")
        self.started = own_clock
        self.reset_listeners = []
        # cocotb seeds each test from its module, its name and COCOTB_RANDOM_SEED
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.rst_n.value = 0

    def start(self):
        if not self.started:
            self.clock.start(start_high=False)
            self.started = True

    async def wait(self, cycles):
        """About `cycles` rising edges; returns at a rising edge. Long waits use a timer, not every edge."""
        if cycles <= 16:
            await ClockCycles(self.clk, max(cycles, 1))
            return
        await Timer((cycles - 1) * PERIOD_PS, unit="ps")
        await RisingEdge(self.clk)

    def cycle(self):
        """Rising edges since time zero, rounded down."""
        return int(get_sim_time("ps")) // PERIOD_PS

    async def cycles(self, count):
        if count > 0:
            await ClockCycles(self.clk, count)

    def reset_length(self):
        """A reset length drawn from the test's seed."""
        cycles = self.rng.randint(*RESET_CYCLES)
        self.dut._log.info("reset held for %d cycles", cycles)
        return cycles

    async def reset(self, cycles=None):
        """Drive rst_ni low for the given number of rising edges (drawn when not given), then release it
        after an edge."""
        cycles = self.reset_length() if cycles is None else cycles
        self.start()
        await RisingEdge(self.clk)
        self.rst_n.value = 0
        for listener in self.reset_listeners:
            listener()
        await ClockCycles(self.clk, cycles)
        self.rst_n.value = 1

    def in_reset(self):
        value = self.rst_n.value
        return not value.is_resolvable or int(value) == 0
