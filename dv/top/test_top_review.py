import copy

import cocotb
from cocotb.triggers import RisingEdge

import stimulus
from ram_access import kv_line_of, word_bit
from top_env import image_crc, start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
SCRUB_LINE = 5  # a W_in row, reached early in a scrub pass
SCRUB_INTERVAL = 2
SCRUB_WINDOW = 3_000  # cycles the calibration waits for the scrubber's record
SMALL_DEADLINE = 2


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
        reads, irq = await run_schedule(env, schedule, offset + 14)
        busy = env.field("STATUS", "LOAD_BUSY") | env.field("STATUS", "LOAD_PENDING")
        assert reads[offset + 6] & busy, f"load not pending or busy after the LOAD write (offset {offset})"
        found = await finish(start)
        feat = frames[3 + len(outcomes)]
        kept = copy.deepcopy(env.board.engine)
        env.send_frame(seq, feat)
        await env.wait_frame_quiet()
        mask = env.board.history[-1][0]
        outcomes.append((offset, found, irq, mask.fallback))
        if mask.fallback:
            # Follow the block into bypass in the model, so that later points are still checked bit-exactly.
            kept.scrub_bypass = True
            replay = kept.frame(seq, feat)
            env.board.candidates = [kept]
            failures.append(f"LOAD write {offset} cycles after SCRUB_EN (scrubber record {found}): "
                            f"mask {mask.seq:#06x} after the load has fallback 1, network expected "
                            f"(a model with the bypass request kept gives this mask: {replay.data == mask.data})")
        seq += 1
    env.log.info("LOAD offset, scrubber records, irq_o cycle, fallback of the next mask: %s", outcomes)
    assert not failures, " | ".join(failures)
    assert {found for _, found, _, _ in outcomes} == {0, 1}, (
        f"the sweep did not cross the scrubber's read of line {SCRUB_LINE}: {outcomes}"
    )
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
