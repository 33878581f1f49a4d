import collections
import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

import lntl_model
from lntl_model import KvCache, kv_location
from valid_ready import Sink, Source, Throttle, read_int

PERIOD_NS = 2
OP_BEGIN, OP_PASS, OP_COMMIT, OP_SKIP = range(4)
LAYERS = 4
BANKS = 5
BANK_ROWS = 256
BANK_ADDR_BITS = 8
PAGES_FIELD = 64  # page field of a log record, six bits
PAGES = 40
PAGE_LINES = 32
PASS_TIMEOUT = 6000  # cycles for one pass to deliver its beats
IDLE_BOUND = 2000  # cycles from an abort to idle, a started transaction included
WATCHDOG = 1500000
KV_EVENTS = ("EvKvCe", "EvKvUe", "EvKvRetire", "EvKvWbDrop")
META = ("head", "slot", "ok", "own", "block_last", "pass_last")


def page_of(bank, row):
    return bank * 8 + row // PAGE_LINES


class KvBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clk = dut.clk_i
        self.model = KvCache()
        self.errors = []
        self.k_expected = collections.deque()
        self.v_expected = collections.deque()
        self.k_seen = 0
        self.v_seen = 0
        self.abort_cycle = None
        self.ev_counts = collections.Counter()
        self.log_kinds = collections.Counter()
        self.log_drops = 0
        self.records = []
        self.full_records = []
        self.log_stall = None
        self.sent = 0

        # page state at command acceptance, for the RAM access checks
        self.snapshots = collections.deque()
        self.free_prev = set(range(PAGES))
        self.free_now = set(range(PAGES))
        self.in_frame = False
        self.frame_reads = set()
        self.frame_writes = set()
        self.read_set = set()
        self.write_set = set()
        self.ram_reads = 0
        self.ram_writes = 0

        rng = self.rng
        self.cmd = Source(
            self.clk, PERIOD_NS, dut.cmd_valid, dut.cmd_ready,
            {"op": dut.cmd_op, "seq": dut.cmd_seq, "flush": dut.cmd_flush, "layer": dut.cmd_layer},
            Throttle(rng), "cmd")
        self.kvwr = Source(
            self.clk, PERIOD_NS, dut.kvwr_valid, dut.kvwr_ready,
            {"layer": dut.kvwr_layer, "key": dut.kvwr_key, "value": dut.kvwr_value}, Throttle(rng), "kvwr")
        self.key = Sink(
            self.clk, PERIOD_NS, dut.key_valid, dut.key_ready,
            {"data": dut.key_data, **{name: getattr(dut, "key_" + name) for name in META}},
            Throttle(rng), "key", self.on_key)
        self.value = Sink(
            self.clk, PERIOD_NS, dut.value_valid, dut.value_ready,
            {"data": dut.value_data, **{name: getattr(dut, "value_" + name) for name in META}},
            Throttle(rng), "value", self.on_value)
        self.cmd_accepted = 0
        self.passes_sent = 0
        self.passes_taken = 0
        self.status_faults = []

    # RAM ACCESS
    def bank(self, half, index):
        kvpage = self.dut.u_kvpage
        banks = kvpage.g_kbank if half == "k" else kvpage.g_vbank
        return banks[index].u_ram

    def read_ram(self, half, page, line):
        bank, row = kv_location(page, line)
        ram = self.bank(half, bank)
        return read_int(ram.u_data.mem[row]), read_int(ram.u_check.mem[row])

    def write_ram(self, half, page, line, data, check):
        bank, row = kv_location(page, line)
        ram = self.bank(half, bank)
        ram.u_data.mem[row].value = data
        ram.u_check.mem[row].value = check

    def mirror_ram(self):
        """Copies the random power-up contents of the RAM models into the model."""
        for half, store in (("k", self.model.k_ram), ("v", self.model.v_ram)):
            for page in range(PAGES):
                for line in range(PAGE_LINES):
                    store[(page, line)] = self.read_ram(half, page, line)

    def inject(self, half, page, line, data_bits=(), check_bits=()):
        store = self.model.k_ram if half == "k" else self.model.v_ram
        data, check = store[(page, line)]
        for bit in data_bits:
            data ^= 1 << bit
        for bit in check_bits:
            check ^= 1 << bit
        store[(page, line)] = (data, check)
        self.write_ram(half, page, line, data, check)

    async def monitor(self):
        """Per-cycle checks: RAM accesses, command acceptance, events, the log port and reset."""
        dut = self.dut
        streams = (
            ("cmd", dut.cmd_valid, dut.cmd_ready),
            ("kvwr", dut.kvwr_valid, dut.kvwr_ready),
            ("key", dut.key_valid, dut.key_ready),
            ("value", dut.value_valid, dut.value_ready),
        )
        in_reset = 0
        log_ready = 1
        while True:
            log_ready = 1 if self.log_stall is None or self.log_stall.go() else 0
            dut.ev_log_ready.value = log_ready
            await RisingEdge(self.clk)

            # reset
            in_reset = in_reset + 1 if not read_int(dut.rst_ni) else 0
            if in_reset >= 2:
                for name, valid, ready in streams:
                    if read_int(valid) and read_int(ready):
                        self.error(f"cycle {self.key.cycle()}: {name} transfer during reset")

            # RAM accesses, against the page state before this cycle's command
            req = read_int(dut.ram_req)
            if req:
                self.check_ram(req, read_int(dut.ram_we), read_int(dut.ram_addr))
                if not self.in_frame and not read_int(dut.cmd_busy):
                    self.status_faults.append(f"cycle {self.key.cycle()}: RAM access between frames with busy low")
            in_flight = self.passes_taken == self.passes_sent and (self.k_expected or self.v_expected)
            if in_flight and read_int(dut.idle):
                self.status_faults.append(
                    f"cycle {self.key.cycle()}: idle high with {len(self.k_expected)} K and {len(self.v_expected)} V "
                    f"beats of a pass still to come (own vectors {'not yet' if self.kvwr.pending() else 'already'} "
                    f"taken, {self.k_seen} K beats seen so far)")

            # command acceptance
            if read_int(dut.cmd_valid) and read_int(dut.cmd_ready):
                self.cmd_accepted += 1
                self.apply_snapshot()

            # events
            inc = read_int(dut.ev_inc)
            if inc:
                for index, name in enumerate(lntl_model.EVENTS):
                    if inc >> index & 1:
                        self.ev_counts[name] += 1
            if log_ready and read_int(dut.ev_log_valid):
                kind = lntl_model.EVENTS[read_int(dut.ev_kind)]
                self.log_kinds[kind] += 1
                self.records.append((kind, read_int(dut.ev_layer), read_int(dut.ev_seq), read_int(dut.ev_word)))
                self.full_records.append(
                    (kind, read_int(dut.ev_layer), read_int(dut.ev_where), read_int(dut.ev_word), read_int(dut.ev_seq)))
            self.log_drops += read_int(dut.ev_log_drop)

    def check_ram(self, req, we_all, addr_all):
        """Checks the RAM accesses of one cycle against the page state of the model."""
        for port in range(2 * BANKS):
            if not req >> port & 1:
                continue
            half = "k" if port < BANKS else "v"
            row = addr_all >> (BANK_ADDR_BITS * port) & (BANK_ROWS - 1)
            page = page_of(port % BANKS, row)
            write = we_all >> port & 1
            problem = None
            if page in self.free_prev and page in self.free_now:
                problem = "the page is free"
            if write:
                self.ram_writes += 1
                if self.in_frame:
                    self.frame_writes.add(page)
                    if page not in self.write_set:
                        problem = "not a write copy of this frame"
            else:
                self.ram_reads += 1
                if self.in_frame:
                    self.frame_reads.add(page)
                    if page not in self.read_set:
                        problem = "not a read page of this frame"
            if problem:
                self.error(f"cycle {self.key.cycle()}: {half.upper()} {'write' if write else 'read'} "
                           f"of page {page} line {row % 32}: {problem}")

    def apply_snapshot(self):
        """Applies the page state of a command when the unit accepts it."""
        if not self.snapshots:
            self.error("command accepted that the bench did not send")
            return
        op, free, reads, writes = self.snapshots.popleft()
        self.free_prev = self.free_now
        self.free_now = free
        if op == OP_PASS:
            self.passes_taken += 1
        if op == OP_BEGIN:
            self.in_frame = True
            self.frame_reads = set()
            self.frame_writes = set()
            self.read_set = reads
            self.write_set = writes
        elif op in (OP_COMMIT, OP_SKIP):
            both = self.frame_reads & self.frame_writes
            if both:
                self.error(f"pages {sorted(both)} both written and read in one frame")
            self.in_frame = False

    async def watchdog(self, limit):
        await Timer(limit * PERIOD_NS, unit="ns")
        raise AssertionError(f"cycle watchdog: test still running after {limit} cycles")

    # SETUP
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(self.clk, PERIOD_NS, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_pulse.value = 0
        dut.ev_log_ready.value = 1
        for handle in (dut.cmd_op, dut.cmd_seq, dut.cmd_flush, dut.cmd_layer, dut.kvwr_layer, dut.kvwr_key,
                       dut.kvwr_value):
            handle.value = 0
        for _ in range(4):
            await RisingEdge(self.clk)
        for unit in (self.cmd, self.kvwr, self.key, self.value):
            cocotb.start_soon(unit.run())
        await RisingEdge(self.clk)
        dut.rst_ni.value = 1
        self.mirror_ram()
        for task in (self.monitor(), self.watchdog(WATCHDOG)):
            cocotb.start_soon(task)
        await RisingEdge(self.clk)

    def throttle_all(self, stall, max_run=8):
        for unit in (self.cmd, self.kvwr, self.key, self.value):
            unit.throttle.set(stall, max_run)

    # CHECKS
    def error(self, text):
        if len(self.errors) < 30:
            self.dut._log.error(text)
        self.errors.append(text)

    def compare(self, name, beat, expected):
        if not expected:
            self.error(f"cycle {beat['cycle']}: {name} beat with none expected: {beat}")
            return
        want = expected.popleft()
        seen_meta = {key: beat[key] for key in META}
        want_meta = {
            "head": want.head, "slot": want.slot, "ok": int(want.ok), "own": int(want.own),
            "block_last": int(want.block_last), "pass_last": int(want.pass_last),
        }
        data_bad = want.ok and beat["data"] != int.from_bytes(want.data, "little")
        if seen_meta != want_meta or data_bad:
            where = "own slot" if want.own else f"page {want.page} line {want.line}"
            self.error(
                f"cycle {beat['cycle']}: {name} beat ({where}): expected {want_meta}"
                f"{' data ' + want.data.hex() if want.ok else ''}, seen {seen_meta}"
                f"{' data ' + beat['data'].to_bytes(16, 'little').hex() if data_bad else ''}")

    def on_key(self, beat):
        self.k_seen += 1
        self.compare("K", beat, self.k_expected)

    def on_value(self, beat):
        self.v_seen += 1
        self.compare("V", beat, self.v_expected)

    # COMMANDS
    def snapshot(self, op):
        model = self.model
        reads = set()
        writes = set()
        for table in model.tables:
            reads |= {entry.page for entry in table.closed}
            if table.ping is not None:
                reads.add(table.ping.page)
            if table.pong is not None:
                writes.add(table.pong)
        self.snapshots.append((op, set(model.free), reads, writes))

    def send(self, op, seq=0, flush=False, layer=0):
        self.sent += 1
        self.cmd.put({"op": op, "seq": seq, "flush": int(flush), "layer": layer})

    async def wait_accepted(self, limit=PASS_TIMEOUT):
        for _ in range(limit):
            if not self.cmd.pending() and not self.kvwr.pending():
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"watchdog: command or own vector not taken within {limit} cycles")

    async def wait_command_taken(self, limit=PASS_TIMEOUT):
        for _ in range(limit):
            if not self.cmd.pending():
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"watchdog: command not taken within {limit} cycles")

    async def wait_streams(self, limit=PASS_TIMEOUT):
        for _ in range(limit):
            if not self.k_expected and not self.v_expected and not self.kvwr.pending():
                return
            await RisingEdge(self.clk)
        raise AssertionError(
            f"watchdog: after {limit} cycles {len(self.k_expected)} K and {len(self.v_expected)} V beats "
            f"missing (seen {self.k_seen} K, {self.v_seen} V)")

    async def wait_quiet(self, limit=PASS_TIMEOUT):
        """Waits until every command is taken and the frame-end work is done."""
        await self.wait_accepted(limit)
        for _ in range(limit):
            if not read_int(self.dut.cmd_busy):
                break
            await RisingEdge(self.clk)
        else:
            raise AssertionError(f"busy still high {limit} cycles after the last command")
        for _ in range(4):
            await RisingEdge(self.clk)

    def random_vec(self):
        return bytes(self.rng.randint(0, 255) for _ in range(64))

    async def run_pass(self, layer, kvwr_first=True, abort_after=None):
        """One layer's pass; with abort_after, abort once that many K beats are in."""
        key = self.random_vec()
        value = self.random_vec()
        streams = self.model.pass_layer(layer, key, value)
        self.passes_sent += 1
        beats = 0
        for k_beats, v_beats in streams:
            self.k_expected.extend(k_beats)
            self.v_expected.extend(v_beats)
            beats += len(k_beats)
        kvwr = {"layer": layer, "key": int.from_bytes(key, "little"), "value": int.from_bytes(value, "little")}
        self.snapshot(OP_PASS)
        if kvwr_first:
            self.kvwr.put(kvwr)
            for _ in range(self.rng.randint(0, 20)):
                await RisingEdge(self.clk)
            self.send(OP_PASS, layer=layer)
        else:
            self.send(OP_PASS, layer=layer)
            for _ in range(self.rng.randint(0, 40)):
                await RisingEdge(self.clk)
            self.kvwr.put(kvwr)
        if abort_after is None:
            await self.wait_streams()
            return beats
        await self.wait_command_taken()
        target = self.k_seen + min(abort_after, beats - 1)
        for _ in range(PASS_TIMEOUT):
            if self.k_seen >= target:
                break
            await RisingEdge(self.clk)
        await self.abort()
        return beats

    async def abort(self):
        dut = self.dut
        dut.abort_pulse.value = 1
        await RisingEdge(self.clk)
        dut.abort_pulse.value = 0
        self.abort_cycle = self.key.cycle()
        for unit in (self.cmd, self.kvwr):
            unit.flush()
        for count in range(IDLE_BOUND):
            if read_int(dut.idle):
                break
            await RisingEdge(self.clk)
        else:
            raise AssertionError(f"idle not asserted within {IDLE_BOUND} cycles of an abort")
        for _ in range(8):
            await RisingEdge(self.clk)
        late = [b for b in self.key.beats + self.value.beats if b["cycle"] > self.abort_cycle]
        if late:
            self.error(f"{len(late)} K or V beats after the abort, first at cycle {late[0]['cycle']}")
        self.k_expected.clear()
        self.v_expected.clear()

    async def abort_commands(self):
        """Abort with commands possibly still offered; returns how many of them were dropped."""
        dut = self.dut
        dut.abort_pulse.value = 1
        await RisingEdge(self.clk)
        dut.abort_pulse.value = 0
        self.abort_cycle = self.key.cycle()
        for unit in (self.cmd, self.kvwr):
            unit.flush()
        for _ in range(2):
            await RisingEdge(self.clk)
        dropped = self.sent - self.cmd_accepted
        self.sent -= dropped
        for _ in range(dropped):
            self.snapshots.pop()
        for _ in range(IDLE_BOUND):
            if read_int(dut.idle):
                break
            await RisingEdge(self.clk)
        else:
            raise AssertionError(f"idle not asserted within {IDLE_BOUND} cycles of an abort")
        return dropped

    async def frame(self, seq, flush=False, mode="normal", abort_layer=None, kvwr_first=None, first_cycle=False,
                    after_pass=None):
        """One frame: begin, passes, then commit or skip."""
        self.model.begin(seq, flush)
        self.model.check()
        self.snapshot(OP_BEGIN)
        self.send(OP_BEGIN, seq=seq, flush=flush)
        if first_cycle:
            self.cmd.offer_now()
        if mode == "fallback":
            self.model.skip()
            self.snapshot(OP_SKIP)
            self.send(OP_SKIP)
            self.model.check()
            return
        for layer in range(LAYERS):
            order = self.rng.random() < 0.7 if kvwr_first is None else kvwr_first
            if mode == "abort" and layer == abort_layer:
                await self.run_pass(layer, order, abort_after=self.rng.randint(0, 200))
                break
            await self.run_pass(layer, order)
            if after_pass is not None:
                await after_pass(layer)
        else:
            self.model.commit()
            self.snapshot(OP_COMMIT)
            self.send(OP_COMMIT)
            self.model.check()
            return
        self.model.skip()
        self.snapshot(OP_SKIP)
        self.send(OP_SKIP)
        self.model.check()

    async def finish(self, check_events=False):
        await self.wait_quiet()
        await self.wait_streams()
        for _ in range(16):
            await RisingEdge(self.clk)
        if not read_int(self.dut.idle):
            self.error("idle low with no work in flight")
        self.dut._log.info("beats checked: K %d, V %d; RAM reads %d, writes %d; retired %s",
                           self.k_seen, self.v_seen, self.ram_reads, self.ram_writes, sorted(self.model.retired))
        model_counts = {name: self.model.counters[name] for name in KV_EVENTS}
        unit_counts = {name: self.ev_counts[name] for name in KV_EVENTS}
        self.dut._log.info("events: model %s, unit %s, log records %s, drops %d",
                           model_counts, unit_counts, dict(self.log_kinds), self.log_drops)
        if check_events and model_counts != unit_counts:
            self.error(f"event counts differ: model {model_counts}, unit {unit_counts}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def next_seq(rng, seq, gap_rate=0.1):
    """Next frame number with occasional gaps; returns (seq, flush) as ingress would."""
    pick = rng.random()
    if pick < gap_rate:
        step = rng.choice((2, 3, 17, 64, 112, 127, 128))
    elif pick < gap_rate * 1.2:
        step = rng.randint(129, 32767)
    elif pick < gap_rate * 1.3:
        step = rng.randint(32768, 65535)  # backward step
    else:
        step = 1
    return (seq + step) % 65536, step >= 128


# TESTS
@cocotb.test()
async def test_frames(dut):
    """Consecutive frames filling the window, stalls on every handshake."""
    bench = KvBench(dut, 1)
    await bench.start()
    bench.throttle_all(0.3)
    seq = bench.rng.randint(0, 65535)
    for index in range(40):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    await bench.finish()


@cocotb.test()
async def test_gaps_flushes(dut):
    """Frames with gaps, flushes, fallback frames and a sequence wrap."""
    bench = KvBench(dut, 2)
    await bench.start()
    rng = bench.rng
    seq = 65536 - 200
    flush = True
    for index in range(60):
        bench.throttle_all(rng.choice((0.0, 0.2, 0.5)))
        mode = "fallback" if rng.random() < 0.25 else "normal"
        host_flush = rng.random() < 0.03
        await bench.frame(seq, flush=flush or host_flush, mode=mode)
        seq, flush = next_seq(rng, seq)
    await bench.finish()


@cocotb.test()
async def test_full_window(dut):
    """130 frames without gaps: full windows in every layer and pages aging out."""
    bench = KvBench(dut, 3)
    await bench.start()
    bench.throttle_all(0.1)
    seq = 16 * bench.rng.randint(0, 4095) + 15
    for index in range(130):
        await bench.frame(seq % 65536, flush=index == 0)
        seq += 1
    await bench.finish()


@cocotb.test()
async def test_value_held(dut):
    """V held back at the start of each pass: K must run ahead by two blocks without waiting for V."""
    bench = KvBench(dut, 4)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(20):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    bench.throttle_all(0.0)
    for index in range(6):
        bench.model.begin(seq, False)
        bench.snapshot(OP_BEGIN)
        bench.send(OP_BEGIN, seq=seq)
        for layer in range(LAYERS):
            bench.value.throttle.set(1.0, 1)
            start_k = bench.k_seen
            key = bench.random_vec()
            value = bench.random_vec()
            streams = bench.model.pass_layer(layer, key, value)
            k_all = [beat for k_beats, _ in streams for beat in k_beats]
            for k_beats, v_beats in streams:
                bench.k_expected.extend(k_beats)
                bench.v_expected.extend(v_beats)
            ends = [i for i, beat in enumerate(k_all) if beat.block_last]
            needed = ends[1] + 1 if len(ends) > 1 else len(k_all)
            bench.snapshot(OP_PASS)
            bench.kvwr.put({"layer": layer, "key": int.from_bytes(key, "little"),
                            "value": int.from_bytes(value, "little")})
            bench.send(OP_PASS, layer=layer)
            for _ in range(400):
                await RisingEdge(bench.clk)
            ahead = bench.k_seen - start_k
            dut._log.info("layer %d: %d K beats with V held, first two blocks %d beats", layer, ahead, needed)
            if ahead < needed:
                bench.error(f"frame {seq} layer {layer}: with V held, K delivered {ahead} beats, "
                            f"fewer than the first two blocks ({needed})")
            bench.value.throttle.set(0.0)
            await bench.wait_streams()
        bench.model.commit()
        bench.snapshot(OP_COMMIT)
        bench.send(OP_COMMIT)
        seq = (seq + 1) % 65536
    await bench.finish()


@cocotb.test()
async def test_abort(dut):
    """Abort in mid-pass, then skip and normal frames."""
    bench = KvBench(dut, 5)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(40):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        if index > 4 and rng.random() < 0.3:
            await bench.frame(seq, mode="abort", abort_layer=rng.randint(0, 3))
            await bench.wait_quiet()
        else:
            await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    await bench.finish()


@cocotb.test()
async def test_kvwr_after_pass(dut):
    """The own vectors arrive after the pass command."""
    bench = KvBench(dut, 6)
    await bench.start()
    bench.throttle_all(0.2)
    seq = bench.rng.randint(0, 65535)
    for index in range(20):
        await bench.frame(seq, flush=index == 0, kvwr_first=False)
        seq = (seq + 1) % 65536
    await bench.finish()


def slot_bits(rng, slot, count):
    """Data bit positions of count flips in one word of a slot's half-line."""
    word = 2 * (slot % 2) + rng.randint(0, 1)
    bits = rng.sample(range(64), count)
    return word, [64 * word + bit for bit in bits]


def live_pages(model):
    """(layer, page, mask, is_ping) of every page a pass reads."""
    pages = []
    for layer, table in enumerate(model.tables):
        for entry in table.closed:
            pages.append((layer, entry.page, entry.mask, False))
        if table.ping is not None:
            pages.append((layer, table.ping.page, table.ping.mask, True))
    return pages


async def inject_random(bench, double, invalid=False):
    """Flips one or two bits of a word in a valid (or an invalid) slot of a live page."""
    rng = bench.rng
    pages = live_pages(bench.model)
    if not pages:
        return None
    layer, page, mask, is_ping = rng.choice(pages)
    slots = [s for s in range(16) if (mask >> s & 1) != invalid]
    if not slots:
        return None
    slot = rng.choice(slots)
    head = rng.randint(0, 3)
    line = head * 8 + slot // 2
    half = rng.choice("kv")
    word, bits = slot_bits(rng, slot, 2 if double else 1)
    if rng.random() < 0.2 and not double:
        bench.inject(half, page, line, check_bits=[8 * word + rng.randint(0, 7)])
    else:
        bench.inject(half, page, line, data_bits=bits)
    return layer, page, line, half, slot, is_ping


@cocotb.test()
async def test_ecc_single(dut):
    """Single-bit errors in closed pages and pings: data corrected, written back, counted."""
    bench = KvBench(dut, 7)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(60):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        if index > 20 and index % 2:
            await bench.wait_quiet()
            for _ in range(rng.randint(1, 3)):
                await inject_random(bench, double=False)
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    await bench.finish(check_events=True)


@cocotb.test()
async def test_ecc_double(dut):
    """Double-bit errors: slots masked, pages retired and remapped, pool kept."""
    bench = KvBench(dut, 8)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(70):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        if index > 20 and index % 5 == 0:
            await bench.wait_quiet()
            await inject_random(bench, double=True)
        mode = "fallback" if rng.random() < 0.1 else "normal"
        await bench.frame(seq, flush=index == 0, mode=mode)
        seq = (seq + 1) % 65536
    await bench.finish(check_events=True)


@cocotb.test()
async def test_ecc_invalid_slots(dut):
    """Errors in words of invalid slots are ignored."""
    bench = KvBench(dut, 9)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(40):
        if index > 4 and index % 3 == 0:
            await bench.wait_quiet()
            await inject_random(bench, double=rng.random() < 0.5, invalid=True)
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    await bench.finish(check_events=True)


async def rotate_case(bench, abort):
    """Double-bit error in the page written in frame F, found in frame F+1 after it rotates."""
    rng = bench.rng
    seq = 16 * rng.randint(0, 4095) + 3
    for index in range(24):
        await bench.frame(seq % 65536, flush=index == 0)
        seq += 1
    await bench.wait_quiet()
    layer = rng.randint(0, 2 if abort else 3)
    ping = bench.model.tables[layer].ping
    slot = (seq - 1) % 16  # the slot written in the last frame
    line = rng.randint(0, 3) * 8 + slot // 2
    _, bits = slot_bits(rng, slot, 2)
    bench.inject(rng.choice("kv"), ping.page, line, data_bits=bits)
    if abort:
        await bench.frame(seq % 65536, mode="abort", abort_layer=3)
    else:
        await bench.frame(seq % 65536)
    seq += 1
    for index in range(20):
        await bench.frame(seq % 65536)
        seq += 1
    await bench.finish(check_events=True)


@cocotb.test()
async def test_ue_rotated_page_commit(dut):
    """Double-bit error in the write page on the frame it rotates, with a commit."""
    bench = KvBench(dut, 10)
    await bench.start()
    await rotate_case(bench, abort=False)


@cocotb.test()
async def test_ue_rotated_page_abort(dut):
    """Double-bit error in the write page on the frame it rotates, with an abort and skip."""
    bench = KvBench(dut, 11)
    await bench.start()
    await rotate_case(bench, abort=True)


@cocotb.test()
async def test_many_retirements(dut):
    """Enough double-bit errors to use every spare page, then drops with the pool kept."""
    bench = KvBench(dut, 12)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(100):
        if index > 10 and index % 4 == 0:
            await bench.wait_quiet()
            await inject_random(bench, double=True)
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    bench.dut._log.info("retired pages: %d", len(bench.model.retired))
    await bench.finish(check_events=True)


async def reset_trials(bench, offer_in_reset):
    dut = bench.dut
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for trial in range(3):
        for index in range(rng.randint(3, 12)):
            await bench.frame(seq, flush=index == 0)
            seq = (seq + 1) % 65536
        # reset in mid-pass
        bench.model.begin(seq, False)
        bench.snapshot(OP_BEGIN)
        bench.send(OP_BEGIN, seq=seq)
        key = bench.random_vec()
        value = bench.random_vec()
        for k_beats, v_beats in bench.model.pass_layer(0, key, value):
            bench.k_expected.extend(k_beats)
            bench.v_expected.extend(v_beats)
        bench.snapshot(OP_PASS)
        bench.kvwr.put({"layer": 0, "key": int.from_bytes(key, "little"), "value": int.from_bytes(value, "little")})
        bench.send(OP_PASS, layer=0)
        for _ in range(rng.randint(5, 60)):
            await RisingEdge(bench.clk)
        dut.rst_ni.value = 0
        await RisingEdge(bench.clk)
        for unit in (bench.cmd, bench.kvwr):
            unit.flush()
        await RisingEdge(bench.clk)
        bench.k_expected.clear()
        bench.v_expected.clear()
        bench.snapshots.clear()
        bench.model.reset()
        bench.free_prev = bench.free_now = set(range(PAGES))
        bench.in_frame = False
        if offer_in_reset:
            bench.model.begin(seq, True)
            bench.snapshot(OP_BEGIN)
            bench.send(OP_BEGIN, seq=seq, flush=True)
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1
            bench.mirror_ram()
            bench.model.skip()
            bench.snapshot(OP_SKIP)
            bench.send(OP_SKIP)
        else:
            for _ in range(rng.randint(2, 6)):
                await RisingEdge(bench.clk)
            dut.rst_ni.value = 1
            bench.mirror_ram()
            await bench.frame(seq, flush=True, first_cycle=True)
        seq = (seq + 1) % 65536
    for index in range(10):
        await bench.frame(seq)
        seq = (seq + 1) % 65536
    await bench.finish()


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Reset in mid-pass, then a begin in the first cycle after reset and normal frames."""
    bench = KvBench(dut, 13)
    await bench.start()
    await reset_trials(bench, offer_in_reset=False)


@cocotb.test()
async def test_reset_offer_during_reset(dut):
    """Reset in mid-pass with the next begin offered while reset is held: nothing may be taken in reset."""
    bench = KvBench(dut, 14)
    await bench.start()
    await reset_trials(bench, offer_in_reset=True)


async def error_frames(bench, frames, errors_per_frame):
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(frames):
        if index > 16:
            await bench.wait_quiet()
            for _ in range(errors_per_frame):
                await inject_random(bench, double=rng.random() < 0.3)
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    await bench.finish(check_events=True)


@cocotb.test()
async def test_event_log_backpressure(dut):
    """Log records held back: every event is either logged or counted as a dropped record."""
    bench = KvBench(dut, 15)
    await bench.start()
    bench.log_stall = Throttle(bench.rng, 0.6, 30)
    await error_frames(bench, 30, 3)
    bench.log_stall = None
    for _ in range(8):
        await RisingEdge(bench.clk)
    events = sum(bench.ev_counts[name] for name in KV_EVENTS)
    records = sum(bench.log_kinds.values())
    dut._log.info("events %d, records %d, drops %d", events, records, bench.log_drops)
    assert records + bench.log_drops == events, \
        f"{events} events give {records} records and {bench.log_drops} drops"


@cocotb.test()
async def test_event_log_fields(dut):
    """Log records carry the model's kind, layer, frame number and word."""
    bench = KvBench(dut, 16)
    await bench.start()
    await error_frames(bench, 30, 2)
    expected = collections.Counter()
    for kind, layer, _page, _half, _line, word, seq in bench.model.log:
        if kind in KV_EVENTS:
            expected[(kind, layer, seq, word if kind in ("EvKvCe", "EvKvUe") else None)] += 1
    seen = collections.Counter()
    for kind, layer, seq, word in bench.records:
        seen[(kind, layer, seq, word if kind in ("EvKvCe", "EvKvUe") else None)] += 1
    missing = expected - seen
    extra = seen - expected
    assert not missing and not extra, \
        f"log records differ from the model: missing {sorted(missing.items())[:4]}, extra {sorted(extra.items())[:4]}"


@cocotb.test()
async def test_write_back_overflow(dut):
    """More correctable lines in closed pages than the write-back queue holds."""
    bench = KvBench(dut, 17)
    await bench.start()
    rng = bench.rng
    seq = 16 * rng.randint(0, 4095)
    for index in range(70):
        await bench.frame(seq % 65536, flush=index == 0)
        seq += 1
    await bench.wait_quiet()
    for trial in range(3):
        targets = set()
        for layer, page, mask, is_ping in live_pages(bench.model):
            if is_ping or layer != trial:
                continue
            for slot in range(16):
                if mask >> slot & 1:
                    targets.add((page, rng.randint(0, 3) * 8 + slot // 2, slot))
        for page, line, slot in rng.sample(sorted(targets), min(12, len(targets))):
            _, bits = slot_bits(rng, slot, 1)
            bench.inject(rng.choice("kv"), page, line, data_bits=bits)
        for _ in range(3):
            await bench.frame(seq % 65536)
            seq += 1
        await bench.wait_quiet()
    dut._log.info("write-backs dropped in the model: %d", bench.model.counters["EvKvWbDrop"])
    await bench.finish(check_events=True)


@cocotb.test()
async def test_write_back_finds_ue(dut):
    """A corrected word in a closed page turns uncorrectable before its write-back re-read."""
    bench = KvBench(dut, 18)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(40):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    for trial in range(4):
        await bench.wait_quiet()
        closed = [item for item in live_pages(bench.model) if not item[3]]
        layer, page, mask, _ = rng.choice(closed)
        slot = rng.choice([s for s in range(16) if mask >> s & 1])
        line = rng.randint(0, 3) * 8 + slot // 2
        half = rng.choice("kv")
        word = 2 * (slot % 2) + rng.randint(0, 1)
        first, second = rng.sample(range(64), 2)
        bench.inject(half, page, line, data_bits=[64 * word + first])

        async def second_flip(done_layer, layer=layer, half=half, page=page, line=line, bit=64 * word + second):
            if done_layer == layer:
                bench.inject(half, page, line, data_bits=[bit])

        await bench.frame(seq, after_pass=second_flip)
        seq = (seq + 1) % 65536
        for _ in range(4):
            await bench.frame(seq)
            seq = (seq + 1) % 65536
    dut._log.info("retired pages: %s", sorted(bench.model.retired))
    await bench.finish(check_events=True)


@cocotb.test()
async def test_abort_around_transactions(dut):
    """Abort during a begin, during frame-end work, and with a begin still waiting: no transaction is cut."""
    bench = KvBench(dut, 19)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(30):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    for trial in range(24):
        case = trial % 3
        await bench.wait_quiet()
        if rng.random() < 0.5:
            await inject_random(bench, double=True)
        if case == 0:
            # abort while the begin runs
            bench.model.begin(seq, False)
            bench.snapshot(OP_BEGIN)
            bench.send(OP_BEGIN, seq=seq)
            await bench.wait_command_taken()
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(bench.clk)
            await bench.abort_commands()
            bench.model.skip()
            bench.snapshot(OP_SKIP)
            bench.send(OP_SKIP)
        elif case == 1:
            # abort during the frame-end work after a commit or a skip
            await bench.frame(seq, mode="fallback" if rng.random() < 0.3 else "normal")
            await bench.wait_command_taken()
            for _ in range(rng.randint(0, 6)):
                await RisingEdge(bench.clk)
            await bench.abort_commands()
        else:
            # the next begin offered behind the commit, abort when the commit is taken
            await bench.frame(seq)
            seq = (seq + 1) % 65536
            saved = copy.deepcopy(bench.model)
            bench.model.begin(seq, False)
            bench.snapshot(OP_BEGIN)
            bench.send(OP_BEGIN, seq=seq)
            for _ in range(PASS_TIMEOUT):
                if bench.cmd.pending() <= 1:
                    break
                await RisingEdge(bench.clk)
            dropped = await bench.abort_commands()
            if dropped:
                bench.model = saved
            else:
                bench.model.skip()
                bench.snapshot(OP_SKIP)
                bench.send(OP_SKIP)
            dut._log.info("begin behind the commit %s", "dropped by the abort" if dropped else "taken")
        bench.model.check()
        seq = (seq + 1) % 65536
        await bench.frame(seq)
        seq = (seq + 1) % 65536
    await bench.finish()


@cocotb.test()
async def test_gap_bound(dut):
    """Gaps of 112, 127 and 128 frames after slots 0 and 15 with every window page present."""
    bench = KvBench(dut, 20)
    await bench.start()
    bench.throttle_all(0.2)
    rng = bench.rng
    base = 16 * rng.randint(0, 4095)
    first = True
    for slot in (0, 15):
        for gap in (112, 127, 128):
            # one frame in each of nine logical pages: seven closed pages and the ping
            seq = base + slot
            for _ in range(9):
                await bench.frame(seq % 65536, flush=first)
                first = False
                seq += 16
            seq -= 16
            dut._log.info("slot %d, gap %d: pages in use %d", slot, gap, len(bench.model.pages_in_use()))
            seq += gap + 1
            await bench.frame(seq % 65536, flush=gap >= 128)
            for _ in range(3):
                seq += 1
                await bench.frame(seq % 65536)
            base = (seq + 16) // 16 * 16
    await bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Gaps, flushes, fallback and aborted frames, single- and double-bit errors, all mixed."""
    bench = KvBench(dut, 21)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    flush = True
    clean = False  # a full frame has read and repaired every injected word since the last injection
    for index in range(90):
        bench.throttle_all(rng.choice((0.0, 0.2, 0.5)), rng.choice((2, 8, 20)))
        if index > 8 and rng.random() < 0.3:
            await bench.wait_quiet()
            for _ in range(rng.randint(1, 3)):
                await inject_random(bench, double=rng.random() < 0.3, invalid=rng.random() < 0.2)
            clean = False
        pick = rng.random()
        if pick < 0.15:
            await bench.frame(seq, flush=flush, mode="fallback")
        elif pick < 0.25 and clean:
            # aborted passes only over error-free pages, so that the unit and the model read the same words
            await bench.frame(seq, flush=flush, mode="abort", abort_layer=rng.randint(0, 3))
            await bench.wait_quiet()
        else:
            await bench.frame(seq, flush=flush or rng.random() < 0.02)
            clean = True
        seq, flush = next_seq(rng, seq, gap_rate=0.08)
    await bench.finish()


@cocotb.test()
async def test_status_tracks_work(dut):
    """busy covers the frame-end work and idle stays low while a pass has beats to deliver."""
    bench = KvBench(dut, 22)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(40):
        bench.throttle_all(rng.choice((0.0, 0.3)))
        if index > 10 and index % 2:
            await bench.wait_quiet()
            for _ in range(rng.randint(1, 4)):
                await inject_random(bench, double=rng.random() < 0.4)
        await bench.frame(seq, flush=index == 0, mode="fallback" if rng.random() < 0.2 else "normal")
        seq = (seq + 1) % 65536
    faults = bench.status_faults
    for text in faults[:10]:
        dut._log.info("%s", text)
    if faults:
        bench.error(f"{len(faults)} cycles with wrong status, first: {faults[0]}")
    await bench.finish()


@cocotb.test()
async def test_pass_rate(dut):
    """With no stalls a pass delivers about one K and one V half-line per cycle."""
    bench = KvBench(dut, 23)
    await bench.start()
    seq = bench.rng.randint(0, 65535)
    for index in range(48):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    worst = 0.0
    for index in range(4):
        bench.model.begin(seq, False)
        bench.snapshot(OP_BEGIN)
        bench.send(OP_BEGIN, seq=seq)
        for layer in range(LAYERS):
            k_start = len(bench.key.beats)
            v_start = len(bench.value.beats)
            beats = await bench.run_pass(layer)
            for name, sink, start in (("K", bench.key, k_start), ("V", bench.value, v_start)):
                cycles = [beat["cycle"] for beat in sink.beats[start:]]
                span = cycles[-1] - cycles[0] + 1
                worst = max(worst, span / beats)
                dut._log.info("frame %d layer %d %s: %d half-lines in %d cycles", seq, layer, name, beats, span)
        bench.model.commit()
        bench.snapshot(OP_COMMIT)
        bench.send(OP_COMMIT)
        seq = (seq + 1) % 65536
    await bench.finish()
    assert worst <= 1.1, f"a pass took {worst:.2f} cycles per half-line"


@cocotb.test()
async def test_errors_then_abort(dut):
    """Words found bad or corrected in early layers, then an abort in a later layer: skip, retire and write back."""
    bench = KvBench(dut, 24)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(40):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536
    for trial in range(8):
        await bench.wait_quiet()
        for _ in range(rng.randint(1, 3)):
            layer, page, mask, is_ping = rng.choice([p for p in live_pages(bench.model) if p[0] < 2])
            slot = rng.choice([s for s in range(16) if mask >> s & 1])
            line = rng.randint(0, 3) * 8 + slot // 2
            _, bits = slot_bits(rng, slot, rng.choice((1, 2)))
            bench.inject(rng.choice("kv"), page, line, data_bits=bits)
        await bench.frame(seq, mode="abort", abort_layer=rng.randint(2, 3))
        seq = (seq + 1) % 65536
        for _ in range(3):
            await bench.frame(seq)
            seq = (seq + 1) % 65536
    dut._log.info("retired pages: %s", sorted(bench.model.retired))
    await bench.finish(check_events=True)


@cocotb.test()
async def test_event_log_where(dut):
    """Log records name the page and line ({page, line}) of a KV word, and the page of a retirement."""
    bench = KvBench(dut, 25)
    await bench.start()
    await error_frames(bench, 30, 2)
    expected = collections.Counter()
    for kind, layer, page, _half, line, word, seq in bench.model.log:
        if kind in ("EvKvCe", "EvKvUe"):
            expected[(kind, layer, page, line, word, seq)] += 1
        elif kind == "EvKvRetire":
            expected[(kind, layer, page, None, None, seq)] += 1
    seen = collections.Counter()
    for kind, layer, where, word, seq in bench.full_records:
        page = where >> 5 & (PAGES_FIELD - 1)
        if kind in ("EvKvCe", "EvKvUe"):
            seen[(kind, layer, page, where & (PAGE_LINES - 1), word, seq)] += 1
        elif kind == "EvKvRetire":
            seen[(kind, layer, page, None, None, seq)] += 1
    missing = expected - seen
    extra = seen - expected
    dut._log.info("records compared: %d", sum(expected.values()))
    assert not missing and not extra, \
        f"log records differ from the model: missing {sorted(missing.items())[:4]}, extra {sorted(extra.items())[:4]}"


@cocotb.test()
async def test_key_held(dut):
    """K held back at the start of each pass while V is free: the streams stay correct and complete."""
    bench = KvBench(dut, 26)
    await bench.start()
    rng = bench.rng
    seq = rng.randint(0, 65535)
    for index in range(24):
        await bench.frame(seq, flush=index == 0)
        seq = (seq + 1) % 65536

    async def release_later(done_layer):
        bench.key.throttle.set(1.0, 1)

    for index in range(4):
        bench.key.throttle.set(1.0, 1)
        release = cocotb.start_soon(hold_then_release(bench, rng.randint(50, 400)))
        await bench.frame(seq, after_pass=release_later)
        release.cancel()
        bench.key.throttle.set(0.0)
        seq = (seq + 1) % 65536
    await bench.finish()


async def hold_then_release(bench, cycles):
    """Releases K after a hold at the start of every pass of the frame."""
    while True:
        for _ in range(cycles):
            await RisingEdge(bench.clk)
        bench.key.throttle.set(0.0)
        while bench.key.throttle.stall == 0.0:
            await RisingEdge(bench.clk)
