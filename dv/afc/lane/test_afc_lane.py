import cocotb
from cocotb.triggers import RisingEdge

import afc_rules as rules
from clock_reset import ClockReset
from valid_ready import cycle_watchdog, read_int

CHANNELS = rules.CHANNELS
TAPS = rules.TAPS
PAIRS = CHANNELS * TAPS
COEF_MAX = (1 << (rules.COEF_W - 1)) - 1
COEF_MIN = -(1 << (rules.COEF_W - 1))
FQ_EDGE = 0x7FFFE000  # the smallest coefficient that rounds to +2.0 in Q2.16
SAMPLE_MAX = (1 << (rules.SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (rules.SAMPLE_W - 1))
SHIFT_MIN = -30
SHIFT_MAX = 32
DELAY_MAX = 64
PASS_BOUND = 256  # cycles from the first issue to done, well above 128 pairs plus the pipeline
CLEAR_BOUND = 300
WATCHDOG = 400_000
BANK_SNAPSHOT = 1 << 7
ADDR_CHANNEL = 1 << 6
ERRORS_LOGGED = 20


def tap_major():
    return [(channel, tap) for tap in range(TAPS) for channel in range(CHANNELS)]


def channel_major():
    return [(channel, tap) for channel in range(CHANNELS) for tap in range(TAPS)]


def coef_addr(bank, channel, tap):
    return (BANK_SNAPSHOT if bank else 0) | (ADDR_CHANNEL if channel else 0) | tap


class LaneBench:
    """Drives the lane, banks and histories as the control unit would, and forms every pass again
    from the rules module."""

    def __init__(self, dut):
        self.dut = dut
        self.clock_reset = ClockReset(dut)
        self.rng = self.clock_reset.rng
        self.clk = dut.clk_i
        self.errors = []
        self.live = [[0] * TAPS for _ in range(CHANNELS)]
        self.snap = [[0] * TAPS for _ in range(CHANNELS)]
        self.u_hist = []
        self.w_hist = []
        self.delay = 8
        self.passes = 0
        self.sat_total = 0

    # SETUP
    async def start(self):
        dut = self.dut
        for handle in (dut.step0, dut.step1, dut.shift, dut.restore, dut.snap, dut.issue, dut.channel, dut.tap,
                       dut.first, dut.last, dut.tick_valid, dut.tick_u, dut.tick_w, dut.host_req, dut.host_write,
                       dut.host_addr, dut.host_wdata):
            handle.value = 0
        dut.delay.value = self.delay
        cocotb.start_soon(cycle_watchdog(self.clk, WATCHDOG))
        await self.clock_reset.reset()
        for _ in range(CLEAR_BOUND):
            await RisingEdge(self.clk)
            if not read_int(dut.hist_clearing) and not read_int(dut.coef_clearing):
                break
        else:
            raise AssertionError(f"clear walk still running {CLEAR_BOUND} cycles after reset")
        if read_int(self.dut.yhat0) or read_int(self.dut.yhat1) or read_int(self.dut.pw):
            self.error("yhat or P_w not zero after reset")

    def error(self, text):
        if len(self.errors) < ERRORS_LOGGED:
            self.dut._log.error(text)
        self.errors.append(text)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # HOST PORT
    async def host_write(self, addr, value):
        dut = self.dut
        dut.host_req.value = 1
        dut.host_write.value = 1
        dut.host_addr.value = addr
        dut.host_wdata.value = value & rules.MASK32
        await RisingEdge(self.clk)
        dut.host_req.value = 0
        dut.host_write.value = 0

    async def host_read(self, addr):
        dut = self.dut
        dut.host_req.value = 1
        dut.host_write.value = 0
        dut.host_addr.value = addr
        await RisingEdge(self.clk)
        dut.host_req.value = 0
        await RisingEdge(self.clk)
        return rules.to_signed(read_int(dut.host_rdata), rules.COEF_W)

    async def load_banks(self, live=None, snap=None):
        for bank, values, target in ((0, live, self.live), (1, snap, self.snap)):
            if values is None:
                continue
            for channel in range(CHANNELS):
                for tap in range(TAPS):
                    target[channel][tap] = values[channel][tap]
                    await self.host_write(coef_addr(bank, channel, tap), values[channel][tap])
        await RisingEdge(self.clk)

    async def check_banks(self, when):
        for bank, expected in ((0, self.live), (1, self.snap)):
            for channel in range(CHANNELS):
                for tap in range(TAPS):
                    seen = await self.host_read(coef_addr(bank, channel, tap))
                    if seen != expected[channel][tap]:
                        self.error(f"{when}: bank {bank} channel {channel} tap {tap} reads {seen:#x}, "
                                   f"expected {expected[channel][tap]:#x}")

    # HISTORIES
    async def tick(self, u, w):
        dut = self.dut
        dut.tick_valid.value = 1
        dut.tick_u.value = u & 0xFFFF
        dut.tick_w.value = w & 0xFFFF
        dut.delay.value = self.delay
        self.u_hist.append(u)
        self.w_hist.append(w)
        await RisingEdge(self.clk)
        dut.tick_valid.value = 0

    async def random_ticks(self, count, u_limit=SAMPLE_MAX, w_limit=SAMPLE_MAX):
        rng = self.rng
        for _ in range(count):
            await self.tick(rng.randint(-u_limit - 1, u_limit), rng.randint(-w_limit - 1, w_limit))
        await RisingEdge(self.clk)

    def history(self, values, index):
        return values[index] if 0 <= index < len(values) else 0

    # PASS
    def expected_pass(self, mantissa, shift, restore, snap):
        """yhat, P_w and saturated updates of a pass after the last tick, with the banks updated."""
        ticks = len(self.u_hist)
        yhat = []
        sat = 0
        for channel in range(CHANNELS):
            acc = 0
            for tap in range(TAPS):
                newest = ticks - self.delay - tap  # n + 1 - D - k for the last tick n
                u = self.history(self.u_hist, newest)
                w = self.history(self.w_hist, newest - 1)
                if restore[channel]:
                    f = self.snap[channel][tap]
                else:
                    f, saturated = rules.update(self.live[channel][tap], mantissa[channel], shift, w)
                    sat += int(saturated)
                    if snap[channel]:
                        self.snap[channel][tap] = f
                self.live[channel][tap] = f
                acc += rules.filter_coef(f) * u
            yhat.append(rules.filter_output(acc))
        pw = sum(self.history(self.w_hist, ticks - self.delay - tap) ** 2 for tap in range(TAPS))
        return yhat, pw, sat

    async def run_pass(self, mantissa, shift, restore=(0, 0), snap=(0, 0), order=None, label=""):
        dut = self.dut
        order = tap_major() if order is None else order
        assert sorted(order) == channel_major()
        dut.step0.value = mantissa[0] & 0xFFFF
        dut.step1.value = mantissa[1] & 0xFFFF
        dut.shift.value = shift & 0x7F
        dut.restore.value = restore[0] | (restore[1] << 1)
        dut.snap.value = snap[0] | (snap[1] << 1)
        dut.delay.value = self.delay
        sat_seen = 0
        done_seen = 0
        cycles = 0
        for index, (channel, tap) in enumerate(order):
            dut.issue.value = 1
            dut.channel.value = channel
            dut.tap.value = tap
            dut.first.value = int(index == 0)
            dut.last.value = int(index == PAIRS - 1)
            await RisingEdge(self.clk)
            cycles += 1
            if index > 0:
                sat_seen += read_int(dut.sat)
                done_seen += read_int(dut.done)
        dut.issue.value = 0
        dut.first.value = 0
        dut.last.value = 0
        while not done_seen:
            await RisingEdge(self.clk)
            cycles += 1
            sat_seen += read_int(dut.sat)
            done_seen += read_int(dut.done)
            if cycles > PASS_BOUND:
                raise AssertionError(f"{label}: pass not done within {PASS_BOUND} cycles of its first issue")
        if done_seen > 1:
            self.error(f"{label}: {done_seen} done pulses in one pass")
        await RisingEdge(self.clk)
        sat_seen += read_int(dut.sat)
        yhat = [rules.to_signed(read_int(dut.yhat0), rules.SAMPLE_W),
                rules.to_signed(read_int(dut.yhat1), rules.SAMPLE_W)]
        pw = read_int(dut.pw)
        await RisingEdge(self.clk)
        sat_seen += read_int(dut.sat)
        dut.step0.value = 0
        dut.step1.value = 0
        dut.restore.value = 0
        dut.snap.value = 0

        yhat_expected, pw_expected, sat_expected = self.expected_pass(mantissa, shift, restore, snap)
        self.passes += 1
        self.sat_total += sat_expected
        self.dut._log.info("%s: pass %d, D %d, m %s, t %d, restore %s, snap %s, %d cycles, yhat %s, P_w %d, "
                           "%d saturated", label, self.passes, self.delay, mantissa, shift, restore, snap, cycles,
                           yhat, pw, sat_seen)
        if yhat != yhat_expected:
            self.error(f"{label}: yhat {yhat}, expected {yhat_expected}")
        if pw != pw_expected:
            self.error(f"{label}: P_w {pw}, expected {pw_expected}")
        if sat_seen != sat_expected:
            self.error(f"{label}: {sat_seen} saturation pulses, expected {sat_expected}")

    # STIMULUS
    def random_bank(self, spread=1 << 28):
        return [[self.rng.randint(-spread, spread - 1) for _ in range(TAPS)] for _ in range(CHANNELS)]

    def random_mantissa(self):
        return [self.rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(CHANNELS)]


async def started(dut):
    bench = LaneBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_random_passes(dut):
    """Random coefficients, histories, delays, steps and shifts of both signs, in both issue orders."""
    bench = await started(dut)
    rng = bench.rng
    # Coefficients near 0.016 and u of a quarter of full scale keep most yhat off their limits.
    await bench.load_banks(bench.random_bank(1 << 24), bench.random_bank())
    await bench.random_ticks(20, u_limit=SAMPLE_MAX // 4)
    shifts = [SHIFT_MIN, -1, 0, 1, SHIFT_MAX] + [rng.randint(SHIFT_MIN, SHIFT_MAX) for _ in range(19)]
    for index, shift in enumerate(shifts):
        bench.delay = rng.choice([1, 2, 8, rng.randint(1, DELAY_MAX), DELAY_MAX])
        order = tap_major() if index % 2 else channel_major()
        # a left shift with a large mantissa moves every coefficient to a limit, so the mantissa
        # is kept small at times
        mantissa = bench.random_mantissa()
        if shift <= 8 and index % 3:
            mantissa = [rng.randint(-64, 64) for _ in range(CHANNELS)]
        await bench.run_pass(mantissa, shift, order=order, label=f"random {index}")
        await bench.random_ticks(rng.choice([1, 1, 1, 5, 40]), u_limit=SAMPLE_MAX // 4)
        if index % 6 == 5:
            await bench.check_banks(f"after random pass {index}")
            await bench.load_banks(bench.random_bank(1 << 24), None)
    await bench.check_banks("end")
    dut._log.info("%d passes, %d ticks, %d saturated updates expected", bench.passes, len(bench.u_hist),
                  bench.sat_total)
    bench.finish()


@cocotb.test()
async def test_coefficient_limits(dut):
    """Coefficients at both Q2.30 limits and at the Q2.16 rounding edge, then steps into the limits."""
    bench = await started(dut)
    rng = bench.rng
    edges = [COEF_MAX, COEF_MIN, FQ_EDGE, FQ_EDGE - 1, FQ_EDGE + 1, -FQ_EDGE, COEF_MIN + 1, COEF_MAX - 1, 0, -1]
    live = [[edges[(tap + 3 * channel) % len(edges)] for tap in range(TAPS)] for channel in range(CHANNELS)]
    snap = [[edges[(tap + 5 * channel + 1) % len(edges)] for tap in range(TAPS)] for channel in range(CHANNELS)]
    await bench.load_banks(live, snap)
    await bench.check_banks("loaded")
    await bench.random_ticks(100)
    bench.delay = 1
    await bench.run_pass([0, 0], 0, order=tap_major(), label="filter only")
    # full-scale u of one sign, so the sum of 64 products reaches its extremes
    for _ in range(70):
        await bench.tick(SAMPLE_MAX, SAMPLE_MAX)
    await bench.run_pass([0, 0], 0, order=channel_major(), label="filter at full scale")
    for index in range(6):
        mantissa = [rng.choice([SAMPLE_MAX, SAMPLE_MIN, rng.randint(-1000, 1000)]) for _ in range(CHANNELS)]
        shift = rng.choice([SHIFT_MIN, -10, 0, 4])
        await bench.run_pass(mantissa, shift, order=tap_major() if index % 2 else channel_major(),
                             label=f"into the limits {index}")
        await bench.tick(rng.randint(SAMPLE_MIN, SAMPLE_MAX), rng.choice([SAMPLE_MIN, SAMPLE_MAX, 1, -1]))
    await bench.check_banks("after the limit passes")
    bench.finish()


@cocotb.test()
async def test_restore_pass(dut):
    """A restore of one channel while the other updates, then of the other, then of both."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_banks(bench.random_bank(), bench.random_bank())
    await bench.random_ticks(30)
    for index, restore in enumerate(((1, 0), (0, 1), (1, 1))):
        mantissa = [0 if restore[c] else rng.randint(SAMPLE_MIN, SAMPLE_MAX) for c in range(CHANNELS)]
        order = tap_major() if index % 2 else channel_major()
        await bench.run_pass(mantissa, rng.randint(8, 20), restore=restore, order=order,
                             label=f"restore {restore}")
        await bench.check_banks(f"after restore {restore}")
        await bench.load_banks(bench.random_bank(), bench.random_bank())
        await bench.random_ticks(3)
    bench.finish()


@cocotb.test()
async def test_snapshot_pass(dut):
    """A snapshot of one updated channel, then of both."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_banks(bench.random_bank(), bench.random_bank())
    await bench.random_ticks(30)
    for index, snap in enumerate(((0, 1), (1, 1), (1, 0))):
        await bench.run_pass(bench.random_mantissa(), rng.randint(8, 20), snap=snap,
                             order=tap_major() if index % 2 else channel_major(), label=f"snapshot {snap}")
        await bench.check_banks(f"after snapshot {snap}")
        await bench.random_ticks(2)
    bench.finish()


@cocotb.test()
async def test_restore_and_snapshot(dut):
    """Restore and snapshot of one channel in one pass, the other channel taking a snapshot alone."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_banks(bench.random_bank(), bench.random_bank())
    await bench.random_ticks(30)
    for index, (restore, snap) in enumerate((((1, 0), (1, 1)), ((0, 1), (1, 1)), ((1, 1), (1, 1)))):
        mantissa = [0 if restore[c] else rng.randint(SAMPLE_MIN, SAMPLE_MAX) for c in range(CHANNELS)]
        await bench.run_pass(mantissa, rng.randint(8, 20), restore=restore, snap=snap,
                             order=tap_major() if index % 2 else channel_major(),
                             label=f"restore {restore} snapshot {snap}")
        await bench.check_banks(f"after restore {restore} snapshot {snap}")
        await bench.load_banks(bench.random_bank(), bench.random_bank())
        await bench.random_ticks(2)
    bench.finish()


@cocotb.test()
async def test_delay_extremes(dut):
    """D = 1 and D = 64 before and after the histories wrap, where the oldest reads are u[n-126] and w[n-127]."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_banks(bench.random_bank(), None)
    for ticks in (1, 60, 70, 130):
        await bench.random_ticks(ticks)
        for delay in (1, DELAY_MAX):
            bench.delay = delay
            await bench.run_pass(bench.random_mantissa(), rng.randint(10, 24),
                                 order=tap_major() if delay == 1 else channel_major(),
                                 label=f"D {delay} after {len(bench.u_hist)} ticks")
    await bench.check_banks("end")
    bench.finish()
