import collections
import os
import pickle
import random
import zlib

import cocotb
from lntl_model import EVENTS, IMAGE_LINES, PAGE_SLOTS

import stimulus
from ram_access import check_bit, kv_line_of, slot_words, word_bit
from top_env import LOAD_BASE, image_crc, start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
SEQ_MOD = 1 << 16
LONG_STALL = (1_000, 25_000)  # mask stalls, below the watchdog's progress limit
ABORT_VARIANTS = [{}] + [{"abort": True, "passes": passes} for passes in range(5)]
WEIGHT_KINDS = ("EvWCe", "EvWUe", "EvWScrubUe", "EvWWbDrop")
FRAME_KINDS = ("EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvFrameBad", "EvDeadline")
MONOTONIC = ("FRAMES", "LAT_WORST", "MAC_BUSY", "PHASE_CYCLES", "LOG_LOST")
PLAIN_READS = ("STATUS", "FRAME_SEQ", "LAT_LAST", "IRQ_STATUS", "IRQ_ENABLE", "CRC_VALUE", "LOAD_ADDR",
               "CRC_EXPECT", "LOG_COUNT")


def run_seed(name):
    """The environment's seed (COCOTB_RANDOM_SEED) mixed with the test name."""
    return (cocotb.RANDOM_SEED * 1_000_003 + zlib.crc32(name.encode())) & 0xFFFF_FFFF


def drop_duplicate_branches(board):
    """Model branches whose whole state is equal predict the same masks, so one of them is kept."""
    if len(board.candidates) < 2:
        return
    unique = {}
    for candidate in board.candidates:
        unique.setdefault(pickle.dumps(candidate), candidate)
    board.candidates = list(unique.values())


def record_key(record):
    """The fields of a log record that the model predicts, by kind."""
    kind = record["kind"]
    if kind in ("EvKvCe", "EvKvUe"):
        return (kind, record["layer"], record["where"], record["word"])
    if kind in ("EvKvRetire", "EvKvWbDrop"):
        return (kind, record["layer"], record["where"] >> 5)
    if kind in ("EvWCe", "EvWUe"):
        return (kind, record["where"], record["word"], record["seq"])
    if kind in WEIGHT_KINDS:
        return (kind, record["where"], record["word"])
    if kind in FRAME_KINDS:
        return (kind, record["seq"])
    return (kind,)


def model_record_key(entry):
    kind, layer, page, _half, line, word, seq = entry
    if kind in ("EvKvCe", "EvKvUe"):
        return (kind, layer, page << 5 | line, word)
    if kind in ("EvKvRetire", "EvKvWbDrop"):
        return (kind, layer, page)
    if kind in ("EvWCe", "EvWUe"):
        return (kind, line, word, (seq or 0) & 0xFFFF)
    if kind in WEIGHT_KINDS:
        return (kind, line, word)
    if kind in FRAME_KINDS:
        return (kind, (seq or 0) & 0xFFFF)
    return (kind,)


class Stress:
    """Random frames, stalls, register traffic and injections, checked at every quiet point."""

    def __init__(self, env, rng, image):
        self.env = env
        self.rng = rng
        self.image = image
        self.features = stimulus.features("tones_a")
        self.feature_index = rng.randrange(len(self.features))
        self.expected = rng.randrange(SEQ_MOD)
        self.previous_shape = "good"
        self.deadline = env.regs.get("LNTL_DEADLINE_RESET")
        self.scrub_interval = env.regs.get("LNTL_SCRUB_INTERVAL_RESET")
        self.scrub_en = False
        self.records = []
        self.problems = []
        self.last_read = {}
        self.latency_seen = 0
        self.network_latency = 10_000
        self.background = []
        self.running = False
        self.stats = collections.Counter()
        self.errors_reported = 0
        env.board.listeners.append(lambda mask, prediction: drop_duplicate_branches(env.board))

    def problem(self, text):
        self.env.log.error(text)
        self.problems.append(text)

    # FRAMES
    def next_feature(self):
        feat = self.features[self.feature_index % len(self.features)]
        self.feature_index += 1
        return feat

    def draw_gap(self, classes):
        """Sequence gap for the next frame from weights (normal, gap, flush, back)."""
        kind = self.rng.choices(("normal", "gap", "flush", "back"), weights=classes)[0]
        if kind == "gap":
            return self.rng.choice((1, 127, self.rng.randint(1, 127)))
        if kind == "flush":
            return self.rng.choice((128, 32767, self.rng.randint(128, 32767)))
        if kind == "back":
            return self.rng.choice((SEQ_MOD - 1, 32768, self.rng.randint(32768, SEQ_MOD - 1)))
        return 0

    def draw_shape(self, bad_rate, last):
        if self.rng.random() >= bad_rate:
            return "good", {}
        shapes = ["early", "no_last", "late"] + ([] if last else ["cut"])
        shape = self.rng.choice(shapes)
        if shape in ("early", "cut"):
            return shape, {"count": self.rng.randint(1, 3)}
        if shape == "late":
            return shape, {"extra": self.rng.randint(1, 5)}
        return shape, {}

    def send(self, classes=(1, 0, 0, 0), bad_rate=0.0, last=False, flush=False, variants=None):
        gap = self.draw_gap(classes)
        if gap == SEQ_MOD - 1 and self.previous_shape in ("no_last", "cut", "late"):
            # a repeated number would continue the previous frame, which has not ended on TLAST
            gap = 0
        seq = (self.expected + gap) % SEQ_MOD
        self.expected = (seq + 1) % SEQ_MOD
        shape, shape_args = self.draw_shape(bad_rate, last)
        self.previous_shape = shape
        model_args = {}
        if flush:
            model_args["flush"] = True
        if shape != "good":
            model_args["bad"] = True
        options = None
        if variants:
            options = [dict(variant, **model_args) for variant in variants]
        self.stats[f"shape_{shape}"] += 1
        self.stats[f"gap_{'normal' if gap == 0 else 'other'}"] += 1
        return self.env.send_frame(seq, self.next_feature(), shape=shape, variants=options, **shape_args,
                                   **({} if options else model_args))

    async def host_flush(self):
        """CTRL.FLUSH once the last queued beat has gone, so that the flush takes the next frame."""
        await self.env.source.idle.wait()
        await self.env.cycles(1)
        # the write clears SCRUB_EN, and the register traffic may set it again later
        await self.env.write("CTRL", self.env.field("CTRL", "FLUSH"))
        self.scrub_en = False
        self.stats["host_flush"] += 1

    async def burst(self, count, classes=(1, 0, 0, 0), bad_rate=0.0, flush_rate=0.0, variants=None,
                    spacing=(0, 20_000)):
        """Frames at random times: back to back, after the intake drains, or after a pause."""
        for index in range(count):
            last = index == count - 1
            pick = self.rng.random() if spacing[1] else 1.0
            if pick < 0.25:
                await self.env.cycles(self.rng.randint(*spacing))
            elif pick < 0.4:
                await self.env.source.idle.wait()
            flush = self.rng.random() < flush_rate
            if flush:
                await self.host_flush()
            self.send(classes, bad_rate, last, flush, variants)

    # BACKGROUND
    def start_background(self, stalls=True, registers=True, scrub=False, deadlines=None):
        env = self.env
        self.running = True
        env.sink.ready_probability = self.rng.choice((1.0, 0.9, 0.5, 0.15))
        env.source.gap_probability = self.rng.choice((0.0, 0.1, 0.5))
        env.source.max_gap = self.rng.choice((3, 40, 400))
        self.background = []
        if stalls:
            self.background.append(cocotb.start_soon(self.stall_traffic()))
        if registers:
            self.background.append(cocotb.start_soon(self.register_traffic(scrub, deadlines)))

    async def stop_background(self):
        self.running = False
        for task in self.background:
            await task
        self.background = []
        self.env.sink.ready_probability = 1.0
        self.env.source.gap_probability = 0.0
        if self.scrub_en:
            await self.env.write("CTRL", 0)
            self.scrub_en = False

    async def stall_traffic(self):
        while self.running:
            await self.env.cycles(self.rng.randint(200, 12_000))
            if not self.running:
                break
            if self.rng.random() < 0.3:
                self.env.sink.hold(self.rng.randint(*LONG_STALL))
                self.stats["long_stall"] += 1
            else:
                self.env.sink.hold(self.rng.randint(1, 40))
                self.stats["short_stall"] += 1

    async def register_traffic(self, scrub, deadlines):
        env = self.env
        while self.running:
            await env.cycles(self.rng.randint(8, 2_000))
            if not self.running:
                break
            pick = self.rng.random()
            if pick < 0.45:
                await self.read_one()
            elif pick < 0.7:
                await self.pop_one()
            elif pick < 0.85 and scrub:
                if self.rng.random() < 0.5:
                    interval = self.rng.choice((1, 2, self.rng.randint(1, 400)))
                    await env.write("SCRUB_INTERVAL", interval)
                    self.scrub_interval = interval
                else:
                    enable = not self.scrub_en
                    await env.write("CTRL", env.field("CTRL", "SCRUB_EN") if enable else 0)
                    self.scrub_en = enable
                self.stats["scrub_write"] += 1
            elif deadlines is not None:
                deadline = self.rng.randint(*deadlines)
                await env.set_deadline(deadline)
                self.deadline = deadline
                self.stats["deadline_write"] += 1
            else:
                await self.read_one()

    async def read_one(self):
        env = self.env
        names = ["ID", "CTRL", "DEADLINE", "SCRUB_INTERVAL", "COUNT"] + list(MONOTONIC) + list(PLAIN_READS)
        name = self.rng.choice(names)
        self.stats["register_read"] += 1
        if name == "COUNT":
            index = self.rng.randrange(len(EVENTS))
            value = await env.apb.read(env.regs.get("LNTL_COUNT_BASE") + 4 * index)
            self.check_rising(f"COUNT[{index}]", value)
            return
        value = await env.read(name)
        if name == "ID" and value != env.regs.get("LNTL_ID_VALUE"):
            self.problem(f"ID read {value:#x}")
        elif name == "CTRL" and bool(value & env.field("CTRL", "SCRUB_EN")) != self.scrub_en:
            self.problem(f"CTRL read {value:#x}, SCRUB_EN last written {int(self.scrub_en)}")
        elif name == "CTRL" and value & (env.field("CTRL", "LOAD") | env.field("CTRL", "FLUSH")):
            self.problem(f"CTRL read {value:#x} shows a pulse bit")
        elif name == "DEADLINE" and value != self.deadline:
            self.problem(f"DEADLINE read {value}, last written {self.deadline}")
        elif name == "SCRUB_INTERVAL" and value != self.scrub_interval:
            self.problem(f"SCRUB_INTERVAL read {value}, last written {self.scrub_interval}")
        elif name == "LAT_LAST":
            self.latency_seen = max(self.latency_seen, value)
        elif name == "LOG_COUNT" and value > 16:
            self.problem(f"LOG_COUNT read {value}")
        elif name in MONOTONIC:
            self.check_rising(name, value)
            if name == "LAT_WORST" and value < self.latency_seen:
                self.problem(f"LAT_WORST {value} below an earlier LAT_LAST {self.latency_seen}")

    def check_rising(self, name, value):
        if value < self.last_read.get(name, 0):
            self.problem(f"{name} fell from {self.last_read[name]} to {value}")
        self.last_read[name] = value

    async def pop_one(self):
        record = await self.env.pop_record()
        if record is not None:
            self.records.append(record)
            self.stats["record_popped"] += 1

    # QUIET POINTS
    async def quiet(self, stage):
        """Wait for every mask, then compare the counters and the error log with the model."""
        env = self.env
        await self.stop_background()
        await env.wait_frame_quiet()
        env.board.attach()
        drop_duplicate_branches(env.board)
        if len(env.board.errors) > self.errors_reported:
            self.problem(f"{stage}: mask errors {self.errors_reported + 1} to {len(env.board.errors)}, first: "
                         f"{env.board.errors[self.errors_reported]}")
            self.errors_reported = len(env.board.errors)
        self.records += await env.drain_log(limit=32)
        engine = env.board.candidates[0]
        seen, differences = await env.compare_counters(engine=engine)
        if differences:
            self.problem(f"{stage}: event counters differ (seen, model): {differences}")
        for name, value in seen.items():
            self.last_read[f"COUNT[{EVENTS.index(name)}]"] = value
        lost = await env.read("LOG_LOST")
        got = collections.Counter(record_key(record) for record in self.records)
        want = collections.Counter(model_record_key(entry) for entry in engine.log)
        extra = got - want
        if extra or sum(want.values()) != sum(got.values()) + lost:
            missing = want - got
            self.problem(f"{stage}: log records not in the model {dict(extra)}, model records not logged "
                         f"{dict(missing)}, LOG_LOST {lost}")
        env.log.info("%s: %d masks, %d records, %d branches, %d free and %d retired pages", stage,
                     env.board.masks_seen, len(self.records), len(env.board.candidates), len(engine.kv.free),
                     len(engine.kv.retired))

    def weights_clean(self):
        engine = self.env.board.candidates[0]
        return all(engine.wgt_ram.get(line) == engine._shadow.get(line) for line in range(IMAGE_LINES))

    def in_bypass(self):
        engine = self.env.board.candidates[0]
        return engine.bypass or engine.scrub_bypass or not engine.weights_valid

    async def reload_if_bypass(self):
        if self.in_bypass():
            await self.env.load(self.image, expect_ok=True)
            self.stats["reload_quiet"] += 1

    async def measure_latency(self):
        value = await self.env.read("LAT_LAST")
        if not self.env.board.history[-1][0].fallback:
            self.network_latency = value

    def detach(self):
        """The model runs in its own process for a stretch of frames without variants."""
        if len(self.env.board.candidates) == 1:
            self.env.board.detach()

    # PHASES
    async def phase_traffic(self, count=None):
        """Backpressure, gaps and bursts, register reads, scrubber writes, sequence steps and bad frames."""
        count = count or self.rng.randint(3, 8)
        scrub = self.weights_clean()
        self.detach()
        self.start_background(scrub=scrub)
        if self.rng.random() < 0.3:
            # a flood behind a stalled output fills the mask slots, the frame buffers and the input stage
            self.env.sink.hold(self.rng.randint(*LONG_STALL))
            await self.burst(count, classes=(10, 2, 1, 1), bad_rate=0.15, spacing=(0, 0))
            self.stats["flood"] += 1
        else:
            await self.burst(count, classes=(10, 2, 1, 1), bad_rate=0.15, flush_rate=0.1)
        await self.quiet("traffic")

    async def phase_kv_error(self):
        """Errors in valid slots of random pages of random layers, then frames under traffic."""
        env = self.env
        engine = env.board.engine
        injected = []
        for _ in range(self.rng.randint(1, 2)):
            layer = self.rng.randrange(len(engine.kv.tables))
            table = engine.kv.tables[layer]
            entries = [entry for entry in list(table.closed) + [table.ping] if entry is not None and entry.mask]
            if not entries:
                continue
            entry = self.rng.choice(entries)
            slot = self.rng.choice([s for s in range(PAGE_SLOTS) if entry.mask >> s & 1])
            head = self.rng.randrange(4)
            half = self.rng.choice("kv")
            word = self.rng.choice(slot_words(slot))
            positions = self.error_bits(word)
            env.inject_kv(half, entry.page, kv_line_of(head, slot), positions)
            injected.append((layer, entry.page, half, head, slot, positions))
            self.stats["kv_double" if len(positions) == 2 else "kv_single"] += 1
        env.log.info("KV injections (layer, page, half, head, slot, bits): %s", injected)
        self.detach()
        self.start_background(scrub=self.weights_clean())
        await self.burst(self.rng.randint(2, 5), classes=(20, 2, 0, 0), bad_rate=0.05)
        await self.quiet("kv error")

    async def phase_weight_error(self):
        env = self.env
        line = self.rng.randrange(IMAGE_LINES)
        positions = self.error_bits(self.rng.randrange(4))
        env.inject_weight(line, positions)
        self.stats["weight_double" if len(positions) == 2 else "weight_single"] += 1
        self.detach()
        self.start_background(scrub=False)
        await self.burst(self.rng.randint(2, 4), classes=(20, 2, 0, 0), bad_rate=0.05)
        await self.quiet("weight error")

    def error_bits(self, word):
        """One bit (two times in three) or two bits of a word, data or check bits."""
        bits = [word_bit(word, b) for b in range(64)] + [check_bit(word, b) for b in range(8)]
        return self.rng.sample(bits, 1 if self.rng.random() < 2 / 3 else 2)

    async def phase_deadline(self):
        """DEADLINE rewritten at random times near the frame length: each frame may commit or abort."""
        env = self.env
        # around the commit cycle, anywhere in the frame, or inside the begin
        latency = self.network_latency
        low, high = self.rng.choice(((latency - 400, latency + 400), (1, latency), (1, 60)))
        self.deadline = self.rng.randint(low, high)
        await env.set_deadline(self.deadline)
        self.start_background(scrub=False, deadlines=(low, high))
        first = self.env.board.masks_seen
        await self.burst(self.rng.randint(2, 4), classes=(20, 2, 1, 0), bad_rate=0.05, variants=ABORT_VARIANTS)
        await self.quiet("deadline")
        for mask, prediction in self.env.board.history[first:]:
            if prediction.variant.get("abort") and mask.fallback:
                self.stats["deadline_frame_abort"] += 1
            elif not mask.fallback:
                self.stats["deadline_frame_commit"] += 1
        self.deadline = env.regs.get("LNTL_DEADLINE_RESET")
        await env.set_deadline(self.deadline)
        aborted = self.in_bypass()
        self.stats["deadline_abort" if aborted else "deadline_commit"] += 1

    async def phase_reload(self):
        """A load written while frames run, with a bad CRC one time in four."""
        env = self.env
        good = self.rng.random() < 0.75
        crc = image_crc(self.image) ^ (0 if good else 0x0100_0000)
        env.memory.load_image(LOAD_BASE, self.image)
        done = env.field("IRQ", "LOAD_DONE") | env.field("IRQ", "LOAD_FAIL")
        await env.write("IRQ_STATUS", done)
        await env.write("LOAD_ADDR", LOAD_BASE)
        await env.write("CRC_EXPECT", crc)
        held = self.rng.random() < 0.5
        self.start_background(stalls=False)
        if held:
            env.sink.ready_probability = 1.0
        if held:
            # two frames fill the mask slots behind a stalled output, two more wait in the intake
            stall = 2 * self.network_latency + 8_000
            env.sink.hold(stall)
            for _ in range(2):
                self.send()
            await env.source.idle.wait()
            await env.cycles(2 * self.network_latency + 2_000)
            if await env.status() & env.field("STATUS", "FRAME_BUSY"):
                self.problem("reload: a frame still runs behind the stalled output; the model order is unsure")
            env.board.call("start_load")
            await env.write("CTRL", env.field("CTRL", "LOAD"))
            for _ in range(2):
                self.send()
        else:
            first = self.send()
            await first.done.wait()
            await env.cycles(self.rng.randint(0, self.network_latency))
            env.board.call("start_load")
            await env.write("CTRL", env.field("CTRL", "LOAD"))
            for _ in range(self.rng.randint(1, 3)):
                self.send()
        env.load_started = env.clock_reset.cycle()
        await env.wait_masks()
        busy = env.field("STATUS", "LOAD_BUSY") | env.field("STATUS", "LOAD_PENDING")
        if not await env.status() & busy:
            self.problem("reload: the load ended before the frames sent behind it had their masks")
        ok, cycles = await env.wait_load()
        env.board.call("finish_load", self.image, crc, False)
        model_ok = env.board.settle()[0]
        if ok != model_ok or ok != good:
            self.problem(f"reload: load outcome {ok}, model {model_ok}, CRC {'good' if good else 'bad'}")
        self.stats["reload_held" if held else "reload_running"] += 1
        env.log.info("load under traffic (%s output) took %d cycles, ok %s", "held" if held else "running",
                     cycles, ok)
        await self.quiet("reload")

    async def phase_reset(self):
        """A reset while frames enter, run and leave behind random backpressure, and a frame in the first
        cycle after it."""
        env = self.env
        env.sink.ready_probability = self.rng.choice((1.0, 0.5, 0.15))
        env.source.gap_probability = self.rng.choice((0.0, 0.3))
        count = self.rng.randint(2, 5)
        for _ in range(count):
            self.send(classes=(10, 2, 0, 0))
        await env.cycles(self.rng.randint(10, count * self.network_latency))
        lost = env.board.outstanding()
        env.sink.hold(0)
        await env.reset_block()
        self.records = []
        self.last_read = {}
        self.latency_seen = 0
        self.deadline = env.regs.get("LNTL_DEADLINE_RESET")
        self.scrub_interval = env.regs.get("LNTL_SCRUB_INTERVAL_RESET")
        self.scrub_en = False
        self.send()
        self.stats["reset"] += 1
        env.log.info("reset with %d of %d frames without a mask", lost, count)
        await self.quiet("reset")

    async def run(self, phases):
        for name in phases:
            await getattr(self, f"phase_{name}")()
            await self.measure_latency()
            await self.reload_if_bypass()
        self.env.log.info("stress figures: %s", dict(sorted(self.stats.items())))


async def stress(dut, name, weights, length, required=(), warm=16):
    """A run of `length` phases drawn with the given weights, and the `required` ones at random places,
    after a warm-up of `warm` frames."""
    seed = run_seed(name)
    rng = random.Random(seed)
    dut._log.info("stress seed %d from COCOTB_RANDOM_SEED %s", seed, os.environ.get("COCOTB_RANDOM_SEED"))
    phase_count = length + len(required)
    bound = LOAD_CYCLES * (phase_count + 2) + 400_000 * phase_count + (warm + 16) * FRAME_CYCLES
    env = await start_env(dut, bound_cycles=bound, seed=seed % 10_000, stall_cycles=60_000)
    image = stimulus.weights_image("a")
    await env.load(image, expect_ok=True)
    runner = Stress(env, rng, image)
    env.board.detach()
    for _ in range(warm):
        runner.send()
    await runner.quiet("warm-up")
    await runner.measure_latency()
    phases = rng.choices(list(weights), weights=list(weights.values()), k=length)
    for phase in required:
        phases.insert(rng.randint(0, len(phases)), phase)
    env.log.info("phases: %s", phases)
    await runner.run(phases)
    env.check()
    assert not runner.problems, f"{len(runner.problems)} problems, first: {runner.problems[0]}"


@cocotb.test()
async def stress_traffic(dut):
    """Backpressure, input gaps and bursts, register traffic, host flushes, sequence steps and bad frames."""
    await stress(dut, "stress_traffic", {"traffic": 1}, 5)


@cocotb.test()
async def stress_errors(dut):
    """KV and weight errors at random pages, layers and lines, under traffic."""
    await stress(dut, "stress_errors", {"kv_error": 3, "weight_error": 2, "traffic": 1}, 6, warm=32)


@cocotb.test()
async def stress_deadline(dut):
    """DEADLINE near the frame length, rewritten during frames, under traffic."""
    await stress(dut, "stress_deadline", {"deadline": 3, "traffic": 1}, 5)


@cocotb.test()
async def stress_reload(dut):
    """Loads written while frames run or wait behind a stalled output, and resets in mid-traffic."""
    await stress(dut, "stress_reload", {"reload": 2, "traffic": 1}, 3, required=["reset"])


@cocotb.test()
async def stress_mixed(dut):
    """Every phase kind in a random order."""
    weights = {"traffic": 2, "kv_error": 2, "weight_error": 1, "deadline": 2, "reload": 1, "reset": 1}
    await stress(dut, "stress_mixed", weights, 7)
