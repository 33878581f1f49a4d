import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import lns8
from valid_ready import (Handshake, Sink, Source, Throttle, bytes_to_int, cycle_watchdog, read_int, signed32,
                         watch_reset_transfers)

PERIOD_NS = 2
LANES = 16
MODE_PROJ = 0
MODE_SCORE = 1
IDLE_BOUND = 32  # cycles from an abort to idle
WATCHDOG = 200000


# OPERANDS
def random_byte(rng):
    pick = rng.random()
    sign = rng.randint(0, 1) << 7
    if pick < 0.12:
        return 0x40 | sign  # zero, either sign bit
    if pick < 0.27:
        return sign | rng.randint(48, 63)  # large, products saturate
    if pick < 0.35:
        return sign | (rng.randint(-63, -48) & 0x7F)  # small, products underflow
    return rng.randint(0, 255)


def random_slice(rng):
    return [random_byte(rng) for _ in range(LANES)]


def pack_meta(meta):
    return (
        (meta["head"] << 8)
        | (meta["slot"] << 4)
        | (meta["ok"] << 3)
        | (meta["own"] << 2)
        | (meta["block_last"] << 1)
        | meta["pass_last"]
    )


class MacBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.clk = dut.clk_i
        self.errors = []
        self.proj_expected = collections.deque()
        self.score_expected = collections.deque()
        self.proj_seen = 0
        self.score_seen = 0

        rng = self.rng
        self.cmd = Source(
            self.clk, PERIOD_NS, dut.cmd_valid, dut.cmd_ready,
            {"mode": dut.cmd_mode, "head": dut.cmd_head}, Throttle(rng), "cmd")
        self.wgt = Source(
            self.clk, PERIOD_NS, dut.wgt_valid, dut.wgt_ready,
            {"data": dut.wgt_data, "last": dut.wgt_last, "fin": dut.wgt_fin}, Throttle(rng), "wgt")
        self.act = Source(
            self.clk, PERIOD_NS, dut.act_valid, dut.act_ready,
            {"data": dut.act_data, "last": dut.act_last, "fin": dut.act_fin}, Throttle(rng), "act")
        self.key = Source(
            self.clk, PERIOD_NS, dut.key_valid, dut.key_ready,
            {
                "data": dut.key_data,
                "head": dut.key_head,
                "slot": dut.key_slot,
                "ok": dut.key_ok,
                "own": dut.key_own,
                "block_last": dut.key_block_last,
                "pass_last": dut.key_pass_last,
            },
            Throttle(rng), "key")
        self.proj = Sink(
            self.clk, PERIOD_NS, dut.proj_valid, dut.proj_ready,
            {"sum": dut.proj_sum, "code": dut.proj_code, "meta": dut.proj_meta, "fin": dut.proj_fin},
            Throttle(rng), "proj", self.on_proj)
        self.score = Sink(
            self.clk, PERIOD_NS, dut.score_valid, dut.score_ready,
            {
                "sum": dut.score_sum,
                "code": dut.score_code,
                "head": dut.score_head,
                "slot": dut.score_slot,
                "ok": dut.score_ok,
                "own": dut.score_own,
                "block_last": dut.score_block_last,
                "pass_last": dut.score_pass_last,
                "fin": dut.score_fin,
            },
            Throttle(rng), "score", self.on_score)
        self.wgt_fire = Handshake(self.clk, PERIOD_NS, dut.wgt_valid, dut.wgt_ready)
        self.act_fire = Handshake(self.clk, PERIOD_NS, dut.act_valid, dut.act_ready)
        self.key_fire = Handshake(self.clk, PERIOD_NS, dut.key_valid, dut.key_ready)
        self.active_cycles = []
        self.abort_cycles = set()
        self.q_bytes = [lns8.ZERO] * 64

    # SETUP
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(self.clk, PERIOD_NS, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_pulse.value = 0
        dut.q_vec_i.value = bytes_to_int(self.q_bytes)
        for handle in (dut.wgt_data, dut.act_data, dut.key_data):
            handle.value = 0
        for handle in (dut.cmd_mode, dut.cmd_head, dut.wgt_last, dut.wgt_fin, dut.act_last, dut.act_fin,
                       dut.key_head, dut.key_slot, dut.key_ok, dut.key_own, dut.key_block_last,
                       dut.key_pass_last):
            handle.value = 0
        for _ in range(4):
            await RisingEdge(self.clk)
        for unit in (self.cmd, self.wgt, self.act, self.key, self.proj, self.score,
                     self.wgt_fire, self.act_fire, self.key_fire):
            cocotb.start_soon(unit.run())
        cocotb.start_soon(self.watch_active())
        cocotb.start_soon(self.watch_reset())
        cocotb.start_soon(cycle_watchdog(self.clk, WATCHDOG))
        await RisingEdge(self.clk)
        dut.rst_ni.value = 1
        await RisingEdge(self.clk)

    async def watch_reset(self):
        """Flags any transfer on a unit port after the first cycle of reset."""
        dut = self.dut
        streams = (
            ("cmd", dut.cmd_valid, dut.cmd_ready),
            ("wgt", dut.wgt_valid, dut.wgt_ready),
            ("act", dut.act_valid, dut.act_ready),
            ("key", dut.key_valid, dut.key_ready),
            ("proj", dut.proj_valid, dut.proj_ready),
            ("score", dut.score_valid, dut.score_ready),
        )
        await watch_reset_transfers(self.clk, dut.rst_ni, streams, self.error, self.proj.cycle)

    async def watch_active(self):
        while True:
            await RisingEdge(self.clk)
            if read_int(self.dut.active_o):
                self.active_cycles.append(self.proj.cycle())

    def throttle_all(self, stall, max_run=8):
        for unit in (self.cmd, self.wgt, self.act, self.key, self.proj, self.score):
            unit.throttle.set(stall, max_run)

    def set_q(self, q_bytes):
        self.q_bytes = list(q_bytes)
        self.dut.q_vec_i.value = bytes_to_int(self.q_bytes)

    # COMMANDS
    def proj_command(self, rows, beats, repeat_b=False):
        rng = self.rng
        self.cmd.put({"mode": MODE_PROJ, "head": rng.randint(0, 3)})
        shared_b = [random_slice(rng) for _ in range(beats)]
        for row in range(rows):
            a_slices = [random_slice(rng) for _ in range(beats)]
            b_slices = shared_b if repeat_b else [random_slice(rng) for _ in range(beats)]
            for beat in range(beats):
                last = int(beat == beats - 1)
                fin = int(last and row == rows - 1)
                self.wgt.put({"data": bytes_to_int(a_slices[beat]), "last": last, "fin": fin})
                self.act.put({"data": bytes_to_int(b_slices[beat]), "last": last, "fin": fin})
            a_bytes = [b for s in a_slices for b in s]
            b_bytes = [b for s in b_slices for b in s]
            total = lns8.dot(a_bytes, b_bytes)
            self.proj_expected.append(
                {"sum": total, "code": lns8.from_lin(total), "meta": 0, "fin": int(row == rows - 1)})

    def score_command(self, head, entries, ok_rate=0.8):
        rng = self.rng
        self.cmd.put({"mode": MODE_SCORE, "head": head})
        q_slice = self.q_bytes[16 * head:16 * head + 16]
        for index in range(entries):
            last = index == entries - 1
            data = random_slice(rng)
            meta = {
                "head": head,
                "slot": rng.randint(0, 15),
                "ok": 1 if last else int(rng.random() < ok_rate),
                "own": int(last),
                "block_last": 1 if last else int(rng.random() < 0.1),
                "pass_last": int(last),
            }
            self.key.put({"data": bytes_to_int(data), **meta})
            total = lns8.dot(q_slice, data)
            self.score_expected.append(
                {"sum": total, "code": lns8.from_lin(total), "meta": pack_meta(meta), "fin": int(last)})

    # CHECKS
    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def on_proj(self, beat):
        self.proj_seen += 1
        if not self.proj_expected:
            self.error(f"cycle {beat['cycle']}: projection result with none expected: {beat}")
            return
        want = self.proj_expected.popleft()
        seen = {"sum": signed32(beat["sum"]), "code": beat["code"], "meta": beat["meta"], "fin": beat["fin"]}
        if seen != want:
            self.error(f"cycle {beat['cycle']}: projection result {self.proj_seen}: expected {want}, seen {seen}")

    def on_score(self, beat):
        self.score_seen += 1
        if not self.score_expected:
            self.error(f"cycle {beat['cycle']}: score result with none expected: {beat}")
            return
        want = self.score_expected.popleft()
        meta = pack_meta(beat)
        seen = {"sum": signed32(beat["sum"]), "code": beat["code"], "meta": meta, "fin": beat["fin"]}
        if seen != want:
            self.error(f"cycle {beat['cycle']}: score result {self.score_seen}: expected {want}, seen {seen}")

    async def drain(self, limit=20000):
        """Waits until every operand is taken and every expected result seen."""
        for _ in range(limit):
            if not (self.cmd.pending() or self.wgt.pending() or self.act.pending() or self.key.pending()
                    or self.proj_expected or self.score_expected):
                break
            await RisingEdge(self.clk)
        else:
            raise AssertionError(
                f"watchdog: after {limit} cycles {len(self.proj_expected)} projection and "
                f"{len(self.score_expected)} score results are missing, operands left "
                f"cmd {self.cmd.pending()} wgt {self.wgt.pending()} act {self.act.pending()} "
                f"key {self.key.pending()}")
        for _ in range(16):
            await RisingEdge(self.clk)

    async def wait_idle(self, limit):
        for count in range(limit):
            if read_int(self.dut.idle):
                return count
            await RisingEdge(self.clk)
        raise AssertionError(f"idle not asserted within {limit} cycles")

    def pair_cycles(self):
        wgt = set(self.wgt_fire.cycles)
        act = set(self.act_fire.cycles)
        if wgt != act:
            only = sorted(wgt ^ act)[:5]
            self.error(f"weight and activation slices taken in different cycles, first at {only}")
        return sorted(wgt | set(self.key_fire.cycles))

    def check_active(self):
        """active_o must follow the operand pairs by a fixed delay of 0 to 2 cycles.

        A pair taken in the abort cycle may or may not count, because the unit drops it.
        """
        pairs = self.pair_cycles()
        optional = {p for p in pairs if p in self.abort_cycles}
        active = set(self.active_cycles)
        for delay in range(3):
            required = {p + delay for p in pairs if p not in optional}
            allowed = required | {p + delay for p in optional}
            if required <= active <= allowed:
                self.dut._log.info("active_o follows the %d operand pairs %d cycles later", len(pairs), delay)
                return
        self.error(f"active_o high in {len(active)} cycles does not follow the {len(pairs)} operand pairs "
                   f"at a fixed delay of 0 to 2 cycles")

    async def finish(self):
        await self.drain()
        await self.wait_idle(IDLE_BOUND)
        self.check_active()
        self.dut._log.info("projection results %d, score results %d", self.proj_seen, self.score_seen)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def random_q(rng):
    return [random_byte(rng) for _ in range(64)]


# TESTS
@cocotb.test()
async def test_proj_random(dut):
    """Projection commands of 4- and 8-beat dot products with stalls on every handshake."""
    bench = MacBench(dut, 101)
    await bench.start()
    bench.throttle_all(0.3)
    for _ in range(24):
        bench.proj_command(bench.rng.randint(1, 9), bench.rng.choice((4, 8)), repeat_b=bench.rng.random() < 0.5)
    await bench.finish()


@cocotb.test()
async def test_score_random(dut):
    """Score passes over tagged keys, several heads, stalls on every handshake."""
    bench = MacBench(dut, 202)
    await bench.start()
    bench.throttle_all(0.3)
    for _ in range(4):
        bench.set_q(random_q(bench.rng))
        for head in range(4):
            bench.score_command(head, bench.rng.randint(1, 129))
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_mixed(dut):
    """Projection and score commands interleaved, stalls on every handshake."""
    bench = MacBench(dut, 303)
    await bench.start()
    for group in range(6):
        bench.throttle_all(bench.rng.choice((0.0, 0.2, 0.5)), bench.rng.choice((2, 8, 24)))
        bench.set_q(random_q(bench.rng))
        for _ in range(8):
            if bench.rng.random() < 0.5:
                bench.proj_command(bench.rng.randint(1, 6), bench.rng.choice((4, 8)))
            else:
                bench.score_command(bench.rng.randint(0, 3), bench.rng.randint(1, 40))
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_output_stall(dut):
    """Long stalls on the result streams only, inputs always valid."""
    bench = MacBench(dut, 404)
    await bench.start()
    for unit in (bench.proj, bench.score):
        unit.throttle.set(0.6, 40)
    bench.set_q(random_q(bench.rng))
    for _ in range(6):
        bench.proj_command(8, 4)
        bench.score_command(bench.rng.randint(0, 3), 33)
        bench.proj_command(4, 8)
    await bench.finish()


@cocotb.test()
async def test_corner_operands(dut):
    """Directed operands: all zero, zero with the sign bit, saturating products, every sign."""
    bench = MacBench(dut, 505)
    await bench.start()
    patterns = [
        [0x40] * 16,
        [0xC0] * 16,
        [0x3F] * 16,
        [0xBF] * 16,
        [0x3F, 0xBF] * 8,
        [0xC1] * 16,
        [0x00, 0x80] * 8,
        [0x01] * 16,
    ]
    bench.cmd.put({"mode": MODE_PROJ, "head": 0})
    rows = 0
    total_rows = len(patterns) * len(patterns)
    for a in patterns:
        for b in patterns:
            rows += 1
            fin = int(rows == total_rows)
            for beat in range(8):
                last = int(beat == 7)
                bench.wgt.put({"data": bytes_to_int(a), "last": last, "fin": fin and last})
                bench.act.put({"data": bytes_to_int(b), "last": last, "fin": fin and last})
            total = lns8.dot(a * 8, b * 8)
            bench.proj_expected.append({"sum": total, "code": lns8.from_lin(total), "meta": 0, "fin": fin})
    await bench.finish()


@cocotb.test()
async def test_no_bubble(dut):
    """Back-to-back dot products take one operand pair every cycle when nothing stalls."""
    bench = MacBench(dut, 606)
    await bench.start()
    bench.throttle_all(0.0)
    bench.set_q(random_q(bench.rng))
    runs = []
    for rows, beats in ((16, 4), (16, 8), (64, 4)):
        start = len(bench.act_fire.cycles)
        bench.proj_command(rows, beats)
        await bench.drain()
        cycles = bench.act_fire.cycles[start:]
        runs.append(("projection", rows, beats, cycles))
    for head in range(4):
        start = len(bench.key_fire.cycles)
        bench.score_command(head, 129)
        await bench.drain()
        runs.append(("score", 1, 129, bench.key_fire.cycles[start:]))
    for kind, rows, beats, cycles in runs:
        span = cycles[-1] - cycles[0] + 1
        dut._log.info("%s %d x %d beats: %d pairs in %d cycles", kind, rows, beats, len(cycles), span)
        if span != len(cycles):
            bench.error(f"{kind} command of {rows} x {beats} beats took {span} cycles for {len(cycles)} pairs")

    # commands queued back to back: gaps between commands are measured, not required
    start = len(bench.act_fire.cycles) + len(bench.key_fire.cycles)
    for _ in range(3):
        bench.proj_command(8, 4)
        bench.proj_command(8, 8)
        bench.score_command(bench.rng.randint(0, 3), 17)
    await bench.drain()
    pairs = sorted(bench.act_fire.cycles + bench.key_fire.cycles)[start:]
    dut._log.info("9 queued commands: %d pairs in %d cycles", len(pairs), pairs[-1] - pairs[0] + 1)
    await bench.finish()


@cocotb.test()
async def test_abort(dut):
    """Abort in mid-stream, then normal operation."""
    bench = MacBench(dut, 707)
    await bench.start()
    rng = bench.rng
    bench.set_q(random_q(rng))
    for trial in range(6):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        if trial % 2:
            bench.score_command(rng.randint(0, 3), 129)
        else:
            bench.proj_command(32, rng.choice((4, 8)))
        bench.proj_command(4, 4)
        for _ in range(rng.randint(5, 120)):
            await RisingEdge(bench.clk)
        while read_int(dut.cmd_valid):
            await RisingEdge(bench.clk)

        # abort: every source drops its beats after the abort cycle
        dut.abort_pulse.value = 1
        await RisingEdge(bench.clk)
        dut.abort_pulse.value = 0
        abort_cycle = bench.proj.cycle()
        bench.abort_cycles.add(abort_cycle)
        for unit in (bench.cmd, bench.wgt, bench.act, bench.key):
            unit.flush()
        cycles = await bench.wait_idle(IDLE_BOUND)
        dut._log.info("abort %d: idle %d cycles after the abort", trial, cycles)
        for _ in range(8):
            await RisingEdge(bench.clk)
        late = [b for b in bench.proj.beats + bench.score.beats if b["cycle"] > abort_cycle]
        if late:
            bench.error(f"abort {trial}: {len(late)} results after the abort, first at cycle {late[0]['cycle']}")

        # results of the aborted commands are dropped
        bench.proj_expected.clear()
        bench.score_expected.clear()

        # normal operation afterwards
        bench.throttle_all(0.2)
        bench.proj_command(6, 4)
        bench.score_command(rng.randint(0, 3), 20)
        bench.proj_command(3, 8)
        await bench.drain()
    await bench.finish()


async def reset_trials(bench, offer_in_reset):
    dut = bench.dut
    rng = bench.rng
    bench.set_q(random_q(rng))
    for trial in range(4):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        bench.proj_command(16, rng.choice((4, 8)))
        bench.score_command(rng.randint(0, 3), 64)
        for _ in range(rng.randint(10, 150)):
            await RisingEdge(bench.clk)

        dut.rst_ni.value = 0
        await RisingEdge(bench.clk)
        bench.abort_cycles.add(bench.proj.cycle())
        for unit in (bench.cmd, bench.wgt, bench.act, bench.key):
            unit.flush()
        await RisingEdge(bench.clk)
        bench.proj_expected.clear()
        bench.score_expected.clear()
        bench.throttle_all(0.0)
        if not offer_in_reset:
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1

        # the next commands are offered from this cycle on
        if trial % 2:
            bench.score_command(rng.randint(0, 3), 20)
            bench.proj_command(4, 4)
        else:
            bench.proj_command(4, 8)
            bench.score_command(rng.randint(0, 3), 20)
        for unit in (bench.cmd, bench.wgt, bench.act, bench.key):
            unit.offer_now()
        if offer_in_reset:
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Reset in mid-traffic, then a command and its operands offered in the first cycle after reset."""
    bench = MacBench(dut, 808)
    await bench.start()
    await reset_trials(bench, offer_in_reset=False)


@cocotb.test()
async def test_reset_offer_during_reset(dut):
    """Reset in mid-traffic with the next command offered while reset is held: nothing may be taken in reset."""
    bench = MacBench(dut, 909)
    await bench.start()
    await reset_trials(bench, offer_in_reset=True)


@cocotb.test()
async def test_soak(dut):
    """Long random mix of commands with stall patterns changing between groups."""
    bench = MacBench(dut, 1001)
    await bench.start()
    rng = bench.rng
    for group in range(20):
        bench.set_q(random_q(rng))
        for unit in (bench.cmd, bench.wgt, bench.act, bench.key, bench.proj, bench.score):
            unit.throttle.set(rng.choice((0.0, 0.1, 0.3, 0.6)), rng.choice((1, 4, 16)))
        for _ in range(rng.randint(4, 12)):
            if rng.random() < 0.6:
                bench.proj_command(rng.randint(1, 16), rng.choice((4, 8)), repeat_b=rng.random() < 0.5)
            else:
                bench.score_command(rng.randint(0, 3), rng.randint(1, 129), ok_rate=rng.random())
        await bench.drain()
    await bench.finish()


@cocotb.test()
async def test_idle_tracks_work(dut):
    """idle stays low while a dot product has taken its last operand and its result is not yet out."""
    bench = MacBench(dut, 1003)
    await bench.start()
    rng = bench.rng
    counts = {"ends": 0}

    def on_act(beat):
        counts["ends"] += beat["last"]

    def on_key(beat):
        counts["ends"] += 1

    bench.act.on_accept = on_act
    bench.key.on_accept = on_key
    violations = []

    async def watch():
        while True:
            await RisingEdge(bench.clk)
            pending = counts["ends"] - len(bench.proj.beats) - len(bench.score.beats)
            if pending > 0 and read_int(dut.idle):
                violations.append(bench.proj.cycle())

    cocotb.start_soon(watch())
    for group in range(6):
        bench.set_q(random_q(rng))
        bench.throttle_all(rng.choice((0.0, 0.3)))
        for unit in (bench.proj, bench.score):
            unit.throttle.set(rng.choice((0.3, 0.7)), 20)
        for _ in range(6):
            if rng.random() < 0.5:
                bench.proj_command(rng.randint(1, 8), rng.choice((4, 8)))
            else:
                bench.score_command(rng.randint(0, 3), rng.randint(1, 40))
        await bench.drain()
    if violations:
        bench.error(f"idle high in {len(violations)} cycles with results in flight, first at cycle {violations[0]}")
    await bench.finish()


@cocotb.test()
async def test_no_bubble_across_commands(dut):
    """Queued commands follow each other with no idle cycle between their operand streams."""
    bench = MacBench(dut, 1006)
    await bench.start()
    bench.throttle_all(0.0)
    bench.set_q(random_q(bench.rng))
    for _ in range(3):
        bench.proj_command(64, 4)
        bench.proj_command(64, 4)
        bench.proj_command(64, 4)
        for head in range(4):
            bench.score_command(head, 129)
        bench.proj_command(16, 8)
    await bench.drain()
    pairs = sorted(bench.act_fire.cycles + bench.key_fire.cycles)
    span = pairs[-1] - pairs[0] + 1
    dut._log.info("%d operand pairs in %d cycles", len(pairs), span)
    if span != len(pairs):
        bench.error(f"{len(pairs)} operand pairs took {span} cycles")
    await bench.finish()
