import copy

import cocotb

import stimulus
from ram_access import kv_line_of, slot_words, word_bit
from top_env import LOAD_BASE, start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000


# HELPERS
async def run_frames(env, frames, first_seq, **model_args):
    """Send contiguous frames and wait for their masks; returns the next sequence number.

    Longer runs hand the model to a second process so that it works while the simulator does."""
    seq = first_seq
    parallel = len(frames) >= 8
    if parallel:
        env.board.detach()
    for feat in frames:
        env.send_frame(seq & 0xFFFF, feat, **model_args)
        seq += 1
    await env.wait_frame_quiet()
    if parallel:
        env.board.attach()
    return seq


def valid_slots(mask):
    return [slot for slot in range(16) if mask >> slot & 1]


def page_entry(engine, layer, which, index=0):
    table = engine.kv.tables[layer]
    if which == "ping":
        return table.ping
    return table.closed[index]


def single(word):
    return [word_bit(word, 9)]


def double(word):
    return [word_bit(word, 9), word_bit(word, 40)]


async def expect_counters(env, names):
    seen, differences = await env.compare_counters(names)
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


def kv_line_matches_model(env, half, page, line):
    engine = env.board.engine
    ram = engine.kv.k_ram if half == "k" else engine.kv.v_ram
    return env.ram.read_kv(half, page, line) == ram.get((page, line), (0, 0))


async def frame_latency(env):
    return await env.read("LAT_LAST")


# KV CACHE
@cocotb.test()
async def kv_closed_pages(dut):
    """Single-bit error in a closed K page (corrected, written back), double-bit in a closed V page."""
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 60 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    seq = await run_frames(env, frames[:25], 0x0408)

    engine = env.board.engine
    closed = page_entry(engine, 1, "closed", 0)
    slot = valid_slots(closed.mask)[3]
    ce_line = kv_line_of(2, slot)
    env.inject_kv("k", closed.page, ce_line, single(slot_words(slot)[0]))
    bad = page_entry(engine, 2, "closed", 1)
    bad_page = bad.page
    bad_slot = valid_slots(bad.mask)[5]
    env.inject_kv("v", bad_page, kv_line_of(1, bad_slot), double(slot_words(bad_slot)[1]))

    seq = await run_frames(env, frames[25:31], seq)
    assert kv_line_matches_model(env, "k", closed.page, ce_line), "corrected K line not written back"
    assert bad_page in env.board.engine.kv.retired
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire", "EvKvWbDrop"])
    env.check()


@cocotb.test()
async def kv_ping_double(dut):
    """Double-bit error in an older slot of the ping: the commit retires it, the pong keeps the rest."""
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 40 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    seq = await run_frames(env, frames[:10], 0x0800)
    ping = page_entry(env.board.engine, 0, "ping")
    ping_page = ping.page
    slot = valid_slots(ping.mask)[1]
    env.inject_kv("k", ping_page, kv_line_of(3, slot), double(slot_words(slot)[0]))
    seq = await run_frames(env, frames[10:16], seq)
    assert ping_page in env.board.engine.kv.retired
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire"])
    env.check()


async def rotate_case(dut, abort):
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 60 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    seq = await run_frames(env, frames[:8], 0x0C00)
    latency = await frame_latency(env)

    # the page written by the last frame is now the ping of layer 3; break its newest slot
    last_slot = (seq - 1) % 16
    ping = page_entry(env.board.engine, 3, "ping")
    ping_page = ping.page
    assert ping.mask >> last_slot & 1
    env.inject_kv("v", ping_page, kv_line_of(0, last_slot), double(slot_words(last_slot)[1]))
    if abort:
        # expire inside the last layer's feed-forward pass: after its attention, before the head
        await env.set_deadline(latency - 700)
        env.send_frame(seq, frames[8], abort=True, passes=4)
        seq += 1
        await env.wait_frame_quiet()
        await env.set_deadline(env.regs.get("LNTL_DEADLINE_RESET"))
        seq = await run_frames(env, frames[9:11], seq)
        await env.load(stimulus.weights_image("a"), expect_ok=True)
    seq = await run_frames(env, frames[11:17], seq)
    assert ping_page in env.board.engine.kv.retired
    await expect_counters(env, ["EvKvUe", "EvKvRetire", "EvDeadline"])
    env.check()


@cocotb.test()
async def kv_rotated_page_commit(dut):
    """Double-bit error in the page the last frame wrote, found on the next frame, which commits."""
    await rotate_case(dut, abort=False)


@cocotb.test()
async def kv_rotated_page_abort(dut):
    """The same error, with a deadline expiring in the last feed-forward pass of that frame."""
    await rotate_case(dut, abort=True)


@cocotb.test()
async def kv_pong_in_flight(dut):
    """Double-bit error written into the pong while its frame still runs, after the last layer's
    pass: the frame commits the page, and the next frame finds the error."""
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 24 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    seq = await run_frames(env, frames[:8], 0x4400)
    latency = await frame_latency(env)

    probe = copy.deepcopy(env.board.engine)
    probe.frame(seq, frames[8])
    pong = probe.kv.ping_page(3)
    line = kv_line_of(1, seq % 16)
    positions = double(slot_words(seq % 16)[0])
    item = env.send_frame(seq, frames[8])
    seq += 1
    await item.done.wait()
    await env.cycles(latency - 900)
    assert env.board.outstanding() == 1, "the frame ended before the injection"
    env.ram.flip_kv("k", pong, line, positions)
    env.board.call("inject_kv", "k", pong, line, positions, [])
    await env.wait_frame_quiet()
    assert not env.board.history[-1][0].fallback

    seq = await run_frames(env, frames[9:15], seq)
    assert pong in env.board.engine.kv.retired
    await expect_counters(env, ["EvKvUe", "EvKvRetire"])
    env.check()


@cocotb.test()
async def kv_mixed_line(dut):
    """One line: a one-bit error in one slot's word and a two-bit error in the other slot's word."""
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 40 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    seq = await run_frames(env, frames[:12], 0x1208)
    closed = page_entry(env.board.engine, 1, "closed", 0)
    closed_page = closed.page
    slots = valid_slots(closed.mask)
    pair = next(s for s in slots if s % 2 == 0 and s + 1 in slots)
    line = kv_line_of(2, pair)
    env.inject_kv("k", closed_page, line, single(0) + double(3))
    seq = await run_frames(env, frames[12:18], seq)
    assert closed_page in env.board.engine.kv.retired
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire"])
    env.check()


# WEIGHTS
WEIGHT_LINE_W2_LAST = 128 + 3 * 1028 + 772 + 17  # a row of W2 in the last layer
WEIGHT_LINE_WQ = 128 + 2 * 1028 + 2 + 40  # a row of Wq in layer 2


@cocotb.test()
async def weight_stream_errors(dut):
    """Single-bit error in a streamed weight line is corrected and written back; a double-bit error
    aborts the frame and enters bypass until a reload, then the fade-in ends within 8 frames."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 50 * FRAME_CYCLES)
    await env.set_scrub(False)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:6], 0x1600)

    env.inject_weight(WEIGHT_LINE_W2_LAST, single(2))
    seq = await run_frames(env, frames[6:8], seq)
    assert env.ram.read_weight(WEIGHT_LINE_W2_LAST) == env.board.engine.wgt_ram[WEIGHT_LINE_W2_LAST], (
        "corrected weight line not written back"
    )
    await expect_counters(env, ["EvWCe", "EvWUe", "EvWWbDrop"])

    env.inject_weight(WEIGHT_LINE_WQ, double(1))
    seq = await run_frames(env, frames[8:12], seq)
    assert env.board.history[-4][0].fallback, "frame with the uncorrectable weight word was not a fallback"
    await expect_counters(env, ["EvWUe"])
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[12:24], seq)
    check_fade(env, recovered_from=-17)
    env.check()


def check_fade(env, recovered_from):
    """Bypass steps every band at most one code a frame towards unity. On the k-th network frame
    after recovery each band lies within 8 - k codes of the network's own code, so they agree
    from the eighth."""
    history = env.board.history[recovered_from:]
    for (previous, _), (mask, _) in zip(history, history[1:]):
        if mask.fallback:
            steps = [abs(a - b) for a, b in zip(previous.codes(), mask.codes())]
            assert max(steps) <= 1, f"fallback mask seq {mask.seq:#06x} steps by {max(steps)} codes"
    fallbacks = [index for index, (mask, _) in enumerate(history) if mask.fallback]
    assert fallbacks, "no fallback mask in the checked frames"
    recovered = history[fallbacks[-1] + 1 :]
    assert len(recovered) >= 8, "fewer than eight network frames after recovery"
    for k, (mask, prediction) in enumerate(recovered, start=1):
        reach = max(8 - k, 0)
        apart = max(abs(a - b) for a, b in zip(mask.codes(), prediction.net_codes))
        assert apart <= reach, f"mask seq {mask.seq:#06x} is {apart} codes from the network on fade frame {k}"


@cocotb.test()
async def weight_scrub_errors(dut):
    """The scrubber corrects a single-bit error and writes it back; a double-bit error it finds
    puts the next frame into bypass."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 300_000 + 30 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:4], 0x1A00)
    line = 3000

    async def scrub_until(counter, limit=150_000):
        await env.set_scrub(True, interval=2)
        waited = 0
        while waited < limit:
            await env.cycles(2048)
            waited += 2048
            if (await env.counters())[counter]:
                break
        await env.set_scrub(False)
        assert waited < limit, f"scrubber raised no {counter} within {limit} cycles"

    await env.clear_counters()
    for candidate in env.board.candidates:
        for name in candidate.counters:
            candidate.counters[name] = 0
    env.inject_weight(line, single(3))
    await scrub_until("EvWCe")
    for candidate in env.board.candidates:
        candidate.scrub([line])
    assert env.ram.read_weight(line) == env.board.engine.wgt_ram[line], "scrubbed line not written back"
    seq = await run_frames(env, frames[4:6], seq)

    env.inject_weight(line + 1, double(0))
    await scrub_until("EvWScrubUe")
    for candidate in env.board.candidates:
        candidate.scrub([line + 1])
    seq = await run_frames(env, frames[6:9], seq)
    assert env.board.history[-3][0].fallback, "frame after the scrubber's uncorrectable word was not a fallback"
    await expect_counters(env, ["EvWCe", "EvWScrubUe"])
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[9:12], seq)
    env.check()


# LOADS
@cocotb.test()
async def load_failures(dut):
    """A bad CRC, then an RRESP error, each keeps bypass; a good load recovers."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=4 * LOAD_CYCLES + 20 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:3], 0x1E00)
    await env.load(image, crc=0xFFFF_FFFF ^ 0x1234, expect_ok=False)
    seq = await run_frames(env, frames[3:6], seq)
    await env.load(image, error_addresses={LOAD_BASE + 8 * 5000}, expect_ok=False)
    seq = await run_frames(env, frames[6:8], seq)
    await expect_counters(env, ["EvCrcFail", "EvAxiErr"])
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[8:14], seq)
    env.check()


@cocotb.test()
async def load_reset_reload(dut):
    """A reset in the middle of a load, stray R beats after it, then a good reload."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 12 * FRAME_CYCLES)
    env.memory.latency = 20
    await env.start_load(image)
    await env.cycles(6000)
    await env.reset_block()
    env.memory.send_stray(3)
    await env.cycles(50)
    stray = (await env.counters())["EvStrayR"]
    assert stray == 3, f"{stray} stray R beats counted, 3 sent"
    seq = await run_frames(env, frames[:2], 0x2200)  # weights invalid: fallback
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[2:8], seq)
    env.check()


# DEADLINE
@cocotb.test()
async def deadline_phases(dut):
    """Deadline expiry during begin, inside the last feed-forward pass, and swept over the commit cycle."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=8 * LOAD_CYCLES + 40 * FRAME_CYCLES)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    assert await env.read("DEADLINE") == reset_deadline
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:6], 0x2600)

    # during begin
    await env.set_deadline(4)
    env.send_frame(seq, frames[6], abort=True, passes=0)
    seq += 1
    await env.wait_frame_quiet()
    await env.set_deadline(reset_deadline)
    assert env.board.history[-1][0].fallback
    await env.load(image, expect_ok=True)

    # inside the last layer's feed-forward pass
    seq = await run_frames(env, frames[7:9], seq)
    latency = await frame_latency(env)
    await env.set_deadline(latency - 700)
    env.send_frame(seq, frames[9], abort=True, passes=4)
    seq += 1
    await env.wait_frame_quiet()
    await env.set_deadline(reset_deadline)
    await env.load(image, expect_ok=True)

    # around the commit cycle: a host flush before each frame keeps its length fixed
    await env.host_flush()
    seq = await run_frames(env, frames[10:11], seq, flush=True)
    base = await frame_latency(env)
    outcomes = []
    for offset in (-2, -1, 0, 1, 2):
        await env.host_flush()
        await env.set_deadline(base + offset)
        env.send_frame(seq, frames[11 + offset + 2], variants=[{"flush": True}, {"flush": True, "abort": True, "passes": 4}])
        seq += 1
        await env.wait_frame_quiet()
        aborted = bool(env.board.history[-1][0].fallback)
        outcomes.append((base + offset, aborted))
        await env.set_deadline(reset_deadline)
        if aborted:
            await env.load(image, expect_ok=True)
    env.log.info("frame length %d cycles; deadline and abort: %s", base, outcomes)
    assert any(a for _, a in outcomes) and not all(a for _, a in outcomes), (
        f"the sweep did not cross the commit cycle: {outcomes}"
    )
    assert not outcomes[2][1], "deadline equal to the frame length must let the commit win"
    await expect_counters(env, ["EvDeadline"])
    env.check()


# SEQUENCE
@cocotb.test()
async def sequence_gaps(dut):
    """Gaps of 112, 127 and 128 frames after slots 15 and 0."""
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 160 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    source = iter(frames)
    env.board.detach()

    # one page of history, the last frame in slot 15
    seq = 0x3000
    for _ in range(16):
        env.send_frame(seq, next(source))
        seq += 1

    # each (slot before the gap, gap) leaves the next frame in the slot the following case needs
    plan = [(15, 127), (15, 112), (0, 127), (0, 112), (15, 128), (0, 128)]
    for slot, gap in plan:
        while (seq - 1) % 16 != slot:
            env.send_frame(seq & 0xFFFF, next(source))
            seq += 1
        seq += gap
        env.send_frame(seq & 0xFFFF, next(source))
        seq += 1
    for _ in range(2):
        env.send_frame(seq & 0xFFFF, next(source))
        seq += 1
    await env.wait_frame_quiet()
    env.board.attach()
    await expect_counters(env, ["EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.check()


@cocotb.test()
async def framing(dut):
    """Early, missing and late TLAST and a TUSER change inside a frame, each followed by a good frame."""
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 16 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    seq = 0x3400
    shapes = [("early", {"count": 1}), ("no_last", {}), ("late", {"extra": 3}), ("cut", {"count": 2})]
    source = iter(frames)
    for shape, args in shapes:
        env.send_frame(seq, next(source))
        seq += 1
        env.send_frame(seq, next(source), shape=shape, **args)
        seq += 1
    env.send_frame(seq, next(source))
    await env.wait_frame_quiet()
    await expect_counters(env, ["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.check()


@cocotb.test()
async def host_flush_buffered(dut):
    """Host flush with frames buffered and the mask output stalled, then an older frame sees an empty cache."""
    frames = stimulus.features("tones_b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 200_000 + 30 * FRAME_CYCLES, stall_cycles=150_000)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    seq = await run_frames(env, frames[:8], 0x3800)
    # two frames hold the mask slots and two wait in the intake buffer
    env.sink.hold(60_000)
    for feat in frames[8:12]:
        env.send_frame(seq, feat)
        seq += 1
    await env.source.idle.wait()
    await env.cycles(30_000)
    await env.host_flush()
    env.send_frame(seq - 30, frames[12], flush=True)
    await env.wait_frame_quiet()
    prediction = env.board.history[-1][1]
    assert all(len(heads) == 0 for layer in prediction.window for heads in layer), "flushed frame saw a cache entry"
    env.check()


# RESET
@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while frames stream in, a mask goes out and a load runs; then every port is used in the
    first cycle after reset."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 14 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:2], 0x3C00)
    env.sink.ready_probability = 0.3
    for feat in frames[2:6]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_masks(count=env.board.masks_seen + 1)
    await env.cycles(11_000)
    await env.start_load(image)
    await env.cycles(500)
    await env.reset_block()

    # first cycle after reset: APB, feature stream, R channel and mask stream all at once
    env.sink.ready_probability = 1.0
    env.memory.send_stray(1)
    env.send_frame(seq, frames[6])
    seq += 1
    ident, error = await env.apb.transfer(env.reg("ID"), False, aligned=True)
    assert ident == env.regs.get("LNTL_ID_VALUE") and not error, f"ID read in the first cycle gave {ident:#x}"
    await env.wait_frame_quiet()
    assert env.board.history[-1][0].fallback
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[7:11], seq)
    assert (await env.counters())["EvStrayR"] == 1
    env.check()
