import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

import lns8
import lntl_model
import stimulus
from lntl_model import EVENTS as MODEL_EVENTS
from ram_access import kv_line_of, slot_words, word_bit
from top_env import start_env

SHORT_BOUND = 80_000
FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
PAGE_FRAMES = 16
WINDOW_PAGES = 8
TABLE_IDLE = 0
LAST_LAYER = 3
ALL_ONES = 0xFFFF_FFFF
LOG_DEPTH = 16
QUIET = 24  # cycles for the last record to reach the log and its loss the count
# The 32-bit counts are preset through the simulator, close below the top, because
# 2^32 events would take days of simulation. Every step from there comes from the ports.
NEAR_TOP = 0xFFFF_FFF0
# steps of consecutive events from NEAR_TOP: below the top part, into it, within it,
# exactly to all ones, the carry that saturates, and more events at all ones
STEPS = (7, 1, 5, 2, 1, 6)


# HELPERS
async def stray_burst(env, count):
    """Stray R beats in `count` consecutive cycles; RREADY is high while no load runs."""
    dut = env.dut
    clk = env.clock_reset.clk
    await RisingEdge(clk)
    dut.m_axi_rdata.value = 0x0123_4567_89AB_CDEF
    dut.m_axi_rresp.value = 0
    dut.m_axi_rid.value = 0
    dut.m_axi_rlast.value = 1
    dut.m_axi_rvalid.value = 1
    missed = 0
    for _ in range(count):
        await RisingEdge(clk)
        missed += 1 - int(dut.m_axi_rready.value)
    dut.m_axi_rvalid.value = 0
    dut.m_axi_rlast.value = 0
    assert missed == 0, f"{missed} of {count} stray R beats met RREADY low"
    env.board.call("stray_r", count)
    await env.cycles(QUIET)


async def preset(env, handle, value):
    """Deposit a count between two clock edges, in a cycle with no event."""
    await FallingEdge(env.clock_reset.clk)
    handle.value = value
    await RisingEdge(env.clock_reset.clk)


def model_count(env, name):
    env.board.settle()
    return env.board.engine.counters[name]


def model_records(env):
    env.board.settle()
    return len(env.board.engine.log)


def count_offset(env, name):
    return env.regs.get("LNTL_COUNT_BASE") + 4 * MODEL_EVENTS.index(name)


async def read_count(env, name):
    return await env.apb.read(count_offset(env, name))


def saturated(value):
    return min(value, ALL_ONES)


# LOST RECORDS
@cocotb.test()
async def lost_count_saturation(dut):
    """LOG_LOST from a preset near the top: carry into its upper bits, adds in the low bits there,
    saturation at all ones and a clear that leaves the upper part."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    lost = env.block.u_csr.u_log.lost_q

    # a full log, never read, so that every further record is lost
    await stray_burst(env, LOG_DEPTH + 4)
    assert await env.read("LOG_COUNT") == LOG_DEPTH, "log not full after 20 stray beats"
    first = await env.read("LOG_LOST")
    assert first == model_records(env) - LOG_DEPTH, f"LOG_LOST {first}, model {model_records(env) - LOG_DEPTH}"
    await env.write("LOG_LOST", 0)
    assert await env.read("LOG_LOST") == 0

    await preset(env, lost, NEAR_TOP)
    base = model_records(env)
    got = await env.read("LOG_LOST")
    assert got == NEAR_TOP, f"LOG_LOST {got:#x} after the preset to {NEAR_TOP:#x}"
    seen = []
    for step in STEPS:
        await stray_burst(env, step)
        expected = saturated(NEAR_TOP + model_records(env) - base)
        got = await env.read("LOG_LOST")
        seen.append(got)
        assert got == expected, f"LOG_LOST {got:#x}, expected {expected:#x} (saturating), after {seen}"
    env.log.info("LOG_LOST from %#x: %s", NEAR_TOP, [hex(value) for value in seen])

    # any write clears, and the count then carries out of its low bits again
    await env.write("LOG_LOST", 0x1234_5678)
    assert await env.read("LOG_LOST") == 0, "LOG_LOST not cleared at all ones"
    base = model_records(env)
    await stray_burst(env, 9)
    got = await env.read("LOG_LOST")
    assert got == model_records(env) - base == 9, f"LOG_LOST {got:#x} after a clear at all ones and 9 losses"
    assert await env.read("LOG_COUNT") == LOG_DEPTH
    seen_counts, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    env.check()


# EVENT COUNTERS
@cocotb.test()
async def event_count_saturation(dut):
    """COUNT of STRAY_R (weight store), FRAME_BAD and SEQ_GAP (ingress) from presets: a carry through
    every upper bit, the step into the top part, saturation at all ones, and a clear there."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    counts = env.block.u_csr.count_q
    presets = {"EvStrayR": NEAR_TOP, "EvFrameBad": 0xFFFF_FFF3, "EvSeqGap": 0x7FFF_FFFC}
    for name, value in presets.items():
        await preset(env, counts[MODEL_EVENTS.index(name)], value)
    base = {name: model_count(env, name) for name in MODEL_EVENTS}

    async def check(where):
        wrong = []
        for name in MODEL_EVENTS:
            got = await read_count(env, name)
            expected = saturated(presets.get(name, 0) + model_count(env, name) - base[name])
            if got != expected:
                wrong.append(f"{name} {got:#x}, expected {expected:#x}")
        assert not wrong, f"after {where}: " + "; ".join(wrong)

    await check("the presets")
    for step in STEPS:
        await stray_burst(env, step)
        await check(f"{step} stray beats")
    env.log.info("COUNT STRAY_R at %#x", await read_count(env, "EvStrayR"))

    # one-beat frames, each one short and one frame past the expected number
    frames = iter(stimulus.noise_frames(41, 16))
    seq = 0x0300
    env.send_frame(seq, next(frames))
    await env.wait_frame_quiet()
    for _ in range(14):
        seq += 2
        env.send_frame(seq, next(frames), shape="early", count=1)
        await env.wait_frame_quiet(extra=QUIET)
        await check(f"frame {seq:#06x}")
    env.log.info("COUNT FRAME_BAD at %#x, SEQ_GAP at %#x", await read_count(env, "EvFrameBad"),
                 await read_count(env, "EvSeqGap"))

    # a clear at all ones, then a carry out of the low bits
    await env.apb.write(count_offset(env, "EvStrayR"), ALL_ONES)
    presets["EvStrayR"] = 0
    base["EvStrayR"] = model_count(env, "EvStrayR")
    await check("a clear of STRAY_R")
    await stray_burst(env, 9)
    await check("9 stray beats after the clear")
    assert await read_count(env, "EvStrayR") == 9
    env.check()


# LOG ARBITRATION
class StrayStream:
    """A stray R beat in every cycle until stopped; the model counts the beats taken."""

    def __init__(self, env):
        self.env = env
        self.running = False
        self.taken = 0
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._drive())

    async def _drive(self):
        dut = self.env.dut
        clk = self.env.clock_reset.clk
        await RisingEdge(clk)
        dut.m_axi_rdata.value = 0x0F0E_0D0C_0B0A_0908
        dut.m_axi_rresp.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_rlast.value = 1
        dut.m_axi_rvalid.value = 1
        # RREADY in the read-only phase is what the next edge takes the beat with
        while self.running:
            await ReadOnly()
            self.taken += int(dut.m_axi_rready.value)
            await RisingEdge(clk)
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rlast.value = 0

    async def stop(self):
        self.running = False
        await self.task
        self.env.board.call("stray_r", self.taken)
        return self.taken


@cocotb.test()
async def kv_records_meet_stray_beats(dut):
    """Two corrected words in one KV line give two KV records in a row while a stray R beat arrives
    in every cycle of the frame, so that a KV record meets a weight-store record at the log and waits
    behind it. Counters, masks and kept plus lost records against the model."""
    frames = iter(stimulus.features("tones_b"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 6 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    seq = 0x3100
    env.send_frame(seq, next(frames))
    await env.wait_frame_quiet()
    ping = env.board.engine.kv.tables[0].ping
    assert ping is not None, "no open page after the first frame"
    env.inject_kv("k", ping.page, kv_line_of(0, 0), [word_bit(0, 9), word_bit(1, 21)])

    stream = StrayStream(env)
    stream.start()
    env.send_frame(seq + 1, next(frames))
    await env.wait_frame_quiet(extra=QUIET)
    taken = await stream.stop()
    await env.cycles(QUIET)
    kept = await env.read("LOG_COUNT")
    lost = await env.read("LOG_LOST")
    records = model_records(env)
    env.log.info("%d stray beats in the frame, %d records kept, %d lost, model %d", taken, kept, lost, records)
    assert model_count(env, "EvKvCe") == 2, "the model did not see two corrected KV words"
    assert kept == LOG_DEPTH and kept + lost == records, f"{kept} kept and {lost} lost, model {records} records"
    seen, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    env.check()


# KV WRITE-BACK
@cocotb.test()
async def kv_write_back_reread_ue(dut):
    """A corrected word in a closed page of layer 0 is queued for write-back. While the last layer's
    pass runs, a second bit flips in the same word, so the re-read at frame end finds it uncorrectable,
    counts it and marks the page bad; the page is then retired and copied. Masks and counters against
    the model, which sees the same flip after the frame's passes."""
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 8 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    engine = env.board.engine
    seq = 0x3600
    for step in (0, PAGE_FRAMES):
        env.send_frame(seq + step, next(frames))
    await env.wait_frame_quiet()
    closed = engine.kv.tables[0].closed
    assert closed, "layer 0 has no closed page"
    page = closed[-1].page
    line = kv_line_of(1, 0)
    env.inject_kv("k", page, line, [word_bit(0, 9)])

    kvpage = env.block.u_kvpage
    clk = env.clock_reset.clk
    item = env.send_frame(seq + PAGE_FRAMES + 1, next(frames), kv_flips=[("k", page, line, [word_bit(0, 40)], [])])
    await item.done.wait()
    for _ in range(2 * FRAME_CYCLES):
        await RisingEdge(clk)
        await ReadOnly()
        if int(kvpage.pass_active_q.value) and int(kvpage.pass_layer_q.value) == LAST_LAYER:
            break
    else:
        raise AssertionError("the last layer's pass did not start")
    await RisingEdge(clk)
    assert env.board.outstanding() == 1, "the frame ended before the second flip"
    env.ram.flip_kv("k", page, line, [word_bit(0, 40)])
    await env.wait_frame_quiet()
    assert page in engine.kv.retired, "the model did not retire the page after the re-read"
    env.send_frame(seq + PAGE_FRAMES + 2, next(frames))
    await env.wait_frame_quiet()
    seen, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    assert seen["EvKvCe"] == 1 and seen["EvKvUe"] == 1, f"KV_CE {seen['EvKvCe']}, KV_UE {seen['EvKvUe']}"
    env.check()


# KV POOL
async def kv_idle(env, bound=40_000):
    """Wait until the page table has ended the frame-end work, which the mask does not wait for."""
    state = env.block.u_kvpage.u_table.state_q
    for _ in range(bound // 16):
        if int(state.value) == TABLE_IDLE:
            return
        await env.cycles(16)
    raise AssertionError(f"page table still busy {bound} cycles after the frame")


def lowest_slot(mask):
    return (mask & -mask).bit_length() - 1


def break_slot(env, page, mask):
    """A double-bit error in the K line of head 0 of the lowest valid slot."""
    slot = lowest_slot(mask)
    word = slot_words(slot)[0]
    env.inject_kv("k", page, kv_line_of(0, slot), [word_bit(word, 9), word_bit(word, 40)])


@cocotb.test()
async def bad_ping_without_pong(dut):
    """Uncorrectable words in two frames retire pages until layer 0 has no closed page and the pool
    is empty. The next frame then has no pong in layer 0 and finds an uncorrectable word in every
    ping. The other layers retire theirs at the commit, so layer 0's has no spare to be copied into
    and is dropped. Masks, pool and counters against the model."""
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 24 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    engine = env.board.engine
    tables = engine.kv.tables
    base = 0x5800

    # two slots in each of eight logical pages: seven closed pages and a ping in every layer
    for lpage in range(WINDOW_PAGES):
        for slot in range(2):
            env.send_frame(base + PAGE_FRAMES * lpage + slot, next(frames))
    await env.wait_frame_quiet()
    await kv_idle(env)
    seq = base + PAGE_FRAMES * (WINDOW_PAGES - 1) + 2
    assert all(len(table.closed) == WINDOW_PAGES - 1 for table in tables), "windows not full"

    # every closed page of layer 0 and all but the two newest of the other layers: eight copies
    # take the spares and the rest are dropped
    for layer, table in enumerate(tables):
        for index, entry in enumerate(table.closed):
            if layer == 0 or index < len(table.closed) - 2:
                break_slot(env, entry.page, entry.mask)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()
    await kv_idle(env)
    assert not engine.kv.free, f"pool holds {sorted(engine.kv.free)}"

    # the oldest page of each layer is released for the next pong, so it is left alone
    for table in tables:
        for entry in table.closed[1:]:
            if entry.mask:
                break_slot(env, entry.page, entry.mask)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()
    await kv_idle(env)
    assert not tables[0].closed and not engine.kv.free, (
        f"layer 0 holds {[entry.page for entry in tables[0].closed]}, pool {sorted(engine.kv.free)}"
    )

    # Every ping gets an uncorrectable word. The other layers take their pongs from their oldest
    # pages and retire their old pings at the commit, so the pool stays empty for layer 0.
    pings = [table.ping for table in tables]
    assert all(entry is not None and entry.mask for entry in pings), "a layer has no ping with a valid slot"
    bad_ping = pings[0].page
    for entry in pings:
        break_slot(env, entry.page, entry.mask)
    env.send_frame(seq, next(frames))
    seq += 1
    await env.wait_frame_quiet()
    await kv_idle(env)
    assert bad_ping in engine.kv.retired and tables[0].ping is None, (
        f"ping {bad_ping} of layer 0 not dropped: ping {tables[0].ping}, pool {sorted(engine.kv.free)}"
    )
    env.send_frame(seq, next(frames))
    await env.wait_frame_quiet()
    await kv_idle(env)
    seen, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    env.log.info("KV_UE %d, KV_RETIRE %d, pool %s", seen["EvKvUe"], seen["EvKvRetire"], sorted(engine.kv.free))
    env.check()


# RESIDUAL PATH
@cocotb.test()
async def residual_positive_saturation(dut):
    """Input, value, attention-output and feed-forward weights at the most positive code with unity
    norm gains drive the residual sums above the accumulator range; masks bit-exact."""
    weights = lntl_model.Weights.from_image(stimulus.weights_image("a"))
    most_positive = lns8.encode(0, 63)
    unity = lns8.encode(0, 0)
    weights.win[:] = most_positive
    for layer in weights.layers:
        layer.g1[:] = unity
        layer.g2[:] = unity
        for matrix in (layer.wv, layer.wo, layer.w1, layer.w2):
            matrix[:] = most_positive
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 10 * FRAME_CYCLES)
    await env.set_scrub(False)
    await env.load(weights.to_image(), expect_ok=True)
    frames = stimulus.features("tones_a")
    for seq in range(0x2500, 0x2503):
        env.send_frame(seq, frames[seq - 0x2500])
    await env.wait_frame_quiet()
    env.check()
