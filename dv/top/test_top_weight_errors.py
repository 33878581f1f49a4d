import collections

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge
from lntl_model import BANK_DEPTH, IMAGE_BYTES, IMAGE_LINES, LAYER_BASE, LAYER_LINES, OFF_W1

import stimulus
from ram_access import word_bit
from top_env import LOAD_BASE, image_crc, start_env, weight_record

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
FIRST_SEQ = 0x6000
SCRUB_INTERVAL = 2
SCRUB_PARKED = 0xFFFF  # the scrubber stays enabled but reads no line for this many idle cycles
ENGINE_LINE_CYCLES = 8  # longest read-correct-write of one line
PASS_CYCLES = IMAGE_LINES * (SCRUB_INTERVAL + ENGINE_LINE_CYCLES)
WATCH_FRAMES = 8  # bypass frames, with at least four scrub passes of time in all
WATCH_GAP = PASS_CYCLES // 2
SCRUB_UE_LINE = 2000  # a W2 row of layer 1
STREAM_UE_LINE = LAYER_BASE + LAYER_LINES + OFF_W1 + 9  # a W1 row of layer 1
CE_LINE = 400  # a Wv row of layer 0
WB_FIRST_LINE = 20  # W_in rows, streamed back to back by the embedding
WB_LINES = 10
SCRUB_LEAD = 1_000  # scrubber cycles ahead of the frame, so that it is past the W_in rows and far from wrapping
REREAD_LINE = 60  # a W_in row, streamed early in every frame
REREAD_WORD = 2
ACCESS_BOUND = 64  # longest wait from a stream read to the write-back's re-read
RELOAD_UE_LINE = 300  # a Wk row of layer 0
FRAME_PERIOD = 13_000  # a hop far shorter than 2 ms, but longer than a network frame
FEED_FRAMES = 7
IMAGE_BEATS = IMAGE_BYTES // 8
LOAD_GUARD_BEATS = 512  # no frame is sent in the last beats of a load, so that it meets a known weight state
RESTART_CE_LINE = 120  # a W_in row


# HELPERS
def single(word):
    return [word_bit(word, 9)]


def double(word):
    return [word_bit(word, 9), word_bit(word, 40)]


def inject_queued(env, line, positions):
    """Flip bits in a weight line now, and in the model after the frames already sent."""
    env.ram.flip_weight(line, positions)
    env.board.call("inject_weight", line, [p for p in positions if p < 256], [p - 256 for p in positions if p >= 256])
    env.log.info("flipped %s in weight line %d with frames in flight", positions, line)


async def next_access(env, line, bound):
    """Watch the data macro of a weight line's bank for an access to its row.

    Returns (cycles waited, write) once the access has been taken at a rising edge, or None after
    `bound` cycles. The macro's pins are sampled on the falling edge ahead of that rising edge."""
    macro = env.block.u_wmem.g_bank[line // BANK_DEPTH].u_ram.u_data
    row = line % BANK_DEPTH
    clk = env.clock_reset.clk
    for cycle in range(bound):
        await FallingEdge(clk)
        if int(macro.ce_in.value) and macro.addr_in.value.to_unsigned() == row:
            write = bool(int(macro.we_in.value))
            await RisingEdge(clk)
            return cycle, write
    return None


async def run_frames(env, frames, seq):
    for feat in frames:
        env.send_frame(seq & 0xFFFF, feat)
        seq += 1
    await env.wait_frame_quiet()
    return seq


def model_records(env, since=0):
    return [weight_record(entry) for entry in env.board.engine.log[since:]]


async def expect_counters(env):
    env.board.settle()
    seen, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


async def status_bits(env):
    status = await env.status()
    return {name: int(bool(status & env.field("STATUS", name))) for name in ("WEIGHTS_VALID", "BYPASS")}


async def watch_stopped(env, frames, seq):
    """Bypass frames with several scrub passes' time after each; the ERROR bit must stay clear.

    Returns the next sequence number and the problems seen. The counters, the log and the model's
    counts are cleared at the end, so that the reload after it is checked on its own."""
    error_irq = env.field("IRQ", "ERROR")
    await env.write("IRQ_STATUS", error_irq)
    assert not await env.read("IRQ_STATUS") & error_irq, "IRQ_STATUS.ERROR not cleared by the write"
    logged = len(env.board.engine.log)
    raised = []
    for index, feat in enumerate(frames):
        env.send_frame(seq & 0xFFFF, feat)
        seq += 1
        await env.wait_frame_quiet()
        await env.cycles(WATCH_GAP)
        if await env.read("IRQ_STATUS") & error_irq or int(env.dut.irq_o.value):
            raised.append(index)
            await env.write("IRQ_STATUS", error_irq)
    records = await env.drain_log()
    seen, differences = await env.compare_counters()
    bits = await status_bits(env)
    env.log.info("after %d bypass frames and %d cycles: ERROR raised after frames %s, %d records (first %s), "
                 "counters %s, status %s", len(frames), len(frames) * WATCH_GAP, raised, len(records),
                 records[:1], {name: value for name, value in seen.items() if value}, bits)
    problems = []
    masks = env.board.history[-len(frames):]
    if not all(mask.fallback for mask, _ in masks):
        problems.append("a frame after the uncorrectable word was not a fallback")
    if records != model_records(env, logged):
        problems.append(f"{len(records)} records while the weights are invalid, first {records[:1]}")
    if differences:
        problems.append(f"event counters differ (seen, model): {differences}")
    if raised:
        problems.append(f"IRQ_STATUS.ERROR set again after frames {raised} of the watch")
    if bits != {"WEIGHTS_VALID": 0, "BYPASS": 1}:
        problems.append(f"STATUS after the uncorrectable word: {bits}")
    await env.clear_errors(records_allowed=True)
    return seq, problems


async def reload_restarts_scrubber(env, image, frames, seq):
    """A good load, then a corrected word that a scrub pass from line 0 reaches soon after."""
    error_irq = env.field("IRQ", "ERROR")
    await env.load(image, expect_ok=True, scrub=True)
    assert await status_bits(env) == {"WEIGHTS_VALID": 1, "BYPASS": 0}
    logged = len(env.board.engine.log)
    env.inject_weight(CE_LINE, single(2))
    reach = (CE_LINE + 1) * (SCRUB_INTERVAL + ENGINE_LINE_CYCLES)
    waited = await env.wait_interrupt(bound=PASS_CYCLES)
    await env.cycles(2 * ENGINE_LINE_CYCLES)  # the count follows the decode, and the write comes after it
    env.board.call("scrub", [CE_LINE])
    env.board.settle()
    env.log.info("corrected word in line %d found %d cycles after the reload was seen complete", CE_LINE, waited)
    assert waited <= reach, f"line {CE_LINE} scrubbed {waited} cycles after the reload, a pass from line 0 takes {reach}"
    assert env.ram.read_weight(CE_LINE) == env.board.engine.wgt_ram[CE_LINE], "scrubbed line not written back"
    records = await env.drain_log()
    assert records == model_records(env, logged), f"records after the reload: {records}"
    await expect_counters(env)
    await env.write("IRQ_STATUS", error_irq)

    seq = await run_frames(env, frames, seq)
    network = [mask for mask, _ in env.board.history[-len(frames):] if not mask.fallback]
    assert len(network) == len(frames), "fallback mask after the reload"
    await expect_counters(env)
    return seq


# UNCORRECTABLE WEIGHT WORD
@cocotb.test()
async def scrub_ue_reported_once(dut):
    """An uncorrectable word found by the scrubber is reported once and stops the scrubber; bypass
    frames follow for several passes' time, and a good reload starts the scrubber again at line 0."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 2 * PASS_CYCLES + 20 * (FRAME_CYCLES + WATCH_GAP))
    error_irq = env.field("IRQ", "ERROR")
    await env.write("IRQ_ENABLE", error_irq)
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.load(image, expect_ok=True, scrub=True)
    seq = await run_frames(env, frames[:4], FIRST_SEQ)
    await env.clear_errors()

    env.inject_weight(SCRUB_UE_LINE, double(1))
    waited = await env.wait_interrupt(bound=PASS_CYCLES)
    env.board.call("scrub", [SCRUB_UE_LINE])
    env.board.settle()
    env.log.info("uncorrectable word in line %d found by the scrubber after %d cycles", SCRUB_UE_LINE, waited)
    records = await env.drain_log()
    assert records == model_records(env), f"records on the interrupt: {records}"
    await expect_counters(env)

    seq, problems = await watch_stopped(env, frames[4 : 4 + WATCH_FRAMES], seq)
    await reload_restarts_scrubber(env, image, frames[4 + WATCH_FRAMES : 8 + WATCH_FRAMES], seq)
    env.check()
    assert not problems, " | ".join(problems)


@cocotb.test()
async def stream_ue_reported_once(dut):
    """An uncorrectable word hit by the weight stream aborts its frame and is reported once; the
    scrubber, still enabled, stays stopped until a good reload, which starts it again at line 0."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + PASS_CYCLES + 20 * (FRAME_CYCLES + WATCH_GAP))
    error_irq = env.field("IRQ", "ERROR")
    await env.write("IRQ_ENABLE", error_irq)
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.load(image, expect_ok=True, scrub=True)
    seq = await run_frames(env, frames[:4], FIRST_SEQ)
    await env.clear_errors()

    # the scrubber must not reach the line before the stream does
    await env.write("SCRUB_INTERVAL", SCRUB_PARKED)
    env.inject_weight(STREAM_UE_LINE, double(2))
    seq = await run_frames(env, frames[4:5], seq)
    assert env.board.history[-1][0].fallback, "the frame with the uncorrectable weight word was not a fallback"
    await env.wait_interrupt(bound=64)
    records = await env.drain_log()
    assert records == model_records(env), f"records on the interrupt: {records}"
    await expect_counters(env)
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)

    seq, problems = await watch_stopped(env, frames[5 : 5 + WATCH_FRAMES], seq)
    await reload_restarts_scrubber(env, image, frames[5 + WATCH_FRAMES : 9 + WATCH_FRAMES], seq)
    env.check()
    assert not problems, " | ".join(problems)


# WRITE-BACK QUEUE FULL
async def overflow_frame(env, frame, seq, setting):
    """Corrected words in WB_LINES consecutive W_in lines, streamed by one frame; checks that the
    queue overflowed and that counters and records follow the model. Returns the next sequence
    number, the lines, their clean contents and LOG_LOST."""
    lines = list(range(WB_FIRST_LINE, WB_FIRST_LINE + WB_LINES))
    clean = {line: env.board.engine.wgt_ram[line] for line in lines}
    for index, line in enumerate(lines):
        env.inject_weight(line, single(index % 4))
    raw = {line: env.board.engine.wgt_ram[line] for line in lines}
    seq = await run_frames(env, [frame], seq)

    rams = {line: env.ram.read_weight(line) for line in lines}
    dropped = [line for line in lines if rams[line] != clean[line]]
    wrong = [line for line in dropped if rams[line] != raw[line]]
    env.board.call("drop_write_backs", dropped)
    env.board.settle()
    records = await env.drain_log()
    lost = await env.read("LOG_LOST")
    expected = model_records(env)
    seen, differences = await env.compare_counters()
    env.log.info("%d corrected lines %s: %d written back, dropped %s, %d records kept (%s), %d lost",
                 len(lines), setting, len(lines) - len(dropped), dropped, len(records),
                 [(record["kind"], record["where"]) for record in records], lost)
    assert not wrong, f"lines {wrong} hold neither the clean nor the injected contents"
    assert dropped, "no write-back was dropped, so the queue never overflowed"
    assert not differences, f"event counters differ (seen, model): {differences}"
    unexpected = collections.Counter(map(repr, records)) - collections.Counter(map(repr, expected))
    assert not unexpected, f"records the model does not predict: {list(unexpected)}"
    assert len(records) + lost == len(expected), f"{len(records)} records and {lost} lost, model {len(expected)}"
    return seq, lines, clean, lost


async def check_scrub_pass(env, lines, clean, lost, logged):
    """After a scrub pass: every line clean, the image equal to the model, the scrubber's records."""
    env.board.call("scrub")
    env.board.settle()
    unclean = [line for line in lines if env.ram.read_weight(line) != clean[line]]
    assert not unclean, f"lines {unclean} not rewritten clean by the next scrub pass"
    differ = [line for line in range(IMAGE_LINES) if env.ram.read_weight(line) != env.board.engine.wgt_ram[line]]
    assert not differ, f"{len(differ)} image lines differ from the model after the pass, first {differ[0]}"
    records = await env.drain_log()
    assert records == model_records(env, logged), f"scrubber records: {records}"
    assert await env.read("LOG_LOST") == lost
    await expect_counters(env)


@cocotb.test()
async def write_back_queue_full(dut):
    """Corrected words in ten consecutive W_in lines overflow the write-back queue; every dropped line
    is counted and left as it was, and the next scrub pass rewrites each one clean."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 2 * PASS_CYCLES + 8 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:2], FIRST_SEQ)
    await env.clear_errors()

    # the scrubber stays off until the frame has ended, so that only the stream corrects the lines
    seq, lines, clean, lost = await overflow_frame(env, frames[2], seq, "in one command")

    # the next pass, from line 0 where the load left the scrubber
    logged = len(env.board.engine.log)
    await env.set_scrub(True, interval=SCRUB_INTERVAL)
    await env.cycles(PASS_CYCLES)
    await check_scrub_pass(env, lines, clean, lost, logged)

    seq = await run_frames(env, frames[3:6], seq)
    await expect_counters(env)
    env.check()


@cocotb.test()
async def write_back_queue_full_while_scrubbing(dut):
    """The same overflow with the scrubber running through the frame; every dropped line is
    counted, left as it was, and rewritten clean when the scrubber next reaches it."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 2 * PASS_CYCLES + 8 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:2], FIRST_SEQ)
    await env.clear_errors()

    # the load left the scrubber at line 0
    await env.set_scrub(True, interval=SCRUB_INTERVAL)
    await env.clock_reset.wait(SCRUB_LEAD)
    seq, lines, clean, lost = await overflow_frame(env, frames[2], seq, "with the scrubber running")

    # one pass of time from here takes the scrubber past its wrap and over the dropped lines
    logged = len(env.board.engine.log)
    await env.clock_reset.wait(PASS_CYCLES)
    await check_scrub_pass(env, lines, clean, lost, logged)

    seq = await run_frames(env, frames[3:6], seq)
    await expect_counters(env)
    env.check()


# WRITE-BACK RE-READ
@cocotb.test()
async def write_back_reread_ue(dut):
    """A line corrected by the stream takes a second error in the same word before the write-back's
    re-read; the re-read reports it once, the line is left as it is, and bypass follows from the
    next frame until a good reload."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + PASS_CYCLES + 16 * (FRAME_CYCLES + WATCH_GAP))
    error_irq = env.field("IRQ", "ERROR")
    await env.write("IRQ_ENABLE", error_irq)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:2], FIRST_SEQ)
    await env.clear_errors()

    # the scrubber stays off, so that the engine reads the line only for the write-back
    first = word_bit(REREAD_WORD, 9)
    second = word_bit(REREAD_WORD, 40)
    env.inject_weight(REREAD_LINE, [first])
    env.send_frame(seq & 0xFFFF, frames[2])
    seq += 1
    stream = await next_access(env, REREAD_LINE, bound=FRAME_CYCLES)
    assert stream is not None and not stream[1], f"no stream read of line {REREAD_LINE} in the frame"
    await FallingEdge(env.clock_reset.clk)
    env.ram.flip_weight(REREAD_LINE, [second])
    env.board.call("flip_before_write_back", REREAD_LINE, [second])
    reread = await next_access(env, REREAD_LINE, bound=ACCESS_BOUND)
    env.log.info("line %d streamed %d cycles after the frame was sent, re-read %s cycles after the second flip",
                 REREAD_LINE, stream[0], None if reread is None else reread[0])
    assert reread is not None, f"no access to line {REREAD_LINE} within {ACCESS_BOUND} cycles of its stream read"
    assert not reread[1], f"line {REREAD_LINE} was written without the re-read that must decode it again"
    await env.wait_frame_quiet()

    env.board.settle()
    assert not env.board.history[-1][0].fallback, "the frame that streamed the corrected line was not a network frame"
    assert int(dut.irq_o.value), "no ERROR interrupt"
    records = await env.drain_log()
    assert records == model_records(env), f"records after the re-read: {records}"
    await expect_counters(env)
    assert env.ram.read_weight(REREAD_LINE) == env.board.engine.wgt_ram[REREAD_LINE], \
        f"line {REREAD_LINE} with an uncorrectable word was not left as it was"
    assert not (await status_bits(env))["WEIGHTS_VALID"], "WEIGHTS_VALID still set after the re-read"

    # the scrubber, enabled now, must not walk while the weights are invalid
    await env.set_scrub(True, interval=SCRUB_INTERVAL)
    seq, problems = await watch_stopped(env, frames[3:7], seq)
    await reload_restarts_scrubber(env, image, frames[7:11], seq)
    env.check()
    assert not problems, " | ".join(problems)


# RELOAD ON THE INTERRUPT
@cocotb.test()
async def reload_on_scrub_ue_interrupt(dut):
    """Frames arrive on a fixed period while the scrubber finds an uncorrectable word; the host starts a
    reload as soon as irq_o rises. Every frame gets one mask in order, the masks match the model, and
    the scrubber starts again at line 0 after the good load."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    crc = image_crc(image)
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + (FEED_FRAMES + 4) * FRAME_PERIOD)
    error_irq = env.field("IRQ", "ERROR")
    scrub_en = env.field("CTRL", "SCRUB_EN")
    await env.write("IRQ_ENABLE", error_irq)
    await env.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:3], FIRST_SEQ)
    await env.clear_errors()
    first_mask = len(env.board.history)

    # frames on a fixed period, held only while the gate is closed
    gate = Event()
    gate.set()
    sent = []

    async def feed(seq):
        due = env.clock_reset.cycle()
        for feat in frames[3 : 3 + FEED_FRAMES]:
            if env.clock_reset.cycle() < due:
                await env.clock_reset.wait(due - env.clock_reset.cycle())
            await gate.wait()
            env.send_frame(seq & 0xFFFF, feat)
            sent.append((seq & 0xFFFF, env.clock_reset.cycle()))
            seq += 1
            due += FRAME_PERIOD

    # the scrubber starts at line 0 with the first frame and stays behind its stream
    await env.write("CTRL", scrub_en)
    feeder = cocotb.start_soon(feed(seq))
    stream = await next_access(env, RELOAD_UE_LINE, bound=FRAME_CYCLES)
    assert stream is not None and not stream[1], f"no stream read of line {RELOAD_UE_LINE} in the first frame"
    await FallingEdge(env.clock_reset.clk)
    inject_queued(env, RELOAD_UE_LINE, double(3))
    waited = await env.wait_interrupt(bound=FRAME_CYCLES, step=1)

    # the host reacts at once
    gate.clear()
    in_flight = env.board.outstanding()
    env.board.call("scrub", [RELOAD_UE_LINE])
    env.memory.load_image(LOAD_BASE, image)
    env.memory.error_addresses = set()
    env.board.call("start_load")
    beats_before = env.memory.beats_sent
    await env.write("LOAD_ADDR", LOAD_BASE)
    await env.write("CRC_EXPECT", crc)
    await env.write("CTRL", env.field("CTRL", "LOAD") | scrub_en)
    gate.set()
    env.log.info("line %d streamed %d cycles after the frame was sent, ERROR interrupt %d cycles after the "
                 "injection, %d frames in flight", RELOAD_UE_LINE, stream[0], waited, in_flight)
    assert in_flight == 1, f"{in_flight} frames in flight on the interrupt, the case needs the first one running"
    await env.write("IRQ_STATUS", error_irq)

    # no frame meets the end of the load
    while env.memory.beats_sent - beats_before < IMAGE_BEATS - LOAD_GUARD_BEATS:
        await env.clock_reset.wait(64)
    gate.clear()
    busy = env.field("STATUS", "LOAD_BUSY") | env.field("STATUS", "LOAD_PENDING")
    while (status := await env.status()) & busy:
        pass
    assert status & env.field("STATUS", "WEIGHTS_VALID"), f"STATUS {status:#x} after the reload"
    env.board.call("finish_load", image, crc, False)
    assert not int(dut.irq_o.value), "ERROR interrupt again before the reload ended"

    # the scrubber restarts at line 0
    inject_queued(env, RESTART_CE_LINE, single(1))
    reach = (RESTART_CE_LINE + 1) * (SCRUB_INTERVAL + ENGINE_LINE_CYCLES)
    restart = await env.wait_interrupt(bound=reach, step=1)
    await env.cycles(2 * ENGINE_LINE_CYCLES)
    env.board.call("scrub", [RESTART_CE_LINE])
    gate.set()
    env.log.info("corrected word in line %d found %d cycles after the reload was seen complete", RESTART_CE_LINE,
                 restart)

    await feeder
    await env.wait_frame_quiet()
    masks = env.board.history[first_mask:]
    flags = [int(mask.fallback) for mask, _ in masks]
    env.log.info("frames sent at %s; masks (seq, fallback) %s", [cycle - sent[0][1] for _, cycle in sent],
                 [(mask.seq, int(mask.fallback)) for mask, _ in masks])
    assert [mask.seq for mask, _ in masks] == [number for number, _ in sent], "masks missing or out of order"
    assert flags[0] == 0 and 1 in flags and flags[-1] == 0, f"fallback flags {flags}"
    assert env.ram.read_weight(RESTART_CE_LINE) == env.board.engine.wgt_ram[RESTART_CE_LINE], \
        f"line {RESTART_CE_LINE} not rewritten by the restarted scrubber"
    records = await env.drain_log()
    assert records == model_records(env), f"records: {records}"
    await expect_counters(env)
    assert await status_bits(env) == {"WEIGHTS_VALID": 1, "BYPASS": 0}
    env.check()
