import cocotb
from cocotb.triggers import Timer

from clock_reset import PERIOD_PS


class WatchdogExpired(AssertionError):
    pass


class Watchdog:
    """Fails the test when the cycle count passes `bound`, or when `progress()` is
    not called for `stall` cycles while `busy()` reports outstanding work."""

    POLL = 1000

    def __init__(self, clock_reset, bound, stall=None, busy=None, name="watchdog"):
        self.clock_reset = clock_reset
        self.bound = bound
        self.stall = stall
        self.busy = busy
        self.name = name
        self.last_progress = 0
        self.task = None
        self.expired = None

    def start(self):
        self.last_progress = self.clock_reset.cycle()
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def progress(self):
        self.last_progress = self.clock_reset.cycle()

    def extend(self, cycles):
        self.bound += cycles

    async def _run(self):
        start = self.clock_reset.cycle()
        while True:
            await Timer(self.POLL * PERIOD_PS, unit="ps")
            now = self.clock_reset.cycle()
            if now - start > self.bound:
                self.expired = f"{self.name}: test ran past its bound of {self.bound} cycles"
                raise WatchdogExpired(self.expired)
            if self.stall is not None and self.busy is not None and self.busy():
                if now - self.last_progress > self.stall:
                    self.expired = (
                        f"{self.name}: no progress for {now - self.last_progress} cycles "
                        f"(limit {self.stall}) with work outstanding"
                    )
                    raise WatchdogExpired(self.expired)
            else:
                self.last_progress = now
