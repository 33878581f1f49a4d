import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import lns8
from valid_ready import (Sink, Source, Throttle, bytes_to_int, cycle_watchdog, int_to_bytes, read_int,
                         watch_reset_transfers)

PERIOD_NS = 2
IDLE_BOUND = 64  # cycles from an abort to idle
WATCHDOG = 400000
ACC_MASK = (1 << 32) - 1


# STIMULUS
def random_value(rng, large=False):
    if large:
        return [rng.choice((0x30, 0x38, 0x3F, 0xB8, 0xBF)) for _ in range(16)]
    values = []
    for _ in range(16):
        pick = rng.random()
        if pick < 0.1:
            values.append(0x40 | (rng.randint(0, 1) << 7))
        elif pick < 0.2:
            values.append((rng.randint(0, 1) << 7) | rng.randint(48, 63))
        else:
            values.append(rng.randint(0, 255))
    return values


class Entry:
    def __init__(self, slot, score, key_ok, value, value_ok, own=False):
        self.slot = slot
        self.score = score
        self.key_ok = key_ok
        self.value = value
        self.value_ok = value_ok
        self.own = own


def score_maker(rng):
    """Scores of one pass: a centre and a spread, some passes with ties."""
    centre = rng.randint(-(1 << 27), 1 << 27)
    spread = rng.choice((0, 1 << 14, 1 << 17, 1 << 18, 1 << 20, 1 << 22, 1 << 25))

    def make():
        return max(lns8.ACC_MIN, min(lns8.ACC_MAX, centre + rng.randint(-4 * spread, spread)))

    return make


def page_blocks(rng, ue_rate=0.05):
    """Blocks as the cache plays them: closed pages oldest first, then the ping with the own slot."""
    score = score_maker(rng)
    blocks = []
    closed = rng.randint(0, 7)
    ping = rng.random() < 0.85
    density = rng.choice((0.1, 0.5, 0.9, 1.0))
    for page in range(closed + int(ping)):
        valid = [rng.random() < density for _ in range(16)]
        if page < closed and not any(valid):
            valid[rng.randint(0, 15)] = True
        block = []
        for line in range(8):
            if not (valid[2 * line] or valid[2 * line + 1]):
                continue
            for slot in (2 * line, 2 * line + 1):
                key_ok = valid[slot] and rng.random() >= ue_rate
                value_ok = valid[slot] and rng.random() >= ue_rate
                block.append(Entry(slot, score(), key_ok, random_value(rng), value_ok))
        if block:
            blocks.append(block)
    own = Entry(rng.randint(0, 15), score(), True, random_value(rng), True, own=True)
    if ping and blocks:
        blocks[-1].append(own)
    else:
        blocks.append([own])
    return blocks


def random_blocks(rng):
    """Blocks of 1 to 17 entries with random ok flags; the own slot closes the last one."""
    score = score_maker(rng)
    count = rng.randint(1, 8)
    blocks = []
    for index in range(count):
        size = rng.randint(1, 17 if index == count - 1 else 16)
        block = [
            Entry(slot % 16, score(), rng.random() < 0.8, random_value(rng), rng.random() < 0.8)
            for slot in range(size)
        ]
        blocks.append(block)
    last = blocks[-1][-1]
    last.key_ok = last.value_ok = True
    last.own = True
    return blocks


def expected_output(blocks):
    model_blocks = [[(e.score, e.key_ok, e.value, e.value_ok) for e in block] for block in blocks]
    return lns8.attend(model_blocks)


class SmaxBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clk = dut.clk_i
        self.errors = []
        self.expected = collections.deque()
        self.seen = 0
        self.abort_cycles = set()
        rng = self.rng
        self.score = Source(
            self.clk, PERIOD_NS, dut.score_valid, dut.score_ready,
            {
                "sum": dut.score_sum, "code": dut.score_code, "head": dut.score_head,
                "slot": dut.score_slot, "ok": dut.score_ok, "own": dut.score_own,
                "block_last": dut.score_block_last, "pass_last": dut.score_pass_last,
                "fin": dut.score_fin,
            },
            Throttle(rng), "score")
        self.value = Source(
            self.clk, PERIOD_NS, dut.value_valid, dut.value_ready,
            {
                "data": dut.value_data, "head": dut.value_head, "slot": dut.value_slot,
                "ok": dut.value_ok, "own": dut.value_own, "block_last": dut.value_block_last,
                "pass_last": dut.value_pass_last,
            },
            Throttle(rng), "value")
        self.ovec = Sink(
            self.clk, PERIOD_NS, dut.ovec_valid, dut.ovec_ready,
            {"head": dut.ovec_head, "data": dut.ovec_data}, Throttle(rng), "ovec", self.on_ovec)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(self.clk, PERIOD_NS, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_pulse.value = 0
        for handle in (dut.score_sum, dut.score_code, dut.score_head, dut.score_slot, dut.score_ok,
                       dut.score_own, dut.score_block_last, dut.score_pass_last, dut.score_fin,
                       dut.value_data, dut.value_head, dut.value_slot, dut.value_ok, dut.value_own,
                       dut.value_block_last, dut.value_pass_last):
            handle.value = 0
        for _ in range(4):
            await RisingEdge(self.clk)
        for unit in (self.score, self.value, self.ovec):
            cocotb.start_soon(unit.run())
        cocotb.start_soon(self.watch_reset())
        cocotb.start_soon(cycle_watchdog(self.clk, WATCHDOG))
        await RisingEdge(self.clk)
        dut.rst_ni.value = 1
        await RisingEdge(self.clk)

    async def watch_reset(self):
        """Flags any transfer on a unit port after the first cycle of reset."""
        dut = self.dut
        streams = (
            ("score", dut.score_valid, dut.score_ready),
            ("value", dut.value_valid, dut.value_ready),
            ("ovec", dut.ovec_valid, dut.ovec_ready),
        )
        await watch_reset_transfers(self.clk, dut.rst_ni, streams, self.error, self.ovec.cycle)

    def throttle_all(self, stall, max_run=8):
        for unit in (self.score, self.value, self.ovec):
            unit.throttle.set(stall, max_run)

    # PASSES
    def head_pass(self, head, blocks):
        for b, block in enumerate(blocks):
            for e, entry in enumerate(block):
                block_last = int(e == len(block) - 1)
                pass_last = int(block_last and b == len(blocks) - 1)
                meta = {"head": head, "slot": entry.slot, "own": int(entry.own),
                        "block_last": block_last, "pass_last": pass_last}
                total = entry.score & ACC_MASK
                self.score.put({"sum": total, "code": lns8.from_lin(entry.score), "ok": int(entry.key_ok),
                                "fin": pass_last, **meta})
                self.value.put({"data": bytes_to_int(entry.value), "ok": int(entry.value_ok), **meta})
        self.expected.append({"head": head, "data": expected_output(blocks), "blocks": blocks})

    # CHECKS
    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def on_ovec(self, beat):
        self.seen += 1
        if not self.expected:
            self.error(f"cycle {beat['cycle']}: output with none expected: head {beat['head']}")
            return
        want = self.expected.popleft()
        data = int_to_bytes(beat["data"], 16)
        if beat["head"] != want["head"] or data != want["data"]:
            sizes = [len(block) for block in want["blocks"]]
            self.error(
                f"cycle {beat['cycle']}: output {self.seen} (blocks of {sizes} entries): expected head "
                f"{want['head']} {[hex(v) for v in want['data']]}, seen head {beat['head']} "
                f"{[hex(v) for v in data]}")

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not (self.score.pending() or self.value.pending() or self.expected):
                break
            await RisingEdge(self.clk)
        else:
            raise AssertionError(
                f"watchdog: after {limit} cycles {len(self.expected)} outputs are missing, "
                f"{self.score.pending()} scores and {self.value.pending()} values not taken")
        for _ in range(16):
            await RisingEdge(self.clk)

    async def wait_idle(self, limit):
        for count in range(limit):
            if read_int(self.dut.idle):
                return count
            await RisingEdge(self.clk)
        raise AssertionError(f"idle not asserted within {limit} cycles")

    async def finish(self):
        await self.drain()
        await self.wait_idle(IDLE_BOUND)
        self.dut._log.info("outputs checked: %d", self.seen)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


# TESTS
@cocotb.test()
async def test_pages(dut):
    """Passes shaped as the cache plays them, four heads back to back, stalls on every handshake."""
    bench = SmaxBench(dut, 11)
    await bench.start()
    bench.throttle_all(0.3)
    for layer in range(6):
        for head in range(4):
            bench.head_pass(head, page_blocks(bench.rng))
    await bench.finish()


@cocotb.test()
async def test_random_blocks(dut):
    """Blocks of 1 to 17 entries with random ok flags and stalls."""
    bench = SmaxBench(dut, 22)
    await bench.start()
    for group in range(8):
        bench.throttle_all(bench.rng.choice((0.0, 0.2, 0.5)), bench.rng.choice((2, 8, 30)))
        for _ in range(4):
            bench.head_pass(bench.rng.randint(0, 3), random_blocks(bench.rng))
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_value_delay(dut):
    """Values held back for long runs while scores flow freely."""
    bench = SmaxBench(dut, 33)
    await bench.start()
    bench.value.throttle.set(0.7, 40)
    for layer in range(3):
        for head in range(4):
            bench.head_pass(head, page_blocks(bench.rng))
    await bench.drain()
    bench.value.throttle.set(0.0)
    bench.score.throttle.set(0.7, 40)
    bench.ovec.throttle.set(0.5, 60)
    for head in range(4):
        bench.head_pass(head, page_blocks(bench.rng))
    await bench.finish()


@cocotb.test()
async def test_equal_scores_large_values(dut):
    """Identical scores over full windows with large values: the sum must not saturate before the division."""
    bench = SmaxBench(dut, 44)
    await bench.start()
    rng = bench.rng
    for value_code in (0x10, 0x38, 0x3F, 0xB8):
        for score in (0, 1 << 26, -(1 << 26), 123456789):
            blocks = []
            for page in range(8):
                blocks.append([Entry(slot, score, True, [value_code] * 16, True) for slot in range(16)])
            blocks[-1].append(Entry(rng.randint(0, 15), score, True, [value_code] * 16, True, own=True))
            bench.head_pass(rng.randint(0, 3), blocks)
    for head in range(4):
        blocks = page_blocks(rng, ue_rate=0.0)
        tie = blocks[0][0].score
        for block in blocks:
            for entry in block:
                entry.score = tie
                entry.value = random_value(rng, large=True)
        bench.head_pass(head, blocks)
    await bench.finish()


@cocotb.test()
async def test_masked(dut):
    """Every entry but the own slot masked, and keys ok with every value masked."""
    bench = SmaxBench(dut, 55)
    await bench.start()
    bench.throttle_all(0.2)
    rng = bench.rng
    for trial in range(8):
        blocks = page_blocks(rng)
        for block in blocks:
            for entry in block:
                if entry.own:
                    continue
                if trial % 2:
                    entry.key_ok = False
                    entry.value_ok = False
                else:
                    entry.key_ok = True
                    entry.value_ok = False
                    entry.score += 1 << 24  # a masked value with the highest score
        bench.head_pass(trial % 4, blocks)
    # leading blocks with no key decoded, so the first maximum comes late
    for trial in range(4):
        blocks = page_blocks(rng)
        for block in blocks[:-1][:2]:
            for entry in block:
                entry.key_ok = False
        bench.head_pass(trial, blocks)
    # the own slot alone
    for head in range(4):
        bench.head_pass(head, [[Entry(3, rng.randint(-(1 << 28), 1 << 28), True, random_value(rng), True, True)]])
    await bench.finish()


@cocotb.test()
async def test_rising_peak(dut):
    """Each block raises the running maximum, by small and by large steps, so the sums are rescaled."""
    bench = SmaxBench(dut, 66)
    await bench.start()
    bench.throttle_all(0.2)
    rng = bench.rng
    for trial in range(12):
        step = rng.choice((1 << 18, 3 << 18, 1 << 21, 40 << 18, 1 << 27))
        base = rng.randint(-(1 << 28), 0)
        blocks = []
        for page in range(rng.randint(2, 8)):
            size = rng.randint(1, 16)
            blocks.append([Entry(s, base + page * step + rng.randint(-(1 << 18), 1 << 18), True,
                                 random_value(rng), rng.random() < 0.9) for s in range(size)])
        blocks[-1].append(Entry(0, base, True, random_value(rng), True, own=True))
        bench.head_pass(trial % 4, blocks)
    await bench.finish()


@cocotb.test()
async def test_abort(dut):
    """Abort in mid-pass, then normal passes."""
    bench = SmaxBench(dut, 77)
    await bench.start()
    rng = bench.rng
    for trial in range(6):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        for head in range(4):
            bench.head_pass(head, page_blocks(rng))
        for _ in range(rng.randint(5, 300)):
            await RisingEdge(bench.clk)
        dut.abort_pulse.value = 1
        await RisingEdge(bench.clk)
        dut.abort_pulse.value = 0
        abort_cycle = bench.ovec.cycle()
        for unit in (bench.score, bench.value):
            unit.flush()
        cycles = await bench.wait_idle(IDLE_BOUND)
        dut._log.info("abort %d: idle %d cycles after the abort", trial, cycles)
        for _ in range(8):
            await RisingEdge(bench.clk)
        late = [b for b in bench.ovec.beats if b["cycle"] > abort_cycle]
        if late:
            bench.error(f"abort {trial}: {len(late)} outputs after the abort, first at cycle {late[0]['cycle']}")
        bench.expected.clear()

        bench.throttle_all(0.2)
        for head in range(4):
            bench.head_pass(head, page_blocks(rng))
        await bench.drain()
    await bench.finish()


async def reset_trials(bench, offer_in_reset):
    dut = bench.dut
    rng = bench.rng
    for trial in range(4):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        for head in range(4):
            bench.head_pass(head, page_blocks(rng))
        for _ in range(rng.randint(10, 300)):
            await RisingEdge(bench.clk)
        dut.rst_ni.value = 0
        await RisingEdge(bench.clk)
        for unit in (bench.score, bench.value):
            unit.flush()
        await RisingEdge(bench.clk)
        bench.expected.clear()
        bench.throttle_all(0.0)
        if not offer_in_reset:
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1
        for head in range(2):
            bench.head_pass(head, page_blocks(rng))
        for unit in (bench.score, bench.value):
            unit.offer_now()
        if offer_in_reset:
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Reset in mid-pass, then scores and values offered in the first cycle after reset."""
    bench = SmaxBench(dut, 88)
    await bench.start()
    await reset_trials(bench, offer_in_reset=False)


@cocotb.test()
async def test_reset_offer_during_reset(dut):
    """Reset in mid-pass with the next pass offered while reset is held: nothing may be taken in reset."""
    bench = SmaxBench(dut, 99)
    await bench.start()
    await reset_trials(bench, offer_in_reset=True)


@cocotb.test()
async def test_soak(dut):
    """Many layers of four heads with stall patterns changing between layers."""
    bench = SmaxBench(dut, 1002)
    await bench.start()
    rng = bench.rng
    for layer in range(16):
        for unit in (bench.score, bench.value, bench.ovec):
            unit.throttle.set(rng.choice((0.0, 0.1, 0.3, 0.6)), rng.choice((1, 4, 16, 40)))
        for head in range(4):
            blocks = page_blocks(rng, ue_rate=rng.choice((0.0, 0.05, 0.3))) if rng.random() < 0.7 \
                else random_blocks(rng)
            bench.head_pass(head, blocks)
        if rng.random() < 0.3:
            await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_idle_tracks_work(dut):
    """idle stays low while a pass has taken its last score or value and its output is not yet taken."""
    bench = SmaxBench(dut, 1004)
    await bench.start()
    rng = bench.rng
    counts = {"score_passes": 0, "value_passes": 0}

    def on_score(beat):
        counts["score_passes"] += beat["pass_last"]

    def on_value(beat):
        counts["value_passes"] += beat["pass_last"]

    bench.score.on_accept = on_score
    bench.value.on_accept = on_value
    violations = []

    async def watch():
        while True:
            await RisingEdge(bench.clk)
            done = len(bench.ovec.beats)
            in_flight = counts["score_passes"] > done or counts["value_passes"] > done
            if in_flight and read_int(dut.idle):
                violations.append(bench.ovec.cycle())

    cocotb.start_soon(watch())
    for layer in range(6):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        bench.ovec.throttle.set(rng.choice((0.3, 0.8)), 40)
        for head in range(4):
            bench.head_pass(head, page_blocks(rng))
        await bench.drain()
    if violations:
        bench.error(f"idle high in {len(violations)} cycles with a pass in flight, first at cycle {violations[0]}")
    await bench.finish()


@cocotb.test()
async def test_score_rate(dut):
    """With no stalls the unit takes about one score per cycle, across blocks and head boundaries."""
    bench = SmaxBench(dut, 1005)
    await bench.start()
    rng = bench.rng
    worst = 0.0
    for layer in range(4):
        start = len(bench.score.accepted)
        total = 0
        positions = []
        for head in range(4):
            blocks = page_blocks(rng)
            total += sum(len(block) for block in blocks)
            for b, block in enumerate(blocks):
                for e in range(len(block)):
                    where = "first of a head" if b == 0 and e == 0 else "first of a block" if e == 0 else "in a block"
                    positions.append(f"head {head}, block {b} of {len(blocks)} ({len(block)} entries), {where}")
            bench.head_pass(head, blocks)
        await bench.drain()
        cycles = bench.score.accepted[start:]
        span = cycles[-1] - cycles[0] + 1
        worst = max(worst, span / total)
        dut._log.info("layer %d: %d scores taken in %d cycles", layer, total, span)
        for index in range(1, len(cycles)):
            if cycles[index] - cycles[index - 1] > 1:
                dut._log.info("  %d idle cycles before score %d (%s)", cycles[index] - cycles[index - 1] - 1,
                              index, positions[index])
    await bench.finish()
    assert worst <= 1.1, f"scores taken at {worst:.2f} cycles each"


@cocotb.test()
async def test_score_rate_full_window(dut):
    """Full windows (seven closed pages and the ping, 129 entries a head): one score per cycle."""
    bench = SmaxBench(dut, 1007)
    await bench.start()
    rng = bench.rng
    score = score_maker(rng)
    start = len(bench.score.accepted)
    for layer in range(2):
        for head in range(4):
            blocks = [[Entry(s, score(), True, random_value(rng), True) for s in range(16)] for _ in range(8)]
            blocks[-1].append(Entry(rng.randint(0, 15), score(), True, random_value(rng), True, own=True))
            bench.head_pass(head, blocks)
    await bench.drain()
    cycles = bench.score.accepted[start:]
    span = cycles[-1] - cycles[0] + 1
    dut._log.info("%d scores taken in %d cycles", len(cycles), span)
    await bench.finish()
    assert span <= len(cycles) + 8, f"{len(cycles)} scores took {span} cycles"


@cocotb.test()
async def test_short_blocks(dut):
    """Blocks of one and two entries back to back under rising peaks: block ends stay three cycles apart."""
    bench = SmaxBench(dut, 1009)
    await bench.start()
    rng = bench.rng
    start = len(bench.value.accepted)
    ends = []
    for round_index in range(6):
        for head in range(4):
            base = rng.randint(-(1 << 27), 0)
            step = rng.choice((1 << 18, 1 << 19, 1 << 22, 1 << 24))
            blocks = []
            for index in range(rng.randint(3, 12)):
                size = rng.choice((1, 1, 2))
                scores = [base + index * step + rng.randint(0, 1 << 17) for _ in range(size)]
                blocks.append([Entry(slot, s, rng.random() < 0.9, random_value(rng), rng.random() < 0.9)
                               for slot, s in enumerate(scores)])
            blocks[-1][-1].key_ok = blocks[-1][-1].value_ok = True
            blocks[-1][-1].own = True
            for block in blocks:
                ends.extend([False] * (len(block) - 1) + [True])
            bench.head_pass(head, blocks)
    await bench.drain()
    cycles = bench.value.accepted[start:]
    end_cycles = [cycle for cycle, end in zip(cycles, ends) if end]
    gaps = [later - earlier for earlier, later in zip(end_cycles, end_cycles[1:])]
    dut._log.info("%d values in %d blocks taken in %d cycles, closest block ends %d cycles apart",
                  len(cycles), len(end_cycles), cycles[-1] - cycles[0] + 1, min(gaps))
    await bench.finish()
    assert min(gaps) >= 3, f"block ends taken {min(gaps)} cycles apart"
    assert cycles[-1] - cycles[0] + 1 <= 3 * len(end_cycles) + 8, "values held longer than the merge needs"
