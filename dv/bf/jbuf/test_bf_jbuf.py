import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from clock_reset import ClockReset
from valid_ready import cycle_watchdog, read_int

SLOTS = 256
TICK_MASK = (1 << 24) - 1
SAMPLE_MASK = (1 << 16) - 1
MAX_FREE = 2  # slots freed by one step at most
ERRORS_LOGGED = 20
WATCHDOG = 200_000


class SlotRules:
    """The jitter buffer's slot rules: a slot holds one sample and a valid bit, a commit writes only
    invalid slots, a step frees the slots that the window base has passed, and a clear empties the
    buffer and forgets the base. Within one cycle the commit comes first and the free after it, so a
    slot that is both written and freed ends invalid, and a clear wins over both."""

    def __init__(self):
        self.valid = [False] * SLOTS
        self.data = [0] * SLOTS
        self.base = None

    def clear(self):
        self.valid = [False] * SLOTS
        self.base = None

    def advance(self, base):
        if self.base is not None:
            moved = (base - self.base) & TICK_MASK
            assert moved <= MAX_FREE, "the bench drives steps of at most two slots"
            for i in range(moved):
                self.valid[(self.base + i) % SLOTS] = False
        self.base = base

    def commit(self, slot, mask, samples):
        for i in range(2):
            position = (slot + i) % SLOTS
            if mask >> i & 1 and not self.valid[position]:
                self.valid[position] = True
                self.data[position] = samples[i]

    def read(self, slot):
        positions = [slot % SLOTS, (slot + 1) % SLOTS]
        return [self.valid[p] for p in positions], [self.data[p] for p in positions]

    def valid_word(self):
        return sum(1 << i for i in range(SLOTS) if self.valid[i])


class JbufBench:
    """Drives the jitter buffer's ports a cycle at a time and checks every cycle against the slot
    rules: the valid bits as a whole, and the result of each read."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.clock_reset = ClockReset(dut)
        self.rng = random.Random(seed)
        self.rules = SlotRules()
        self.errors = []
        self.counts = {"commit": 0, "written": 0, "advance": 0, "freed": 0, "clear": 0, "read": 0,
                       "read_invalid": 0, "read_valid_data": 0}

    def error(self, text):
        if len(self.errors) < ERRORS_LOGGED:
            self.dut._log.error(text)
        self.errors.append(text)

    def finish(self):
        self.dut._log.info("operations: %s", self.counts)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def idle(self):
        dut = self.dut
        for handle in (dut.write, dut.write_slot, dut.write_mask, dut.write_data0, dut.write_data1, dut.read,
                       dut.read_slot, dut.advance, dut.base, dut.clear):
            handle.value = 0

    async def start(self):
        self.idle()
        cocotb.start_soon(cycle_watchdog(self.dut.clk_i, WATCHDOG))
        await self.reset()

    async def reset(self):
        await self.clock_reset.reset()
        self.rules = SlotRules()
        await RisingEdge(self.dut.clk_i)
        await ReadOnly()
        if read_int(self.dut.valid) != 0:
            self.error("valid bits not clear after reset")

    async def cycle(self, write=None, read=None, advance=None, clear=False):
        """One clock cycle: write is (slot, mask, samples), read a slot, advance a base."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.idle()
        if write is not None:
            slot, mask, samples = write
            dut.write.value = 1
            dut.write_slot.value = slot
            dut.write_mask.value = mask
            dut.write_data0.value = samples[0] & SAMPLE_MASK
            dut.write_data1.value = samples[1] & SAMPLE_MASK
        if read is not None:
            dut.read.value = 1
            dut.read_slot.value = read
        if advance is not None:
            dut.advance.value = 1
            dut.base.value = advance
        dut.clear.value = int(clear)

        expected_read = self.rules.read(read) if read is not None else None
        before = sum(self.rules.valid)
        if clear:
            self.rules.clear()
            self.counts["clear"] += 1
        else:
            if write is not None:
                self.rules.commit(*write)
                self.counts["commit"] += 1
                self.counts["written"] += sum(self.rules.valid) - before
            if advance is not None:
                held = sum(self.rules.valid)
                self.rules.advance(advance)
                self.counts["advance"] += 1
                self.counts["freed"] += held - sum(self.rules.valid)

        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if read_int(dut.valid) != self.rules.valid_word():
            seen = read_int(dut.valid)
            wrong = [i for i in range(SLOTS) if (seen >> i & 1) != self.rules.valid[i]]
            self.error(f"valid bits differ at slots {wrong[:8]}")
        if expected_read is not None:
            self.counts["read"] += 1
            valid, data = expected_read
            seen_valid = [read_int(dut.read_valid) >> i & 1 for i in range(2)]
            seen_data = [read_int(dut.read_data0), read_int(dut.read_data1)]
            if seen_valid != [int(v) for v in valid]:
                self.error(f"read of slot {read}: valid {seen_valid}, expected {valid}")
            for i in range(2):
                if valid[i]:
                    self.counts["read_valid_data"] += 1
                    if seen_data[i] != data[i] & SAMPLE_MASK:
                        self.error(f"read of slot {(read + i) % SLOTS}: {seen_data[i]:#06x}, "
                                   f"expected {data[i] & SAMPLE_MASK:#06x}")
                else:
                    self.counts["read_invalid"] += 1

    def random_samples(self):
        return [self.rng.getrandbits(16), self.rng.getrandbits(16)]

    async def random_operations(self, cycles, clear_rate=0.002):
        """Random commits, frees, reads and clears, a commit and a free sometimes in one cycle and
        often on the slots at the window base."""
        rng = self.rng
        base = rng.getrandbits(24)
        for _ in range(cycles):
            write = read = advance = None
            clear = rng.random() < clear_rate
            if rng.random() < 0.15:
                base = (base + rng.choice((0, 1, 1, 2, 2))) & TICK_MASK
                advance = base
            if rng.random() < 0.6:
                if rng.random() < 0.3:
                    slot = (base + rng.randrange(-2, 4)) % SLOTS & ~1
                else:
                    slot = rng.randrange(0, SLOTS, 2)
                write = (slot, rng.randrange(4), self.random_samples())
            if rng.random() < 0.5:
                read = rng.randrange(SLOTS)
            await self.cycle(write=write, read=read, advance=advance, clear=clear)

    async def window_walk(self, ticks, start):
        """The buffer as a pass uses it: a step moves the window base by 0 to 2 slots, frames of 32
        slots are committed two slots a cycle where they lie wholly in the window, sometimes with
        a redundant copy of the frame before, and the resampler reads 8 slots from the base."""
        rng = self.rng
        base = start & TICK_MASK
        await self.cycle(advance=base)
        next_frame = (base >> 5) + 1
        for tick in range(ticks):
            base = (base + rng.choice((1, 1, 1, 0, 2))) & TICK_MASK
            await self.cycle(advance=base)
            if tick % 32 == 7:
                frames = [next_frame]
                if rng.random() < 0.3:
                    frames.append(next_frame - 1)
                if rng.random() < 0.1:
                    frames = []
                next_frame += 1
                for frame in frames:
                    first = (frame << 5) & TICK_MASK
                    offset = (first - base) & TICK_MASK
                    if offset + 31 >= SLOTS:
                        continue
                    for pair in range(16):
                        slot = (first + 2 * pair) % SLOTS
                        await self.cycle(write=(slot, 3, self.random_samples()))
            for j in range(0, 8, 2):
                await self.cycle(read=(base + j) % SLOTS)
            if rng.random() < 0.003:
                await self.cycle(clear=True)
                await self.cycle(advance=base)


@cocotb.test()
async def random_ops(dut):
    """Random commits, frees, reads and clears from a random start state."""
    bench = JbufBench(dut, 0x1B0F)
    await bench.start()
    await bench.random_operations(20_000)
    bench.finish()


@cocotb.test()
async def random_ops_no_clear(dut):
    """Random operations without clears, so that the buffer fills and every slot is freed in turn."""
    bench = JbufBench(dut, 0x2C41)
    await bench.start()
    await bench.random_operations(20_000, clear_rate=0.0)
    bench.finish()


@cocotb.test()
async def window_walk(dut):
    """The window base walks twice around the buffer and across the wrap of the tick index."""
    bench = JbufBench(dut, 0x3D57)
    await bench.start()
    await bench.window_walk(600, start=TICK_MASK - 300)
    bench.finish()


@cocotb.test()
async def reset_mid_run(dut):
    """A reset in the middle of a run leaves every slot invalid and the base unknown."""
    bench = JbufBench(dut, 0x4E63)
    await bench.start()
    await bench.random_operations(3_000, clear_rate=0.0)
    await bench.reset()
    await bench.random_operations(3_000, clear_rate=0.0)
    bench.finish()
