import cocotb
from cocotb.triggers import RisingEdge

import bf_rules as rules
from clock_reset import ClockReset
from valid_ready import cycle_watchdog, read_int

TAPS = rules.TAPS
BEAM_TAPS = rules.BEAM_TAPS
RS_PAIRS = rules.RS_TAPS // 2
SAMPLE_W = rules.SAMPLE_W
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))
COEF_MAX = (1 << (rules.COEF_W - 1)) - 1
COEF_MIN = -(1 << (rules.COEF_W - 1))
FQ_EDGE = 0x7FFFE000  # the smallest coefficient that rounds to +2.0 in Q2.16
SHIFT_MIN = -30
SHIFT_MAX = rules.STEP_SHIFT_MAX
LEAK_MAX = 31
STORE_SLOTS = 256
DELAY_MIN = 64
DELAY_MAX = 255
ADDR_FRONT = 0x00
ADDR_REAR = 0x10
ADDR_ADAPTIVE = 0x40
RESULT_BOUND = 40  # cycles from the last issue of a group to its result
CLEAR_CYCLES = 256
WATCHDOG = 400_000
ERRORS_LOGGED = 20


def u16(value):
    return value & 0xFFFF


def s16(handle):
    return rules.to_signed(read_int(handle), SAMPLE_W)


class LaneBench:
    """Drives the lane, its histories and the coefficient store as the pass would, and forms every
    result again from the rules module."""

    def __init__(self, dut):
        self.dut = dut
        self.clock_reset = ClockReset(dut)
        self.rng = self.clock_reset.rng
        self.clk = dut.clk_i
        self.errors = []
        self.h_front = [0] * BEAM_TAPS
        self.h_rear = [0] * BEAM_TAPS
        self.w = [0] * TAPS
        self.x_front = []  # newest first
        self.x_rear = []
        self.b_hist = [0] * (TAPS + 1)  # b[n-1] first; zero where invalid
        self.b_valid = [False] * (TAPS + 1)
        self.store = [(0, 0)] * STORE_SLOTS
        self.store_ptr = 0
        self.sat_updates = 0
        self.groups = 0
        self.saturated = {"y": 0, "v": 0, "z": 0}

    # SETUP
    async def start(self):
        dut = self.dut
        for handle in (dut.mac_issue, dut.mac_resample, dut.tap_issue, dut.index, dut.first, dut.last,
                       dut.rs_phase, dut.rs_data0, dut.rs_data1, dut.step, dut.shift, dut.leak_shift,
                       dut.b_new, dut.y_delayed, dut.x_write, dut.x_write_front, dut.x_write_rear,
                       dut.b_write, dut.b_write_valid, dut.b_write_data, dut.store_read, dut.store_delay,
                       dut.store_write, dut.store_write_y, dut.store_write_x, dut.clearing, dut.clear_slot,
                       dut.host_req, dut.host_write, dut.host_addr, dut.host_wdata):
            handle.value = 0
        cocotb.start_soon(cycle_watchdog(self.clk, WATCHDOG))
        await self.clock_reset.reset()
        # the clear walk of the delay store, as the stream unit drives it
        for slot in range(CLEAR_CYCLES):
            dut.clearing.value = 1
            dut.clear_slot.value = slot
            await RisingEdge(self.clk)
        dut.clearing.value = 0
        dut.clear_slot.value = 0
        await RisingEdge(self.clk)
        if read_int(dut.b_invalid) != TAPS:
            self.error(f"{read_int(dut.b_invalid)} invalid b entries after reset, expected {TAPS}")

    def error(self, text):
        if len(self.errors) < ERRORS_LOGGED:
            self.dut._log.error(text)
        self.errors.append(text)

    def require_saturation(self, *names):
        """Fails a corner test whose stimulus never reached the limits it is meant to reach."""
        for name in names:
            count = self.sat_updates if name == "update" else self.saturated[name]
            if not count:
                self.error(f"no saturated {name} in this test")

    def finish(self):
        self.dut._log.info("%d groups; saturated: %s, %d updates", self.groups, self.saturated,
                           self.sat_updates)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # HOST PORT
    async def host_access(self, addr, write, value=0):
        """One request; returns (ack, error, read data) of the cycle after it."""
        dut = self.dut
        dut.host_req.value = 1
        dut.host_write.value = int(write)
        dut.host_addr.value = addr
        dut.host_wdata.value = value & rules.MASK32
        await RisingEdge(self.clk)
        dut.host_req.value = 0
        dut.host_write.value = 0
        await RisingEdge(self.clk)
        return read_int(dut.host_ack), read_int(dut.host_error), rules.to_signed(read_int(dut.host_rdata), 32)

    async def host_write(self, addr, value):
        ack, error, _ = await self.host_access(addr, True, value)
        if not ack or error:
            self.error(f"write of {addr:#04x}: ack {ack}, error {error}")

    async def host_read(self, addr):
        ack, error, data = await self.host_access(addr, False)
        if not ack or error:
            self.error(f"read of {addr:#04x}: ack {ack}, error {error}")
        return data

    async def load_beam(self, front, rear):
        for k in range(BEAM_TAPS):
            self.h_front[k] = front[k]
            self.h_rear[k] = rear[k]
            await self.host_write(ADDR_FRONT + k, front[k])
            await self.host_write(ADDR_REAR + k, rear[k])

    async def load_adaptive(self, values):
        for k in range(TAPS):
            self.w[k] = values[k]
            await self.host_write(ADDR_ADAPTIVE + k, values[k])

    async def check_coefficients(self, when):
        for k in range(BEAM_TAPS):
            for addr, expected in ((ADDR_FRONT + k, self.h_front[k]), (ADDR_REAR + k, self.h_rear[k])):
                seen = await self.host_read(addr)
                if seen != expected:
                    self.error(f"{when}: coefficient {addr:#04x} reads {seen}, expected {expected}")
        for k in range(TAPS):
            seen = await self.host_read(ADDR_ADAPTIVE + k)
            if seen != self.w[k]:
                self.error(f"{when}: w[{k}] reads {seen:#x}, expected {self.w[k]:#x}")

    # HISTORIES
    async def tick(self, x_front, x_rear):
        dut = self.dut
        dut.x_write.value = 1
        dut.x_write_front.value = u16(x_front)
        dut.x_write_rear.value = u16(x_rear)
        self.x_front.insert(0, x_front)
        self.x_rear.insert(0, x_rear)
        await RisingEdge(self.clk)
        dut.x_write.value = 0

    def x_window(self, history):
        return [history[k] if k < len(history) else 0 for k in range(BEAM_TAPS)]

    async def write_b(self, value, valid):
        dut = self.dut
        dut.b_write.value = 1
        dut.b_write_valid.value = int(valid)
        dut.b_write_data.value = u16(value)
        self.b_hist.insert(0, value if valid else 0)
        self.b_hist.pop()
        self.b_valid.insert(0, bool(valid))
        self.b_valid.pop()
        await RisingEdge(self.clk)
        dut.b_write.value = 0

    async def random_b(self, count, limit=SAMPLE_MAX, invalid=0.0):
        for _ in range(count):
            valid = self.rng.random() >= invalid
            await self.write_b(self.rng.randint(-limit - 1, limit), valid)

    # RESULTS
    async def wait_mac(self, label):
        dut = self.dut
        for _ in range(RESULT_BOUND):
            await RisingEdge(self.clk)
            if read_int(dut.mac_done):
                return bool(read_int(dut.mac_done_resample)), s16(dut.mac_result), bool(read_int(dut.mac_sat))
        raise AssertionError(f"{label}: no result within {RESULT_BOUND} cycles")

    async def issue_mac(self, resample, pairs, phase=0, samples=None):
        dut = self.dut
        dut.rs_phase.value = phase
        for index in range(pairs):
            dut.mac_issue.value = 1
            dut.mac_resample.value = int(resample)
            dut.index.value = index
            dut.first.value = int(index == 0)
            dut.last.value = int(index == pairs - 1)
            await RisingEdge(self.clk)
            # the jitter buffer answers the cycle after the read
            if samples is not None:
                dut.rs_data0.value = u16(samples[2 * index])
                dut.rs_data1.value = u16(samples[2 * index + 1])
            dut.mac_issue.value = 0
            dut.mac_resample.value = 0
            dut.first.value = 0
            dut.last.value = 0

    def expected_beam(self):
        total = rules.beam_sum(self.h_front, self.h_rear, self.x_window(self.x_front),
                               self.x_window(self.x_rear))
        rounded = rules.rnd(total, rules.BEAM_COEF_FRAC)
        return rules.beam_output(total), rules.saturates(rounded, SAMPLE_W)

    def expected_resample(self, phase, samples):
        total = sum(c * r for c, r in zip(rules.RS_TABLE[phase], samples))
        rounded = rules.rnd(total, rules.RS_SHIFT)
        return rules.resample(phase, samples), rules.saturates(rounded, SAMPLE_W)

    async def run_beam(self, label):
        await self.issue_mac(False, BEAM_TAPS)
        resample, y, saturated = await self.wait_mac(label)
        self.check_beam(label, resample, y, saturated)

    def check_beam(self, label, resample, y, saturated):
        expected, expected_sat = self.expected_beam()
        self.groups += 1
        self.saturated["y"] += int(expected_sat)
        if resample or y != expected or saturated != expected_sat:
            self.error(f"{label}: y {y} (sat {saturated}, resampler flag {resample}), "
                       f"expected {expected} (sat {expected_sat})")

    async def run_resample(self, phase, samples, label):
        await self.issue_mac(True, RS_PAIRS, phase, samples)
        resample, v, saturated = await self.wait_mac(label)
        self.check_resample(label, phase, samples, resample, v, saturated)

    def check_resample(self, label, phase, samples, resample, v, saturated):
        expected, expected_sat = self.expected_resample(phase, samples)
        self.groups += 1
        self.saturated["v"] += int(expected_sat)
        if not resample or v != expected or saturated != expected_sat:
            self.error(f"{label}: v {v} (sat {saturated}, resampler flag {resample}) at phase {phase}, "
                       f"expected {expected} (sat {expected_sat})")

    def expected_taps(self, mantissa, shift, leak_shift, b_new, y_delayed):
        """z, its saturation and the saturated taps of a pass; the coefficients are updated."""
        window = self.b_hist[:TAPS]  # b[n-1-k]
        operands = [b_new] + self.b_hist[:TAPS - 1]  # b[n-k]
        saturated_taps = 0
        acc = 0
        for k in range(TAPS):
            self.w[k], saturated = rules.update(self.w[k], mantissa, shift, window[k], leak_shift)
            saturated_taps += int(saturated)
            acc += rules.filter_coef(self.w[k]) * operands[k]
        difference = y_delayed - rules.rnd(acc, rules.ACC_SHIFT)
        return rules.filter_output(y_delayed, acc), rules.saturates(difference, SAMPLE_W), saturated_taps

    async def run_taps(self, mantissa, shift, leak_shift, b_new, b_valid, y_delayed, label):
        dut = self.dut
        # the pass hands over b[n] as it enters the history, zero when invalid
        b_stored = b_new if b_valid else 0
        dut.step.value = u16(mantissa)
        dut.shift.value = shift & 0x7F
        dut.leak_shift.value = leak_shift
        dut.b_new.value = u16(b_stored)
        dut.y_delayed.value = u16(y_delayed)
        await RisingEdge(self.clk)
        expected = self.expected_taps(mantissa, shift, leak_shift, b_stored, y_delayed)
        sat_seen = 0
        for index in range(TAPS):
            dut.tap_issue.value = 1
            dut.index.value = index
            dut.first.value = int(index == 0)
            dut.last.value = int(index == TAPS - 1)
            await RisingEdge(self.clk)
            sat_seen += read_int(dut.update_sat)
        dut.tap_issue.value = 0
        dut.first.value = 0
        dut.last.value = 0
        await self.write_b(b_new, b_valid)
        sat_seen += read_int(dut.update_sat)
        for _ in range(RESULT_BOUND):
            await RisingEdge(self.clk)
            sat_seen += read_int(dut.update_sat)
            if read_int(dut.z_done):
                break
        else:
            raise AssertionError(f"{label}: no z within {RESULT_BOUND} cycles")
        z = s16(dut.z)
        z_sat = bool(read_int(dut.z_sat))
        for _ in range(3):
            await RisingEdge(self.clk)
            sat_seen += read_int(dut.update_sat)
        z_expected, z_sat_expected, sat_expected = expected
        self.groups += 1
        self.saturated["z"] += int(z_sat_expected)
        self.sat_updates += sat_expected
        if z != z_expected or z_sat != z_sat_expected:
            self.error(f"{label}: z {z} (sat {z_sat}), expected {z_expected} (sat {z_sat_expected})")
        if sat_seen != sat_expected:
            self.error(f"{label}: {sat_seen} saturated taps, expected {sat_expected}")
        invalid = sum(1 for valid in self.b_valid[:TAPS] if not valid)
        if read_int(dut.b_invalid) != invalid:
            self.error(f"{label}: {read_int(dut.b_invalid)} invalid b entries, expected {invalid}")

    # STIMULUS
    def random_samples(self, count, limit=SAMPLE_MAX):
        return [self.rng.randint(-limit - 1, limit) for _ in range(count)]

    def random_step(self):
        shift = self.rng.choice([SHIFT_MIN, -1, 0, 1, SHIFT_MAX, self.rng.randint(SHIFT_MIN, SHIFT_MAX)])
        mantissa = self.rng.randint(SAMPLE_MIN, SAMPLE_MAX)
        # a left shift with a large mantissa drives every tap to a limit, so it is kept small at times
        if shift <= 8 and self.rng.random() < 0.7:
            mantissa = self.rng.randint(-64, 64)
        leak = self.rng.choice([0, 0, 1, LEAK_MAX, self.rng.randint(1, LEAK_MAX)])
        return mantissa, shift, leak


async def started(dut):
    bench = LaneBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_beam(dut):
    """Fixed beam over random coefficients and microphone histories, from the first tick after reset."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_beam(bench.random_samples(BEAM_TAPS), bench.random_samples(BEAM_TAPS))
    for tick in range(40):
        limit = SAMPLE_MAX if tick % 3 else SAMPLE_MAX // 16
        await bench.tick(rng.randint(-limit - 1, limit), rng.randint(-limit - 1, limit))
        await bench.run_beam(f"beam after {len(bench.x_front)} ticks")
        if tick % 10 == 9:
            await bench.load_beam(bench.random_samples(BEAM_TAPS, rng.choice([SAMPLE_MAX, 1 << 10])),
                                  bench.random_samples(BEAM_TAPS, rng.choice([SAMPLE_MAX, 1 << 10])))
    await bench.check_coefficients("end")
    bench.finish()


@cocotb.test()
async def test_beam_limits(dut):
    """Coefficients of -2.0 and the largest Q2.14 value against full-scale samples of both signs."""
    bench = await started(dut)
    cases = [
        ([SAMPLE_MIN] * BEAM_TAPS, [SAMPLE_MIN] * BEAM_TAPS, SAMPLE_MIN, SAMPLE_MIN),
        ([SAMPLE_MIN] * BEAM_TAPS, [SAMPLE_MIN] * BEAM_TAPS, SAMPLE_MAX, SAMPLE_MAX),
        ([SAMPLE_MAX] * BEAM_TAPS, [SAMPLE_MIN] * BEAM_TAPS, SAMPLE_MAX, SAMPLE_MIN),
        ([SAMPLE_MAX] * BEAM_TAPS, [SAMPLE_MAX] * BEAM_TAPS, SAMPLE_MIN, SAMPLE_MIN),
        ([1 << 14] + [0] * (BEAM_TAPS - 1), [0] * BEAM_TAPS, SAMPLE_MIN, 0),
        ([1 << 14] + [0] * (BEAM_TAPS - 1), [0] * BEAM_TAPS, SAMPLE_MAX, 0),
        ([SAMPLE_MIN] + [0] * (BEAM_TAPS - 1), [0] * BEAM_TAPS, SAMPLE_MIN, 0),
    ]
    for index, (front, rear, x_front, x_rear) in enumerate(cases):
        await bench.load_beam(front, rear)
        for _ in range(BEAM_TAPS):
            await bench.tick(x_front, x_rear)
        await bench.run_beam(f"limit case {index}")
    bench.require_saturation("y")
    bench.finish()


@cocotb.test()
async def test_resampler(dut):
    """Every phase with random samples, then full-scale windows that push v past its limits."""
    bench = await started(dut)
    rng = bench.rng
    for phase in range(rules.RS_PHASES):
        limit = rng.choice([SAMPLE_MAX, SAMPLE_MAX, 1 << 8])
        await bench.run_resample(phase, bench.random_samples(rules.RS_TAPS, limit), f"phase {phase}")
    for phase in (0, 1, 31, 32, 63):
        for high, low in ((SAMPLE_MAX, SAMPLE_MIN), (SAMPLE_MIN, SAMPLE_MAX)):
            # each sample takes the sign of its coefficient, or the opposite, so the sum is as large
            # as it gets
            samples = [high if c >= 0 else low for c in rules.RS_TABLE[phase]]
            await bench.run_resample(phase, samples, f"phase {phase} full scale from {high}")
            await bench.run_resample(phase, [high] * rules.RS_TAPS, f"phase {phase} flat {high}")
    bench.require_saturation("v")
    bench.finish()


@cocotb.test()
async def test_taps(dut):
    """Update and filter of all 64 taps with random steps, shifts of both signs, leaks and b histories."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_adaptive([rng.randint(-(1 << 28), (1 << 28) - 1) for _ in range(TAPS)])
    await bench.random_b(TAPS + 3, limit=SAMPLE_MAX // 4)
    for index in range(30):
        mantissa, shift, leak = bench.random_step()
        await bench.run_taps(mantissa, shift, leak, rng.randint(-8192, 8191), rng.random() > 0.1,
                             rng.randint(SAMPLE_MIN, SAMPLE_MAX), f"taps {index}")
        if index % 10 == 9:
            await bench.check_coefficients(f"after tap pass {index}")
            await bench.load_adaptive([rng.randint(-(1 << 28), (1 << 28) - 1) for _ in range(TAPS)])
    await bench.check_coefficients("end")
    bench.finish()


@cocotb.test()
async def test_tap_limits(dut):
    """Coefficients at both Q2.30 limits and at the Q2.16 rounding edge, steps into the limits, full-scale z."""
    bench = await started(dut)
    rng = bench.rng
    edges = [COEF_MAX, COEF_MIN, FQ_EDGE, FQ_EDGE - 1, FQ_EDGE + 1, -FQ_EDGE, COEF_MIN + 1, COEF_MAX - 1, 0, -1]
    await bench.load_adaptive([edges[k % len(edges)] for k in range(TAPS)])
    await bench.check_coefficients("loaded")
    await bench.random_b(TAPS, invalid=0.2)
    await bench.run_taps(0, 0, 0, SAMPLE_MAX, True, 0, "filter only")
    # full-scale b of one sign, so the sum of 64 products reaches its extremes
    for value in (SAMPLE_MAX, SAMPLE_MIN):
        for _ in range(TAPS):
            await bench.write_b(value, True)
        for y_delayed in (SAMPLE_MAX, SAMPLE_MIN):
            await bench.run_taps(0, 0, 0, value, True, y_delayed, f"filter at full scale {value} {y_delayed}")
    for index in range(8):
        mantissa = rng.choice([SAMPLE_MAX, SAMPLE_MIN, rng.randint(-1000, 1000)])
        shift = rng.choice([SHIFT_MIN, -10, 0, 4, SHIFT_MAX])
        leak = rng.choice([0, 1, LEAK_MAX])
        await bench.run_taps(mantissa, shift, leak, rng.choice([SAMPLE_MIN, SAMPLE_MAX, 1, -1]), True,
                             rng.randint(SAMPLE_MIN, SAMPLE_MAX), f"into the limits {index}")
        if index % 3 == 2:
            await bench.load_adaptive([edges[(k + index) % len(edges)] for k in range(TAPS)])
    await bench.check_coefficients("after the limit passes")
    bench.require_saturation("z", "update")
    bench.finish()


@cocotb.test()
async def test_pass_order(dut):
    """Beam, resampler and taps back to back as a pass issues them, with invalid b entries entering and
    leaving the window."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_beam(bench.random_samples(BEAM_TAPS, 1 << 12), bench.random_samples(BEAM_TAPS, 1 << 12))
    await bench.load_adaptive([rng.randint(-(1 << 26), (1 << 26) - 1) for _ in range(TAPS)])
    dut = bench.dut
    for index in range(90):
        await bench.tick(rng.randint(SAMPLE_MIN, SAMPLE_MAX), rng.randint(SAMPLE_MIN, SAMPLE_MAX))
        phase = rng.randrange(rules.RS_PHASES)
        samples = bench.random_samples(rules.RS_TAPS)
        # beam pairs, then the resampler pairs in the next cycle
        dut.rs_phase.value = phase
        for pair in range(BEAM_TAPS + RS_PAIRS):
            resample = pair >= BEAM_TAPS
            local = pair - BEAM_TAPS if resample else pair
            dut.mac_issue.value = 1
            dut.mac_resample.value = int(resample)
            dut.index.value = local
            dut.first.value = int(local == 0)
            dut.last.value = int(local == (RS_PAIRS if resample else BEAM_TAPS) - 1)
            await RisingEdge(bench.clk)
            if resample:
                dut.rs_data0.value = u16(samples[2 * local])
                dut.rs_data1.value = u16(samples[2 * local + 1])
        dut.mac_issue.value = 0
        dut.mac_resample.value = 0
        dut.first.value = 0
        dut.last.value = 0
        results = []
        for _ in range(RESULT_BOUND):
            await RisingEdge(bench.clk)
            if read_int(dut.mac_done):
                results.append((bool(read_int(dut.mac_done_resample)), s16(dut.mac_result),
                                bool(read_int(dut.mac_sat))))
                if len(results) == 2:
                    break
        if len(results) != 2:
            raise AssertionError(f"pass {index}: {len(results)} sums within {RESULT_BOUND} cycles")
        bench.check_beam(f"pass {index}", *results[0])
        bench.check_resample(f"pass {index}", phase, samples, *results[1])
        mantissa, shift, leak = bench.random_step()
        # a run of invalid b, as a lost frame leaves, then valid ones again
        valid = not 40 <= index < 45
        await bench.run_taps(mantissa, shift, leak, rng.randint(SAMPLE_MIN, SAMPLE_MAX), valid,
                             rng.randint(SAMPLE_MIN, SAMPLE_MAX), f"pass {index} taps")
    await bench.check_coefficients("end")
    bench.finish()


@cocotb.test()
async def test_host_port(dut):
    """Every address of the window: errors outside the three ranges, sign extension of h, no effect of a
    refused write."""
    bench = await started(dut)
    rng = bench.rng
    await bench.load_beam(bench.random_samples(BEAM_TAPS), bench.random_samples(BEAM_TAPS))
    await bench.load_adaptive([rng.randint(COEF_MIN, COEF_MAX) for _ in range(TAPS)])
    for addr in range(256):
        inside = addr < 0x20 or 0x40 <= addr < 0x80
        ack, error, _ = await bench.host_access(addr, True, rng.getrandbits(32))
        if inside:
            if addr < 0x20:
                table = bench.h_front if addr < 0x10 else bench.h_rear
                table[addr & 0xF] = rules.to_signed(read_int(dut.host_wdata), SAMPLE_W)
            else:
                bench.w[addr - 0x40] = rules.to_signed(read_int(dut.host_wdata), 32)
        if not ack or error == inside:
            bench.error(f"write of {addr:#04x}: ack {ack}, error {error}")
        ack, error, _ = await bench.host_access(addr, False)
        if not ack or error == inside:
            bench.error(f"read of {addr:#04x}: ack {ack}, error {error}")
    await bench.check_coefficients("after the address sweep")
    bench.finish()


@cocotb.test()
async def test_delay_store(dut):
    """Writes at the store pointer and reads D entries back, for D at 64, 255 and between, before and
    after the pointer wraps; entries not written since reset read as zero."""
    bench = await started(dut)
    rng = bench.rng
    dut = bench.dut
    for index in range(700):
        delay = rng.choice([DELAY_MIN, DELAY_MAX, rng.randint(DELAY_MIN, DELAY_MAX)])
        dut.store_read.value = 1
        dut.store_delay.value = delay
        await RisingEdge(bench.clk)
        dut.store_read.value = 0
        await RisingEdge(bench.clk)
        expected = bench.store[(bench.store_ptr - delay) % STORE_SLOTS]
        seen = (s16(dut.store_y), s16(dut.store_x))
        if seen != expected:
            bench.error(f"store read {index} at D {delay}: {seen}, expected {expected}")
        value = (rng.randint(SAMPLE_MIN, SAMPLE_MAX), rng.randint(SAMPLE_MIN, SAMPLE_MAX))
        dut.store_write.value = 1
        dut.store_write_y.value = u16(value[0])
        dut.store_write_x.value = u16(value[1])
        bench.store[bench.store_ptr] = value
        bench.store_ptr = (bench.store_ptr + 1) % STORE_SLOTS
        await RisingEdge(bench.clk)
        dut.store_write.value = 0
    bench.finish()
