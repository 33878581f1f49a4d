import collections
import copy
import itertools
import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge
from lntl_model import EVENTS, GF_LINE, IMAGE_LINES, LAYER_BASE, LAYER_LINES, PAGE_SLOTS, decode_line
import secded

import stimulus
from in_flight import InFlightEngine, merge_branches
from ram_access import check_bit, kv_line_of, slot_words, word_bit
from top_env import TopEnv, write_figures

SEED = 0x1F_F11E
FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
ROUND_CYCLES = 20_000
MAX_BRANCHES = 32

# Injections stop this many cycles before the measured frame length, so that each lands before the
# handoff of its frame even when the frame runs a few cycles short.
HANDOFF_MARGIN = 400

# Cycles of each step after dispatch, from the budget table of the specification. They only aim
# part of the injections near the read of their word and are scaled to the measured frame length.
BUDGET_EMBED = 256
BUDGET_NORM = 35
BUDGET_QKV = 768
BUDGET_ATTENTION = 560
BUDGET_WO = 256
BUDGET_LAYER = 2_738
BUDGET_FRAME = 11_498
AIM_SPREAD = 300

# weight lines within a layer
LAYER_QKV = (2, 386)
LAYER_WO = (386, 514)
LAYER_G2 = (514, 516)
LAYER_W1 = (516, 772)
LAYER_W2 = (772, 1028)


# LOG KEYS
def record_key(record):
    """Fields of a log record that the model predicts. KV word records keep the frame number, which
    tells in which frame the word was found."""
    kind = record["kind"]
    if kind in ("EvKvCe", "EvKvUe"):
        return (kind, record["layer"], record["where"], record["word"], record["seq"])
    if kind in ("EvKvRetire", "EvKvWbDrop"):
        return (kind, record["layer"], record["where"] >> 5)
    if kind in ("EvWCe", "EvWUe"):
        return (kind, record["where"], record["word"], record["seq"])
    if kind in ("EvWScrubUe", "EvWWbDrop"):
        return (kind, record["where"], record["word"])
    return (kind, record["seq"])


def model_record_key(entry):
    kind, layer, page, _half, line, word, seq = entry
    seq = (seq or 0) & 0xFFFF
    if kind in ("EvKvCe", "EvKvUe"):
        return (kind, layer, page << 5 | line, word, seq)
    if kind in ("EvKvRetire", "EvKvWbDrop"):
        return (kind, layer, page)
    if kind in ("EvWCe", "EvWUe"):
        return (kind, line, word, seq)
    if kind in ("EvWScrubUe", "EvWWbDrop"):
        return (kind, line, word)
    return (kind, seq)


# FRAME TIMING ESTIMATES
def scale(cycle, latency):
    return int(cycle * latency / BUDGET_FRAME)


def layer_start(layer):
    return BUDGET_EMBED + layer * BUDGET_LAYER


def pass_cycle(layer):
    return layer_start(layer) + BUDGET_NORM + BUDGET_QKV + BUDGET_ATTENTION // 2


def weight_read_cycle(line):
    """Estimated cycle after dispatch at which the weight stream reads a line, two cycles a line."""
    if line < LAYER_BASE:
        return 4 + 2 * line
    if line >= GF_LINE:
        return layer_start(4) + 2 * (line - GF_LINE)
    layer, offset = divmod(line - LAYER_BASE, LAYER_LINES)
    start = layer_start(layer)
    if offset < LAYER_QKV[0]:
        return start
    if offset < LAYER_WO[0]:
        return start + BUDGET_NORM + 2 * (offset - LAYER_QKV[0])
    wo_start = start + BUDGET_NORM + BUDGET_QKV + BUDGET_ATTENTION
    if offset < LAYER_G2[0]:
        return wo_start + 2 * (offset - LAYER_WO[0])
    ffn_start = wo_start + BUDGET_WO + BUDGET_NORM
    if offset < LAYER_W1[0]:
        return ffn_start - BUDGET_NORM
    return ffn_start + 2 * (offset - LAYER_W1[0])


def frame_phase(cycle, latency):
    """Step of the frame that an injection cycle falls in, by the budget estimate."""
    cycle = cycle * BUDGET_FRAME / latency
    if cycle < BUDGET_EMBED:
        return "embed"
    if cycle >= layer_start(4):
        return "head"
    layer, offset = divmod(cycle - BUDGET_EMBED, BUDGET_LAYER)
    steps = (("QKV", BUDGET_NORM + BUDGET_QKV), ("attention", BUDGET_ATTENTION), ("Wo", BUDGET_WO))
    for name, length in steps:
        if offset < length:
            return f"layer {int(layer)} {name}"
        offset -= length
    return f"layer {int(layer)} FFN"


def weight_region(line):
    if line < LAYER_BASE:
        return "W_in"
    if line >= GF_LINE:
        return "head"
    layer, offset = divmod(line - LAYER_BASE, LAYER_LINES)
    for name, (low, high) in (("QKV", LAYER_QKV), ("Wo", LAYER_WO), ("W1", LAYER_W1), ("W2", LAYER_W2)):
        if low <= offset < high:
            return f"layer {layer} {name}"
    return f"layer {layer} gain"


# INJECTIONS
class Injection:
    __slots__ = ("ident", "kind", "target", "flip", "positions", "cycle", "aimed", "phase", "outcome", "round")

    def __init__(self, ident, kind, target, flip, positions):
        self.ident = ident
        self.kind = kind
        self.target = target
        self.flip = flip
        self.positions = positions
        self.cycle = None
        self.aimed = None
        self.phase = None
        self.outcome = None
        self.round = None

    def describe(self):
        return (f"#{self.ident} {self.kind} {self.target}, bits {self.positions}, cycle {self.cycle} after the "
                f"last input beat ({self.phase}, {'aimed at the read' if self.aimed else 'uniform'})")


def split_positions(positions):
    data = tuple(p for p in positions if p < 256)
    check = tuple(p - 256 for p in positions if p >= 256)
    return data, check


def pending_weight_ue(engine):
    """Weight lines with an uncorrectable word that the model's stream has not read yet."""
    lines = []
    for line in range(IMAGE_LINES):
        raw = engine.wgt_ram.get(line)
        if raw != engine._shadow.get(line) and secded.UNCORRECTABLE in decode_line(*raw)[0]:
            lines.append(line)
    return lines


class InFlight:
    """Rounds of one frame each: words flipped in the RAM models at random cycles of the frame, and
    the frame checked against the model with each flip read in the frame or after it."""

    def __init__(self, env, rng, image, features, first_seq):
        self.env = env
        self.rng = rng
        self.image = image
        self.features = features
        self.feature_index = 0
        self.seq = first_seq
        self.latency = BUDGET_FRAME
        self.records = []
        self.problems = []
        self.errors_seen = 0
        self.injections = []
        self.rounds = 0
        self.reloads = 0
        env.board.max_branches = MAX_BRANCHES

    def problem(self, text):
        self.env.log.error(text)
        self.problems.append(text)

    def reference(self):
        return self.env.board.candidates[0]

    def next_feature(self):
        feat = self.features[self.feature_index % len(self.features)]
        self.feature_index += 1
        return feat

    async def plain_frames(self, count):
        for _ in range(count):
            self.env.send_frame(self.seq & 0xFFFF, self.next_feature())
            self.seq += 1
        await self.quiet("plain frames", [])

    # DRAWS
    def error_positions(self, word, double):
        bits = [word_bit(word, b) for b in range(64)] + [check_bit(word, b) for b in range(8)]
        return sorted(self.rng.sample(bits, 2 if double else 1))

    def draw_kv(self, double):
        engine = self.reference()
        kv = engine.kv
        layer = self.rng.randrange(len(kv.tables))
        table = kv.tables[layer]
        closed = [entry for entry in table.closed if entry.mask]
        ping = table.ping if table.ping is not None and table.ping.mask else None
        probe = copy.deepcopy(kv)
        probe.begin(self.seq & 0xFFFF)
        pong = probe.tables[layer].pong
        pages = [(entry, "closed") for entry in closed] + ([(ping, "ping")] if ping else [])
        roles = {"closed": 4 if closed else 0, "ping": 3 if ping else 0, "pong": 2 if pong is not None else 0,
                 "invalid": 1 if pages else 0}
        role = self.rng.choices(list(roles), weights=list(roles.values()))[0]
        if role == "pong":
            page = pong
            slot = self.rng.choice([self.seq % PAGE_SLOTS] + ([s for s in range(PAGE_SLOTS) if ping.mask >> s & 1]
                                                              if ping else []))
        else:
            if role == "invalid":
                entry, role = self.rng.choice(pages)
                invalid = [s for s in range(PAGE_SLOTS) if not entry.mask >> s & 1]
            else:
                entry = self.rng.choice(closed) if role == "closed" else ping
                invalid = []
            page = entry.page
            if invalid:
                slot = self.rng.choice(invalid)
                role += " invalid slot"
            else:
                slot = self.rng.choice([s for s in range(PAGE_SLOTS) if entry.mask >> s & 1])
        head = self.rng.randrange(4)
        half = self.rng.choice("kv")
        line = kv_line_of(head, slot)
        word = self.rng.choice(slot_words(slot))
        positions = self.error_positions(word, double)
        data, check = split_positions(positions)
        target = f"layer {layer} {role} page {page} {half.upper()} head {head} slot {slot} line {line} word {word}"
        flip = ("kv", half, page, line, data, check)
        injection = Injection(None, f"kv {'double' if double else 'single'}", target, flip, positions)
        injection.aimed = pass_cycle(layer)
        return injection

    def draw_weight(self, double, region):
        """A word in region 0 (W_in), 1 to 4 (layers 0 to 3) or 5 (gf and W_out)."""
        if region == 0:
            line = self.rng.randrange(LAYER_BASE)
        elif region == 5:
            line = self.rng.randrange(GF_LINE, IMAGE_LINES)
        else:
            line = LAYER_BASE + (region - 1) * LAYER_LINES + self.rng.randrange(LAYER_LINES)
        word = self.rng.randrange(4)
        positions = self.error_positions(word, double)
        data, check = split_positions(positions)
        target = f"line {line} ({weight_region(line)}) word {word}"
        flip = ("weight", line, data, check)
        injection = Injection(None, f"weight {'double' if double else 'single'}", target, flip, positions)
        injection.aimed = weight_read_cycle(line)
        return injection

    def draw_cycle(self, injection):
        """Half the cycles are uniform over the frame, half within AIM_SPREAD of the estimated read."""
        high = self.latency - HANDOFF_MARGIN
        if self.rng.random() < 0.5:
            injection.cycle = self.rng.randint(1, high)
            injection.aimed = False
        else:
            centre = scale(injection.aimed, self.latency)
            injection.cycle = min(max(centre + self.rng.randint(-AIM_SPREAD, AIM_SPREAD), 1), high)
            injection.aimed = True
        injection.phase = frame_phase(injection.cycle, self.latency)

    # ROUNDS
    async def round(self, kv=None, weight=None, region=None):
        """One frame with a KV flip, a weight flip or both. kv and weight are None, "single" or "double",
        and region is the weight region of draw_weight."""
        env = self.env
        engine = self.reference()
        if engine.bypass or not engine.weights_valid or pending_weight_ue(engine):
            raise AssertionError("a round needs a network frame with no uncorrectable weight word left")
        injections = []
        if kv is not None:
            injections.append(self.draw_kv(kv == "double"))
        if weight is not None:
            injections.append(self.draw_weight(weight == "double", region))
        for injection in injections:
            self.draw_cycle(injection)
        if len(injections) == 2 and weight == "double" and injections[0].cycle > injections[1].cycle:
            # the KV flip goes first, so that it never lands after the abort of its frame
            injections[0].cycle, injections[1].cycle = injections[1].cycle, injections[0].cycle
            for injection in injections:
                injection.phase = frame_phase(injection.cycle, self.latency)
        for injection in injections:
            injection.ident = len(self.injections)
            injection.round = self.rounds
            self.injections.append(injection)
            env.log.info("round %d, frame %#06x: %s", self.rounds, self.seq & 0xFFFF, injection.describe())

        variants = []
        for choice in itertools.product(("in frame", "later"), repeat=len(injections)):
            early = tuple(i.flip for i, c in zip(injections, choice) if c == "in frame")
            late = tuple(i.flip for i, c in zip(injections, choice) if c == "later")
            tags = tuple((i.ident, c) for i, c in zip(injections, choice))
            variants.append({"early": early, "late": late, "tags": tags})
        item = env.send_frame(self.seq & 0xFFFF, self.next_feature(), variants=variants)
        self.seq += 1
        await item.done.wait()
        start = env.clock_reset.cycle()
        clk = env.clock_reset.clk
        for injection in sorted(injections, key=lambda i: i.cycle):
            await env.clock_reset.wait(max(start + injection.cycle - env.clock_reset.cycle(), 1))
            await FallingEdge(clk)
            if env.board.outstanding() == 0:
                self.problem(f"round {self.rounds}: the frame's mask left before injection #{injection.ident}")
            flip = injection.flip
            if flip[0] == "kv":
                env.ram.flip_kv(flip[1], flip[2], flip[3], injection.positions)
            else:
                env.ram.flip_weight(flip[1], injection.positions)
        await self.quiet(f"round {self.rounds}", injections)
        self.rounds += 1

    async def quiet(self, stage, injections):
        """Wait for the frame-end work, keep the model branches whose counters and log agree with the
        registers, and reload when the chosen branch is in bypass."""
        env = self.env
        board = env.board
        await env.wait_frame_quiet()
        for text in board.errors[self.errors_seen:]:
            self.problem(f"{stage}: {text}; injections {[i.describe() for i in injections]}")
        self.errors_seen = len(board.errors)
        self.records += await env.drain_log(limit=32)
        seen = await env.counters()
        lost = await env.read("LOG_LOST")
        got = collections.Counter(record_key(record) for record in self.records)
        matching = []
        differences = []
        for candidate in board.candidates:
            counters = {name: (seen[name], candidate.counters[name]) for name in EVENTS
                        if seen[name] != candidate.counters[name]}
            want = collections.Counter(model_record_key(entry) for entry in candidate.log)
            extra = got - want
            log_ok = not extra and sum(want.values()) == sum(got.values()) + lost
            if not counters and log_ok:
                matching.append(candidate)
            else:
                differences.append((candidate.outcomes[-len(injections):] if injections else [], counters,
                                    dict(extra), dict(want - got)))
        if len(board.candidates) >= MAX_BRANCHES:
            self.problem(f"{stage}: {len(board.candidates)} model branches, the scoreboard may have dropped one")
        if not matching:
            self.problem(f"{stage}: no model outcome agrees with the counters and the log, LOG_LOST {lost}; "
                         f"(outcomes, counters seen and model, records not in the model, model records not "
                         f"seen): {differences}; injections {[i.describe() for i in injections]}")
        else:
            board.candidates = merge_branches(matching)
        engine = self.reference()
        if not engine.bypass and engine.weights_valid:
            latency = await env.read("LAT_LAST")
            if not board.history[-1][0].fallback:
                self.latency = latency
        env.log.info("%s: %d masks, %d branches, %d free and %d retired pages, outcomes %s", stage,
                     board.masks_seen, len(board.candidates), len(engine.kv.free), len(engine.kv.retired),
                     engine.outcomes[-len(injections):] if injections else [])
        if engine.weights_valid and pending_weight_ue(engine):
            # an uncorrectable word that the frame read before its flip aborts the next frame
            await self.plain_frames(1)
        elif engine.bypass or engine.scrub_bypass or not engine.weights_valid:
            await env.load(self.image, expect_ok=True)
            self.reloads += 1

    def summary(self, name):
        """Outcome of every injection, from the branch left at the end, and the counts by kind."""
        final = dict(self.reference().outcomes)
        for candidate in self.env.board.candidates[1:]:
            for ident, outcome in candidate.outcomes:
                if final.get(ident) != outcome:
                    final[ident] = "undecided"
        table = collections.Counter()
        for injection in self.injections:
            injection.outcome = final.get(injection.ident, "missing")
            table[(injection.kind, injection.outcome)] += 1
            self.env.log.info("%s: outcome %s", injection.describe(), injection.outcome)
        figures = {
            "rounds": self.rounds,
            "reloads": self.reloads,
            "injections": {f"{kind}, {outcome}": count for (kind, outcome), count in sorted(table.items())},
            "phases": sorted({f"{i.kind}: {i.phase}" for i in self.injections}),
        }
        self.env.log.info("%s figures: %s", name, figures)
        write_figures(f"errors_in_flight_{name}", figures)


async def start(dut, name, bound):
    seed = SEED ^ zlib.crc32(name.encode())
    rng = random.Random(seed)
    dut._log.info("seed %d", seed)
    env = TopEnv(dut, InFlightEngine(), seed=seed % 10_000)
    await env.start(bound)
    image = stimulus.weights_image("a")
    await env.load(image, expect_ok=True)
    return env, rng, image


async def finish(runner, name):
    runner.summary(name)
    runner.env.check()
    assert not runner.problems, f"{len(runner.problems)} problems, first: {runner.problems[0]}"


# TESTS
KV_ROUNDS = 26
WEIGHT_ROUNDS = 21
WEIGHT_REGIONS = 6


@cocotb.test()
async def kv_errors_in_flight(dut):
    """Single and double KV errors in closed pages, pings, pongs and invalid slots of every layer, each
    flipped at a random cycle of a running frame."""
    bound = LOAD_CYCLES + (KV_ROUNDS + 12) * ROUND_CYCLES
    env, rng, image = await start(dut, "kv_errors_in_flight", bound)
    # the first frames take slots 10 to 15, so that a closed page appears after six frames
    runner = InFlight(env, rng, image, stimulus.features("tones_a"), 0x2A3A)
    await runner.plain_frames(8)
    for index in range(KV_ROUNDS):
        await runner.round(kv="double" if index % 2 else "single")
    await finish(runner, "kv")


@cocotb.test()
async def weight_errors_in_flight(dut):
    """Single and double weight errors in every section of the image, each flipped at a random cycle of a
    running frame, half of them in frames that also take a KV flip."""
    bound = (WEIGHT_ROUNDS + 2) * (LOAD_CYCLES + ROUND_CYCLES) + 8 * FRAME_CYCLES
    env, rng, image = await start(dut, "weight_errors_in_flight", bound)
    runner = InFlight(env, rng, image, stimulus.features("tones_b"), 0x713C)
    await runner.plain_frames(6)
    # every region twice with a single-bit error and once with a double-bit one, the rest at random
    regions = range(WEIGHT_REGIONS)
    plan = [("single", r) for r in regions] * 2 + [("double", r) for r in regions]
    for _ in range(WEIGHT_ROUNDS - len(plan)):
        plan.append((rng.choice(("single", "double")), rng.randrange(WEIGHT_REGIONS)))
    rng.shuffle(plan)
    for index, (kind, region) in enumerate(plan):
        await runner.round(kv=rng.choice(("single", "double")) if index % 2 else None, weight=kind, region=region)
    await finish(runner, "weight")
