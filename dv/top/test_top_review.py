import collections
import copy
import random

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

import stimulus
from flush_order import FlushOrder
from ram_access import kv_line_of, word_bit
from lntl_model import IMAGE_LINES, PAGE_SLOTS
from top_env import LOAD_BASE, image_crc, start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
SCRUB_LINE = 5  # a W_in row, reached early in a scrub pass
SCRUB_INTERVAL = 2
SCRUB_WINDOW = 3_000  # cycles the calibration waits for the scrubber's record
SMALL_DEADLINE = 2
CALIBRATION_DEADLINE = 100  # expires after the begin and before the first KV pass
SEQ_IDLE = 0
SEQ_ABORT = 2
TABLE_IDLE = 0
STREAM_LINE = 128 + 2 * 1028 + 2 + 40  # a row of Wq in layer 2
RESTART_LINE = 0
LOAD_MIDWAY = 8_000  # cycles into a load, long after the loader wrote line 0
RESTART_WINDOW = 1_000  # far shorter than a scrub pass
STAGE_SEQ = 100
STAGE_WAIT = 29  # cycles from the held first beat to the second FLUSH write
STREAM_SEED = 0x5EA1
STREAM_FRAMES = 18
STREAM_HOLD = (100, 20_000)  # mask output holds in cycles, some longer than a frame
STREAM_HOLD_GAP = (12_000, 30_000)  # longer than a frame, so that two holds never run into one
MIXED_SEED = 0x5EB2
MIXED_FRAMES = 20
MIXED_NEAR = (2, 6)  # cycles from a first beat to the access phase
MIXED_FAR = (7, 40)
MIXED_PORT_GAP = (2, 6)  # idle cycles at the port before a frame that must wait there
RESET_SEED = 0x5EB3
RESET_DROPPED = 2  # extra beats sent before the reset, of the five the frame has
RESET_GAP = 5  # sequence gap of the second frame after the reset


# HELPERS
def single(word):
    return [word_bit(word, 9)]


def double(word):
    return [word_bit(word, 9), word_bit(word, 40)]


async def expect_counters(env, names):
    env.board.settle()
    seen, differences = await env.compare_counters(names)
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


async def clear_model_and_counters(env, names):
    for name in names:
        await env.apb.write(env.regs.get("LNTL_COUNT_BASE") + 4 * env.regs.get(f"LNTL_EV_{name}"), 0)
    env.board.settle()
    model_name = {"W_SCRUB_UE": "EvWScrubUe", "W_CE": "EvWCe", "DEADLINE": "EvDeadline"}
    for candidate in env.board.candidates:
        for name in names:
            candidate.counters[model_name[name]] = 0


async def run_schedule(env, writes, length, watch="irq_o"):
    """APB transfers set up in chosen cycles counted from the next rising edge.

    writes holds (setup cycle, register name, value or None for a read). Returns the values read and
    the first cycle in which `watch` was high."""
    clk = env.clock_reset.clk
    signal = getattr(env.dut, watch)
    first_high = None
    reads = {}
    cycle = 0
    pending = sorted(writes, key=lambda item: item[0])
    await RisingEdge(clk)
    while cycle < length:
        if pending and pending[0][0] <= cycle:
            setup, name, value = pending.pop(0)
            assert setup == cycle, f"transfer for cycle {setup} set up in cycle {cycle}"
            write = value is not None
            data, error = await env.apb.transfer(env.reg(name), write, value or 0, aligned=True)
            assert not error, f"PSLVERR on {name}"
            if not write:
                reads[setup] = data
            cycle += 2
            if first_high is None and int(signal.value):
                first_high = cycle
            continue
        await RisingEdge(clk)
        cycle += 1
        if first_high is None and int(signal.value):
            first_high = cycle
    return reads, first_high


# SCRUBBER ERROR AGAINST A LOAD START
class LoadStartProbe:
    """Where a scrubber read of one line stands in the cycle of the load start: the cycle offset of the
    bypass request reaching the sequencer (the weight store's report registered once), and the
    state of the scrubber's read. Used to place and log the sweep only."""

    STATES = ("idle", "read", "wait", "check", "write")

    def __init__(self, env, line):
        self.env = env
        self.line = line
        self.seq = env.block.u_seq
        self.wmem = env.block.u_wmem
        self.scrub = env.block.u_wmem.u_scrub

    async def watch(self, length):
        clk = self.env.clock_reset.clk
        start = request = None
        state = None
        for cycle in range(length):
            await RisingEdge(clk)
            await ReadOnly()
            if request is None and int(self.wmem.scrub_ue.value):
                request = cycle + 1
            if start is None and int(self.seq.load_start.value):
                start = cycle
                ours = int(self.scrub.scrub_op.value) and int(self.scrub.target.value) == self.line
                state = self.STATES[int(self.scrub.state.value)] if ours else "other"
        relation = None if start is None or request is None else request - start
        return {"relation": relation, "scrubber": state}


@cocotb.test()
async def scrub_error_meets_load(dut):
    """An uncorrectable word found by the scrubber around a load start: after the load the next frame
    runs the network, because the load start drops the scrubber's bypass request."""
    image = stimulus.weights_image("a")
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=16 * LOAD_CYCLES + 20 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = 0x3400
    for feat in frames[:2]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_frame_quiet()
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.write("IRQ_ENABLE", env.field("IRQ", "ERROR"))
    scrub_en = env.field("CTRL", "SCRUB_EN")
    load = env.field("CTRL", "LOAD")

    async def prepare():
        env.inject_weight(SCRUB_LINE, double(1))
        await clear_model_and_counters(env, ["W_SCRUB_UE", "W_CE"])
        await env.write("IRQ_STATUS", 0xFFFF_FFFF)

    async def finish(load_cycle):
        """Wait for the load, then apply the scrubber's record (if any) and the load to the model."""
        env.load_started = load_cycle
        ok, _ = await env.wait_load()
        counters = await env.counters()
        found = counters["EvWScrubUe"]
        if found:
            for candidate in env.board.candidates:
                candidate.scrub([SCRUB_LINE])
        env.board.call("start_load")
        env.board.call("finish_load", image, image_crc(image), False)
        model_ok = env.board.settle()[0]
        assert ok and model_ok, f"reload failed (seen {ok}, model {model_ok})"
        await expect_counters(env, ["EvWScrubUe", "EvWCe"])
        return found

    # calibration: the cycle, counted from the SCRUB_EN write, in which the scrubber's record raises irq_o
    await prepare()
    _, detected = await run_schedule(env, [(0, "CTRL", scrub_en)], SCRUB_WINDOW)
    assert detected is not None, f"no scrubber record within {SCRUB_WINDOW} cycles of SCRUB_EN"
    await env.write("CTRL", 0)
    start = env.clock_reset.cycle()
    await env.write("CTRL", load)
    found = await finish(start)
    assert found == 1, f"{found} scrubber records of line {SCRUB_LINE} in the calibration"
    env.send_frame(seq, frames[2])
    seq += 1
    await env.wait_frame_quiet()
    env.log.info("scrubber record seen on irq_o %d cycles after SCRUB_EN", detected)

    # the LOAD write swept across the scrubber's read of the line
    probe = LoadStartProbe(env, SCRUB_LINE)
    outcomes = []
    failures = []
    for offset in range(max(detected - 12, 4), detected + 5):
        await prepare()
        schedule = [
            (0, "CTRL", scrub_en),
            (offset, "CTRL", scrub_en | load),
            (offset + 6, "STATUS", None),
            (offset + 10, "CTRL", 0),  # scrubber parked at line 0 for the next point
        ]
        start = env.clock_reset.cycle() + offset
        watching = cocotb.start_soon(probe.watch(offset + 14))
        reads, irq = await run_schedule(env, schedule, offset + 14)
        where = await watching
        busy = env.field("STATUS", "LOAD_BUSY") | env.field("STATUS", "LOAD_PENDING")
        assert reads[offset + 6] & busy, f"load not pending or busy after the LOAD write (offset {offset})"
        found = await finish(start)
        feat = frames[3 + len(outcomes)]
        kept = copy.deepcopy(env.board.engine)
        env.send_frame(seq, feat)
        await env.wait_frame_quiet()
        mask = env.board.history[-1][0]
        outcomes.append((offset, found, irq, mask.fallback, where["relation"], where["scrubber"]))
        if mask.fallback:
            # Follow the block into bypass in the model, so that later points are still checked bit-exactly.
            kept.scrub_bypass = True
            replay = kept.frame(seq, feat)
            env.board.candidates = [kept]
            failures.append(f"LOAD write {offset} cycles after SCRUB_EN (scrubber record {found}): "
                            f"mask {mask.seq:#06x} after the load has fallback 1, network expected "
                            f"(a model with the bypass request kept gives this mask: {replay.data == mask.data})")
        seq += 1
    env.log.info("LOAD offset, scrubber records, irq_o cycle, fallback of the next mask, bypass request "
                 "against the load start (cycles), scrubber read at the load start: %s", outcomes)
    same_cycle = [point for point in outcomes if point[4] == 0]
    in_flight = [point for point in outcomes if point[5] in ("read", "wait")]
    env.log.info("request in the load start cycle: %s; read of line %d in flight at the load start: %s",
                 same_cycle, SCRUB_LINE, in_flight)
    assert not failures, " | ".join(failures)
    assert {point[1] for point in outcomes} == {0, 1}, (
        f"the sweep did not cross the scrubber's read of line {SCRUB_LINE}: {outcomes}"
    )
    assert same_cycle, f"no point has the bypass request in the cycle of the load start: {outcomes}"
    assert in_flight, f"no point has the scrubber's read in flight at the load start: {outcomes}"
    env.check()


# HOST FLUSH ON A FRAME ABORTED AHEAD OF ITS BEGIN
@cocotb.test()
async def flush_on_aborted_frame(dut):
    """A host flush carried by a frame whose deadline expires behind the previous frame's cache work:
    the flush still applies, so the frames after the reload attend an empty cache."""
    image = stimulus.weights_image("b")
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 16 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)

    # a closed page with slots 12..15 and a ping with slots 0 and 1 in every layer
    seq = 0x300C
    for feat in frames[:6]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_frame_quiet()
    engine = env.board.engine
    closed = engine.kv.tables[0].closed[-1]
    assert closed.mask == 0xF000, f"closed page of layer 0 holds slots {closed.mask:#06x}"
    ping = engine.kv.tables[1].ping
    assert ping is not None and ping.mask == 0x0003, "layer 1 ping does not hold slots 0 and 1"

    # frame-end work of the next frame: six write-backs in layer 0 and a retired ping in layer 1
    for head in range(3):
        for slot in (12, 14):
            env.inject_kv("k", closed.page, kv_line_of(head, slot), single(0))
    env.inject_kv("k", ping.page, kv_line_of(1, 0), double(0))
    env.board.settle()
    retired_before = set(engine.kv.retired)

    env.send_frame(seq, frames[6])
    seq += 1
    await env.source.idle.wait()
    await env.cycles(8)
    await env.set_deadline(SMALL_DEADLINE)
    await env.host_flush()
    flushed_seq = seq
    env.send_frame(seq, frames[7], flush=True, abort=True, passes=0)
    seq += 1
    await env.wait_frame_quiet()
    await env.set_deadline(env.regs.get("LNTL_DEADLINE_RESET"))
    engine = env.board.engine
    assert engine.kv.retired - retired_before, "the model retired no page after the uncorrectable ping word"
    flushed = env.board.history[-1][0]
    assert flushed.seq == flushed_seq and flushed.fallback, f"mask {flushed.seq:#06x} of the aborted frame"
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire", "EvKvWbDrop", "EvDeadline"])

    await env.load(image, expect_ok=True)
    for feat in frames[8:11]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_frame_quiet()
    first = env.board.history[-3][1]
    assert all(not heads for layer in first.window for heads in layer), (
        f"model window of the first frame after the flush is not empty: {first.window}"
    )
    env.check()


# HOST FLUSH WITH THE ABORT SWEPT ACROSS THE BEGIN
class BeginProbe:
    """Cycles, counted from the dispatch of the next frame, of its KV begin, the last cycle of the
    begin's page operations, and the cycle in which the sequencer decides to abort, each None if it
    did not happen before the frame ended. The probe only places and logs the sweep; every
    expected value comes from the model."""

    def __init__(self, env):
        self.env = env
        self.seq = env.block.u_seq
        self.table = env.block.u_kvpage.u_table

    async def watch(self, limit=40_000):
        clk = self.env.clock_reset.clk
        dispatch = taken = last = abort = None
        cycle = 0
        begun_before = 1
        table_before = TABLE_IDLE
        while cycle < limit:
            await RisingEdge(clk)
            await ReadOnly()
            if dispatch is None:
                if int(self.seq.dispatch.value):
                    dispatch = cycle
                    begun_before = 0
                cycle += 1
                continue
            begun = int(self.seq.begun_q.value)
            table = int(self.table.state_q.value)
            if begun and not begun_before:
                taken = cycle - 1
            if abort is None and int(self.seq.state_q.value) == SEQ_ABORT:
                abort = cycle - 1
            if taken is not None and last is None and table == TABLE_IDLE and table_before != TABLE_IDLE:
                last = cycle - 1
            begun_before = begun
            table_before = table
            cycle += 1
            if (abort is not None and last is not None) or int(self.seq.state_q.value) == SEQ_IDLE:
                return {name: None if value is None else value - dispatch
                        for name, value in (("taken", taken), ("last", last), ("abort", abort))}
        raise AssertionError(f"probe saw dispatch {dispatch}, begin {taken}, end {last}, abort {abort}")


@cocotb.test()
async def flush_abort_sweep(dut):
    """The host flush case with the deadline placed so that the abort falls in every cycle from before
    the KV cache takes the begin to after its last page operation. Each point is followed by a
    reload and a network frame that must attend an empty cache, checked bit-exactly."""
    image = stimulus.weights_image("b")
    frames = iter(stimulus.features("tones_b"))
    env = await start_env(dut, bound_cycles=60 * (LOAD_CYCLES + 3 * FRAME_CYCLES))
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.load(image, expect_ok=True)
    probe = BeginProbe(env)
    seq = 0x6A05
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()

    async def point(deadline):
        """A frame on the next logical page, the flushed frame with the deadline, a reload, then a
        network frame whose model window must be empty. Returns the probe's cycles and the
        scoreboard errors of the point."""
        nonlocal seq
        errors = len(env.board.errors)
        seq += PAGE_SLOTS - 1  # a gap, so the begin closes a page in every layer
        env.send_frame(seq, next(frames))
        seq += 1
        await env.source.idle.wait()
        await env.cycles(8)
        await env.set_deadline(deadline)
        await env.host_flush()
        watching = cocotb.start_soon(probe.watch())
        env.send_frame(seq, next(frames), flush=True, abort=True, passes=0)
        seq += 1
        timing = await watching
        await env.wait_frame_quiet()
        await env.set_deadline(reset_deadline)
        flushed = env.board.history[-1][0]
        assert flushed.fallback, f"frame {flushed.seq:#06x} with deadline {deadline} was not aborted"
        env.board.engine.kv.check()
        await env.load(image, expect_ok=True)
        env.send_frame(seq, next(frames))
        seq += 1
        await env.wait_frame_quiet()
        after = env.board.history[-1][1]
        assert all(not heads for layer in after.window for heads in layer), (
            f"model window after the flush at deadline {deadline} is not empty: {after.window}"
        )
        return timing, env.board.errors[errors:]

    # calibration: the begin undisturbed, the abort well after it
    calibration, errors = await point(CALIBRATION_DEADLINE)
    assert not errors, f"calibration point: {errors[0]}"
    taken = calibration["taken"]
    span = calibration["last"] - taken
    env.log.info("begin taken %d cycles after dispatch, page operations for %d cycles", taken, span)
    assert taken > 1, "the begin was taken at once, so no deadline lands before it"

    outcomes = []
    failures = []
    for deadline in range(1, taken + span + 3):
        timing, errors = await point(deadline)
        position = None if timing["abort"] is None else timing["abort"] - taken
        outcomes.append((deadline, position, timing["taken"], timing["last"]))
        if errors:
            failures.append(f"deadline {deadline} (abort at {position} from the begin): {errors[0]}")
    env.log.info("deadline, abort cycle against the undisturbed begin, begin taken, last page operation "
                 "(cycles from dispatch): %s", outcomes)
    positions = {position for _, position, _, _ in outcomes}
    wanted = set(range(-1, span + 2))
    assert wanted <= positions, f"abort positions {sorted(wanted - positions)} around the begin not reached"
    assert not failures, " | ".join(failures)
    await expect_counters(env, ["EvDeadline", "EvSeqGap", "EvSeqFlush", "EvKvCe", "EvKvUe"])
    assert env.board.masks_seen == env.board.frames_queued == len(env.sink.masks), (
        f"{len(env.sink.masks)} masks for {env.board.frames_queued} frames"
    )
    env.check()


# UNCORRECTABLE WEIGHT WORD REPORTED ONCE
async def pop_log(env):
    """Every record in the error log as (kind, line, word)."""
    get = env.regs.get
    records = []
    for _ in range(40):
        if not await env.read("LOG_COUNT"):
            return records
        word0 = await env.read("LOG_DATA0")
        await env.read("LOG_DATA1")
        records.append((
            (word0 & get("LNTL_LOG_DATA0_KIND_MASK")) >> get("LNTL_LOG_DATA0_KIND_SHIFT"),
            (word0 & get("LNTL_LOG_DATA0_WHERE_MASK")) >> get("LNTL_LOG_DATA0_WHERE_SHIFT"),
            (word0 & get("LNTL_LOG_DATA0_WORD_MASK")) >> get("LNTL_LOG_DATA0_WORD_SHIFT"),
        ))
    raise AssertionError("error log did not empty after 40 records")


def model_records(env, since):
    """The model's weight records after index `since` of its log, as (kind, line, word)."""
    out = []
    for kind, _layer, _page, _half, line, word, _seq in env.board.engine.log[since:]:
        if kind in WEIGHT_REGISTERS:
            out.append((env.regs.get("LNTL_EV_" + WEIGHT_REGISTERS[kind]), line, word))
    return out


WEIGHT_REGISTERS = {"EvWCe": "W_CE", "EvWUe": "W_UE", "EvWScrubUe": "W_SCRUB_UE", "EvWWbDrop": "W_WB_DROP"}
WEIGHT_EVENTS = list(WEIGHT_REGISTERS)


@cocotb.test()
async def weight_ue_reported_once(dut):
    """An uncorrectable weight word found by the scrubber, and later one found by the weight stream, is
    reported once (one count, one log record, one ERROR interrupt) and clears WEIGHTS_VALID, so the
    scrubber stops. A load with a matching CRC sets WEIGHTS_VALID and the scrubber starts again at
    line 0. Every expected value comes from the model."""
    image = stimulus.weights_image("a")
    crc = image_crc(image)
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=6 * LOAD_CYCLES + 12 * FRAME_CYCLES + 400_000)
    error = env.field("IRQ", "ERROR")
    scrub_en = env.field("CTRL", "SCRUB_EN")
    load = env.field("CTRL", "LOAD")
    weights_valid = env.field("STATUS", "WEIGHTS_VALID")
    await env.load(image, expect_ok=True)
    seq = 0x7100
    for _ in range(2):
        env.send_frame(seq, next(frames))
        seq += 1
    await env.wait_frame_quiet()
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.write("IRQ_ENABLE", error)
    await pop_log(env)
    await env.clear_counters()
    for candidate in env.board.candidates:
        for name in candidate.counters:
            candidate.counters[name] = 0
    await env.write("IRQ_STATUS", 0xFFFF_FFFF)
    problems = []

    async def check_report(stage, since):
        """Counters, weight records and ERROR since the last check against the model, then WEIGHTS_VALID."""
        await expect_counters(env, WEIGHT_EVENTS)
        kinds = {env.regs.get("LNTL_EV_" + name) for name in WEIGHT_REGISTERS.values()}
        records = [record for record in await pop_log(env) if record[0] in kinds]
        expected = model_records(env, since)
        irq_expected = len(env.board.engine.log) > since
        if records != expected:
            problems.append(f"{stage}: log records {records}, model {expected}")
        irq = await env.read("IRQ_STATUS")
        if bool(irq & error) != irq_expected:
            problems.append(f"{stage}: IRQ_STATUS.ERROR {bool(irq & error)}, expected {irq_expected}")
        await env.write("IRQ_STATUS", 0xFFFF_FFFF)
        status = await env.status()
        model_valid = env.board.engine.weights_valid
        if bool(status & weights_valid) != model_valid:
            problems.append(f"{stage}: STATUS.WEIGHTS_VALID {bool(status & weights_valid)}, model {model_valid}")
        return len(env.board.engine.log)

    # the scrubber finds the word on its first pass
    since = len(env.board.engine.log)
    env.inject_weight(SCRUB_LINE, double(1))
    _, detected = await run_schedule(env, [(0, "CTRL", scrub_en)], SCRUB_WINDOW)
    assert detected is not None, f"no scrubber record within {SCRUB_WINDOW} cycles of SCRUB_EN"
    for candidate in env.board.candidates:
        candidate.scrub(range(SCRUB_LINE + 1))
    since = await check_report("scrubber record", since)

    # time for three more passes with SCRUB_EN still set
    pass_cycles = detected * IMAGE_LINES // (SCRUB_LINE + 1)
    await env.cycles(3 * pass_cycles)
    for _ in range(3):
        for candidate in env.board.candidates:
            candidate.scrub()
    env.log.info("scrubber record %d cycles after SCRUB_EN; waited %d cycles for three passes",
                 detected, 3 * pass_cycles)
    since = await check_report("three passes later", since)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()

    # a good load with SCRUB_EN set and a corrected word in line 0 after the loader wrote it
    env.memory.load_image(LOAD_BASE, image)
    await env.write("LOAD_ADDR", LOAD_BASE)
    await env.write("CRC_EXPECT", crc)
    env.board.call("start_load")
    await env.write("CTRL", scrub_en | load)
    env.load_started = env.clock_reset.cycle()
    await env.cycles(LOAD_MIDWAY)
    env.ram.flip_weight(RESTART_LINE, single(2))
    ok, _ = await env.wait_load()
    env.board.call("finish_load", image, crc, False)
    model_ok = env.board.settle()[0]
    assert ok and model_ok, f"reload failed (seen {ok}, model {model_ok})"
    for candidate in env.board.candidates:
        candidate.inject_weight(RESTART_LINE, single(2))
    await env.cycles(RESTART_WINDOW)
    for candidate in env.board.candidates:
        candidate.scrub([RESTART_LINE])
    if env.ram.read_weight(RESTART_LINE) != env.board.engine.wgt_ram[RESTART_LINE]:
        problems.append(f"line {RESTART_LINE} not corrected within {RESTART_WINDOW} cycles of the reload")
    since = await check_report("after the reload", since)
    await env.write("CTRL", 0)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()

    # the weight stream finds the next word; the scrubber then stays quiet
    env.inject_weight(STREAM_LINE, double(0))
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()
    assert env.board.history[-1][0].fallback, "frame with the uncorrectable weight word was not a fallback"
    await env.write("CTRL", scrub_en)
    await env.cycles(pass_cycles * 3 // 2)
    await env.write("CTRL", 0)
    for candidate in env.board.candidates:
        candidate.scrub()
    since = await check_report("stream record and a scrub pass", since)
    await env.load(image, expect_ok=True)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()
    env.check()
    assert not problems, " | ".join(problems)


# HOST FLUSH WHILE A FIRST BEAT WAITS IN THE INPUT STAGE
async def flush_order_start(env, image, frames, seq, count=3):
    """Load the weights, start the flush monitor, and run `count` frames from `seq` to a quiet engine.
    Returns the monitor and the next sequence number."""
    await env.load(image, expect_ok=True)
    order = FlushOrder(env)
    for _ in range(count):
        order.send(seq, next(frames))
        seq += 1
    await env.wait_frame_quiet()
    return order, seq


async def flush_write(env, setup_edges):
    """A CTRL write of FLUSH alone whose setup phase starts `setup_edges` rising edges from now."""
    for _ in range(setup_edges):
        await RisingEdge(env.clock_reset.clk)
    _, error = await env.apb.transfer(env.reg("CTRL"), True, env.field("CTRL", "FLUSH"), aligned=True)
    assert not error, "PSLVERR on the CTRL write"


def describe_writes(order):
    return ", ".join(
        f"{write.cycle} (latest first beat {write.latest.seq if write.latest else None} at offset "
        f"{write.offset()}, {'held' if write.held() else 'not held'}, taken by "
        f"{write.frame.seq if write.frame else None})"
        for write in order.writes
    )


def empty_window(prediction):
    return all(not heads for layer in prediction.window for heads in layer)


def replay(engine, frames, flushed):
    """Mask bytes of the frames on a copy of the model, with a flush on the frames in `flushed`."""
    engine = copy.deepcopy(engine)
    return [bytes(engine.frame(frame.seq, frame.features, flush=frame in flushed).data) for frame in frames]


@cocotb.test()
async def flush_while_first_beat_held(dut):
    """Frames back up behind a running one until a first beat waits in the input stage with TREADY low.
    A FLUSH written before that beat goes to its frame, and a second FLUSH written while it waits goes
    to the frame after. Both frames must attend an empty cache, and every mask is checked
    bit-exactly against the model."""
    image = stimulus.weights_image("b")
    frames = iter(stimulus.features("tones_b"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 12 * FRAME_CYCLES)
    order, seq = await flush_order_start(env, image, frames, STAGE_SEQ, count=4)

    # the first frame runs, the next two fill the buffers and the fourth waits in the stage
    before = copy.deepcopy(env.board.engine)
    stream = [order.send(seq + k, next(frames)) for k in range(6)]
    filling, held, after = stream[2], stream[3], stream[4]
    await filling.started.wait()
    await flush_write(env, 2)
    await held.started.wait()
    await flush_write(env, STAGE_WAIT - 1)
    await env.wait_frame_quiet()
    order.check()

    env.log.info("first beats: %s", ", ".join(f"{frame.seq} at {frame.first_cycle}" for frame in stream))
    env.log.info("FLUSH access phases: %s", describe_writes(order))
    env.log.info("frame %d waited %s cycles in the stage", held.seq, held.stage_cycles())
    if env.board.errors:
        # Name the outcome the masks match, for the failure report only.
        seen = [mask.data for mask, _ in env.board.history[-len(stream):]]
        outcomes = (
            ("the second FLUSH lost", [held]),
            ("the first FLUSH lost", [after]),
            ("both FLUSH writes lost", []),
        )
        for name, flushed in outcomes:
            env.log.info("masks match the model with %s: %s", name, replay(before, stream, flushed) == seen)
    first, second = order.writes
    assert first.frame is held, f"the first FLUSH did not reach frame {held.seq}: {describe_writes(order)}"
    assert second.latest is held and second.held(), (
        f"frame {held.seq}'s first beat was not waiting in the stage at the second FLUSH: {describe_writes(order)}"
    )
    assert second.frame is after, f"the second FLUSH did not reach frame {after.seq}: {describe_writes(order)}"
    assert [frame.seq for frame in order.frames if frame.flush] == [held.seq, after.seq]
    predictions = {mask.seq: prediction for mask, prediction in env.board.history}
    assert empty_window(predictions[held.seq]) and empty_window(predictions[after.seq]), (
        "model window of a flushed frame is not empty"
    )
    env.check()


async def hold_masks(env, rng, holds=None):
    while True:
        await env.cycles(rng.randint(*STREAM_HOLD_GAP))
        cycles = rng.randint(*STREAM_HOLD)
        env.sink.hold(cycles)
        if holds is not None:
            holds.append(cycles)
        await env.cycles(cycles)


@cocotb.test()
async def flush_after_every_first_beat(dut):
    """A stream of backed-up frames with a FLUSH written one or two cycles, or a few, after most first
    beats, and the mask output held at times. Each write goes to a frame by the cycles seen at the
    ports, and every mask is checked bit-exactly against the model."""
    rng = random.Random(STREAM_SEED)
    image = stimulus.weights_image("a")
    frames = iter(stimulus.features("tones_a"))
    holds = STREAM_FRAMES * STREAM_HOLD[1]
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + (STREAM_FRAMES + 5) * FRAME_CYCLES + holds)
    order, seq = await flush_order_start(env, image, frames, 0x2A10)

    stream = [order.send(seq + k, next(frames)) for k in range(STREAM_FRAMES)]
    holding = cocotb.start_soon(hold_masks(env, random.Random(STREAM_SEED + 1)))
    # Modes place the access phase against the first beat when it moves on presentation: before is
    # one cycle ahead of it, same is its cycle and presented is one cycle after. The last frame gets
    # no write after it, since no frame would take it.
    for index, frame in enumerate(stream[:-1]):
        mode = rng.choices(("none", "before", "same", "presented", "after"), weights=(2, 1, 1, 2, 4))[0]
        if index > 0 and mode in ("before", "same", "presented"):
            beat = {"before": 1, "same": 2, "presented": 3}[mode]
            await stream[index - 1].beat_seen[beat].wait()
            await flush_write(env, 1)
            if mode == "before":
                continue
        await frame.started.wait()
        if mode == "after" or (mode == "presented" and index == 0):
            await flush_write(env, rng.choice((1, 1, 1, rng.randint(2, 5))))
    await env.wait_frame_quiet()
    holding.cancel()
    order.check()

    offsets = collections.Counter((write.offset(), write.held()) for write in order.writes)
    flushed = [frame.seq for frame in order.frames[3:] if frame.flush]
    merged = [frame.seq for frame in order.frames if len(frame.writes) > 1]
    env.log.info("%d FLUSH writes, by (offset from the latest first beat, held in the stage): %s",
                 len(order.writes), sorted(offsets.items(), key=str))
    env.log.info("FLUSH access phases: %s", describe_writes(order))
    env.log.info("stream frames flushed: %s; frames that took several writes: %s", flushed, merged)
    env.log.info("stage waits: %s", [frame.stage_cycles() for frame in stream])
    held_close = sum(count for (offset, held), count in offsets.items() if held and offset in (1, 2))
    assert held_close >= 3, f"only {held_close} writes one or two cycles after a first beat held in the stage"
    assert offsets[(0, False)], "no write in the cycle of a first beat"
    assert merged, "no frame took several writes"
    assert 0 < len(flushed) < STREAM_FRAMES, f"flushed stream frames: {flushed}"
    env.check()


# HOST FLUSH ACROSS MALFORMED FRAMES AND RESET
SHAPES = ("early", "cut", "no_last", "late")
SEQ_EVENTS = ["EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvFrameBad"]


def draw_shape(rng, shape):
    if shape in ("early", "cut"):
        return {"count": rng.randint(1, 3)}
    if shape == "late":
        return {"extra": rng.randint(1, 5)}
    return {}


class Planned:
    def __init__(self, seq, features, shape, shape_args, modes):
        self.seq = seq
        self.features = features
        self.shape = shape
        self.shape_args = shape_args
        self.modes = modes
        self.frame = None
        self.sent = Event()


def plan_stream(rng, frames, seq):
    """Shapes with every malformed kind twice, and the FLUSH writes aimed at each frame.

    before and same aim the access phase one cycle ahead of the first beat and at its cycle, from the
    beats of a good previous frame that streams unstalled. near and far follow the frame's own first
    beat, drop follows the fourth beat of a frame without TLAST there, and port sends the frame only
    once the source is idle and writes while its first beat waits at the port."""
    shapes = ["good"] * (MIXED_FRAMES - 2 * len(SHAPES)) + [shape for shape in SHAPES for _ in range(2)]
    rng.shuffle(shapes)
    plan = []
    for index, shape in enumerate(shapes):
        previous = plan[-1] if plan else None
        choices = ["none", "near", "far", "far", "port"]
        if previous is not None and previous.shape == "good" and "port" not in previous.modes:
            choices += ["before", "before", "same"]
        modes = [rng.choice(choices)]
        if shape == "late":
            modes.append("drop")
        elif shape != "good":
            modes.append(rng.choice(("near", "far", "drop") if shape == "no_last" else ("near", "far")))
        elif rng.random() < 0.25:
            modes.append("near")
        if "port" in modes and shape == "cut":
            modes.remove("port")
        shape_args = draw_shape(rng, shape)
        if shape == "late":
            # enough extra beats that dropping outlasts the write even when nothing stalls
            shape_args["extra"] = max(shape_args["extra"], 3)
        plan.append(Planned(seq + index, next(frames), shape, shape_args, modes))
    return plan


async def send_planned(env, order, plan, rng, writer):
    for item in plan:
        if "port" in item.modes:
            await env.source.idle.wait()
            await env.cycles(rng.randint(*MIXED_PORT_GAP))
        item.frame = order.send(item.seq, item.features, item.shape, **item.shape_args)
        item.sent.set()
    # a trailing frame takes every write aimed after the last first beat
    await writer
    return order.send(plan[-1].seq + 1, plan[-1].features)


async def write_planned(env, plan, rng):
    for index, item in enumerate(plan):
        modes = list(item.modes)
        await item.sent.wait()
        if "before" in modes or "same" in modes:
            beat = 1 if "before" in modes else 2
            await plan[index - 1].frame.beat_seen[beat].wait()
            await flush_write(env, 1)
        if "port" in modes:
            await flush_write(env, rng.randint(2, MIXED_FAR[1]))
            if rng.random() < 0.5:
                await flush_write(env, rng.randint(1, MIXED_FAR[1]))
        frame = item.frame
        for mode in modes:
            if mode in ("near", "far"):
                await frame.started.wait()
                low, high = MIXED_NEAR if mode == "near" else MIXED_FAR
                await flush_write(env, rng.randint(low, high) - 1)
            elif mode == "drop":
                await frame.beat_seen[3].wait()
                await flush_write(env, 1)


def situations(order):
    """Counts of the placements each stream aims at, from the monitor's view of the ports."""
    writes = order.writes
    taken = [write for write in writes if write.frame is not None]
    position = {id(frame): index for index, frame in enumerate(order.frames)}
    counts = collections.Counter()
    counts["one cycle before a first beat"] = sum(1 for write in taken if write.lead() == 1)
    counts["in the cycle of a first beat"] = sum(1 for write in writes if write.offset() == 0)
    counts["first beat held in the stage, 1 to 6 cycles before"] = sum(
        1 for write in writes if write.held() and 1 <= write.offset() <= 6)
    counts["first beat held in the stage, 7 to 40 cycles before"] = sum(
        1 for write in writes if write.held() and 7 <= write.offset() <= 40)
    counts["first beat waiting at the port with TREADY low"] = sum(1 for write in writes if write.presented)
    counts["extra beats being dropped"] = sum(1 for write in writes if write.dropping is not None)
    counts["frame taking several writes"] = sum(1 for frame in order.frames if len(frame.writes) > 1)
    for shape in SHAPES:
        counts[f"taken by the frame after a frame ending {shape}"] = sum(
            1 for write in taken
            if write.latest is not None and write.latest.shape == shape
            and position[id(write.frame)] == position[id(write.latest)] + 1)
    return counts


def log_writes(env, order):
    env.log.info("FLUSH access phases: %s", "; ".join(
        f"{write.cycle} offset {write.offset()} lead {write.lead()} latest "
        f"{write.latest.seq if write.latest else None} ({write.latest.shape if write.latest else None}, "
        f"{write.beats} beats) held {write.held()} port {write.presented} dropping {write.dropping is not None} "
        f"taken by {write.frame.seq if write.frame else None}"
        for write in order.writes))


def require(counts):
    missing = [name for name in counts if not counts[name]]
    assert not missing, f"the stimulus missed: {missing}"


@cocotb.test()
async def flush_across_malformed_frames(dut):
    """A stream that mixes every malformed frame shape with good frames, holds first beats in the
    input stage and at the port, and writes FLUSH from one cycle before to 40 cycles after first beats,
    with the mask output held at times. The monitor gives each write to a frame from the port cycles,
    and every mask is checked bit-exactly against the model."""
    rng = random.Random(MIXED_SEED)
    image = stimulus.weights_image("a")
    frames = iter(stimulus.features("tones_b"))
    bound = LOAD_CYCLES + (MIXED_FRAMES + 6) * FRAME_CYCLES + MIXED_FRAMES * STREAM_HOLD[1]
    env = await start_env(dut, bound_cycles=bound)
    order, seq = await flush_order_start(env, image, frames, 0x3B20)

    plan = plan_stream(rng, frames, seq)
    env.log.info("plan: %s", ", ".join(f"{item.seq} {item.shape} {'/'.join(item.modes)}" for item in plan))
    holds = []
    holding = cocotb.start_soon(hold_masks(env, random.Random(MIXED_SEED + 1), holds))
    writer = cocotb.start_soon(write_planned(env, plan, random.Random(MIXED_SEED + 2)))
    await send_planned(env, order, plan, random.Random(MIXED_SEED + 3), writer)
    await env.wait_frame_quiet()
    holding.cancel()
    log_writes(env, order)
    order.check()
    await expect_counters(env, SEQ_EVENTS)
    env.check()

    counts = situations(order)
    counts["mask output hold"] = len(holds)
    env.log.info("situations: %s", dict(counts))
    require(counts)


@cocotb.test()
async def flush_across_reset(dut):
    """Frames that took a FLUSH are lost to a reset asserted while extra beats of a frame are being
    dropped. The first frame after the reset carries the dropped frame's number and must start a
    frame, a FLUSH placed after its first beat goes to a later frame and hides that frame's sequence
    gap, and after a reload a flushed frame attends an empty cache. No FLUSH is pending at the reset,
    because the monitor does not model the reset dropping one."""
    rng = random.Random(RESET_SEED)
    image = stimulus.weights_image("b")
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 18 * FRAME_CYCLES)
    order, seq = await flush_order_start(env, image, frames, 0x4C40)

    # back up four frames, flush two of them, and leave a fifth dropping its extra beats
    stream = [order.send(seq + k, next(frames)) for k in range(4)]
    seq += 4
    await stream[1].started.wait()
    await flush_write(env, rng.randint(*MIXED_NEAR) - 1)
    await stream[2].started.wait()
    await flush_write(env, rng.randint(*MIXED_FAR) - 1)
    dropping = order.send(seq, next(frames), "late", extra=5, beats=4 + RESET_DROPPED)
    await env.source.idle.wait()
    await env.cycles(4)
    assert order.dropping is dropping and not order.pending, "no frame was dropping beats before the reset"
    await env.reset_block()
    masked = {mask.seq for mask, _ in env.board.history}
    lost = [frame.seq for frame in order.frames if frame.flush and frame.seq not in masked]

    # the dropped frame's number again, then a gap that only a flush hides from the sequence check
    after = [order.send(dropping.seq + k * (1 + RESET_GAP), next(frames)) for k in range(3)]
    await after[0].started.wait()
    await flush_write(env, rng.randint(*MIXED_NEAR) - 1)
    await env.wait_frame_quiet()
    masks = env.board.history[-len(after):]
    assert all(mask.fallback for mask, _ in masks), "a frame ran the network before a load"
    await expect_counters(env, SEQ_EVENTS)

    # a reload, then a flush on a backed-up stream
    await env.load(image, expect_ok=True)
    seq = after[-1].seq + 1
    reloaded = [order.send(seq + k, next(frames)) for k in range(5)]
    await reloaded[2].started.wait()
    await flush_write(env, rng.randint(*MIXED_FAR) - 1)
    await env.wait_frame_quiet()
    log_writes(env, order)
    order.check()
    await expect_counters(env, SEQ_EVENTS)
    env.check()

    predictions = {mask.seq: prediction for mask, prediction in env.board.history}
    flushed = [frame for frame in reloaded if frame.flush]
    counts = collections.Counter()
    counts["flushed frame lost to the reset"] = len(lost)
    counts["first frame after the reset with the dropped number"] = int(
        after[0].seq == dropping.seq and after[0].first_cycle > order.resets[-1])
    counts["flush taken after the reset"] = sum(1 for frame in after[1:] if frame.flush)
    counts["flushed frame after the reload"] = len(flushed)
    env.log.info("situations: %s", dict(counts))
    require(counts)
    assert all(empty_window(predictions[frame.seq]) for frame in flushed), "model window of a flushed frame"
