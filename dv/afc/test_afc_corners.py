import afc_regs as regs
import cocotb
from afc_model import AfcModel
from cocotb.triggers import ClockCycles, RisingEdge

from afc_env import ENABLED, PASS_BOUND, AfcEnv, level
from afc_stimulus import UNMAPPED, HostTraffic, white_forward, white_samples

COEF_MAX = 0x7FFFFFFF
COEF_MIN = -0x80000000
ONE = 0x40000000  # 1.0 in Q2.30
MODES = (0, regs.CTRL_EN, regs.CTRL_EN | regs.CTRL_PROBE, regs.CTRL_EN | regs.CTRL_ADAPT, ENABLED,
         regs.CTRL_PROBE | regs.CTRL_ADAPT, regs.CTRL_ADAPT)
SWEEP = range(-6, 2)  # access starts around the measured gap between back-to-back ticks
PROBE_ONLY_SETTINGS = {  # no forward samples, so g stays 0 in prefill and u is the probe alone
    regs.PROBE_MIN: 0x1000,
    regs.PROBE_MAX: 0x1000,
    regs.MU_SHIFT: 20,
    regs.DELAY: 1,
    regs.POW_SHIFT: 3,
    regs.DIV_SHIFT: 1,
    regs.DIV_HOLD: 6,
}


async def start(dut, bound_cycles):
    env = AfcEnv(dut)
    env.start(bound_cycles)
    await env.reset()
    return env


async def next_fire(env):
    """Returns at the first clock edge that takes a microphone transfer."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk_i)
        if level(dut.s_axis_mic_tvalid) and level(dut.s_axis_mic_tready):
            return


async def measure_gap(env, samples, ticks=12):
    """Edges from one microphone transfer to the next with back-to-back ticks and free outputs."""
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    first = env.ticks
    env.send(samples, ticks)
    await env.wait_ticks(first + ticks)
    gap = min(gap for start, gap, _clean in env.gaps if start >= env.mic_cycles[first])
    env.log.info("back-to-back ticks are %d cycles apart", gap)
    return gap


def window_values(env, bank, channel, values):
    return [(env.coef_addr(bank, channel, tap), value) for tap, value in enumerate(values)]


async def load_bank(env, model, bank, channel, values):
    """Writes a bank through the window, and into a stand-alone model when one is given."""
    await env.write_coefficients(bank, channel, values)
    if model is not None:
        model.write(regs.COEF_ADDR, env.coef_addr(bank, channel))
        for value in values:
            model.write(regs.COEF_DATA, value)


async def start_adapting(env, ticks, settings):
    """White microphone pairs and forward samples for `ticks` ticks, the settings written in their order
    and CTRL enabled. Returns the microphone pairs, which the caller sends."""
    mic = white_samples(env.rng, ticks, scale=3000)
    env.feed_forward(white_forward(env.rng, ticks + 64, scale=3000))
    await env.apply(settings)
    await env.write(regs.CTRL, ENABLED)
    return mic


def large_bank(taps=8):
    return [ONE if tap < taps else 0 for tap in range(64)]


def small_bank(rng):
    return [rng.randrange(-(1 << 22), 1 << 22) for _ in range(64)]


# BULK DELAY
@cocotb.test()
@cocotb.parametrize(delay=(1, 64))
async def delay_limits(dut, delay):
    """D at 1 and at 64 while the canceller adapts, then the other limit in mid-stream."""
    env = await start(dut, bound_cycles=300_000)
    ticks = 600
    settings = {regs.DELAY: delay, regs.MU_SHIFT: 4, regs.PREFILL: 8, regs.SNAP_INTERVAL: 50}
    mic = await start_adapting(env, ticks, settings)
    env.set_streams("back_to_back", "ahead", 0.1, 0.1)
    env.send(lambda n: mic[n], ticks)
    host = HostTraffic(env, {"window_read": 4, "error": 0}).start()
    await env.wait_ticks(ticks // 2)
    await env.write(regs.DELAY, 65 - delay)
    await env.wait_ticks()
    await host.stop()
    await env.check_final()
    env.finish()


# UNDERRUNS
@cocotb.test()
async def underrun_after_prefill(dut):
    """PREFILL = 1 with one forward sample, so tick 0 takes it and tick 1 underruns. Then an underrun inside a
    run of back-to-back ticks, and starved bursts."""
    env = await start(dut, bound_cycles=400_000)
    rng = env.rng
    ticks = 400
    mic = white_samples(rng, ticks, scale=2000)
    forward = white_forward(rng, 400, scale=4000, zero=False)
    await env.apply({regs.PREFILL: 1})
    await env.write(regs.CTRL, ENABLED)
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    env.feed_forward(forward[:1])
    await env.clock_reset.wait(64)
    assert env.fwd.sent == 1, "the forward sample was not taken before the first tick"
    env.send(lambda n: mic[n], 8)
    await env.wait_ticks(8)

    # six samples for a run of twelve back-to-back ticks, so the seventh tick of the run underruns
    env.feed_forward(forward[1:7])
    await env.clock_reset.wait(200)
    assert env.fwd.sent == 6, "the six forward samples were not taken before the run"
    run_start = env.ticks
    env.send(lambda n: mic[n], 12)
    await env.wait_ticks(run_start + 12)

    # bursts of ticks against a forward stream that keeps falling behind
    env.feed_forward(forward[7:])
    env.set_streams("bursts", "starved", 0.1, 0.1)
    env.send(lambda n: mic[n], ticks - env.ticks)
    await env.wait_ticks()
    await env.check_final()

    records = env.board.records
    assert records[0].took and not records[0].underrun, "model: tick 0 did not take the prefilled sample"
    assert records[1].underrun, "model: tick 1 did not underrun"
    inside = run_start + 6
    assert records[inside].underrun and all(records[n].took for n in range(run_start, inside)), (
        "model: the run of ticks did not underrun on its seventh tick")
    cycles = env.mic_cycles
    spacing = max(cycles[n + 1] - cycles[n] for n in range(run_start, run_start + 11))
    underruns = [record.n for record in records if record.underrun]
    env.log.info("underruns at %d ticks, first at %s; the run of 12 ticks was at most %d cycles apart",
                 len(underruns), underruns[:8], spacing)
    assert spacing <= PASS_BOUND, "the run of ticks was not back to back"
    env.finish()


# DIVERGENCE AND SNAPSHOTS
def probe_only_model(settings, banks, mic, ticks):
    """Runs the model alone on a setup made before the first tick, with no forward samples."""
    model = AfcModel()
    for addr, value in settings.items():
        model.write(addr, value)
    for (bank, channel), values in banks.items():
        model.write(regs.COEF_ADDR, (regs.COEF_SNAPSHOT if bank else 0) | (regs.COEF_CHANNEL if channel else 0))
        for value in values:
            model.write(regs.COEF_DATA, value)
    records = []
    for n in range(ticks):
        model.tick(*mic[n])
        records.append(model.last)
    return records


async def probe_only_run(env, settings, banks, mic, ticks):
    for addr, value in settings.items():
        if addr != regs.CTRL:
            await env.write(addr, value)
    for (bank, channel), values in banks.items():
        await env.write_coefficients(bank, channel, values)
    await env.write(regs.CTRL, settings[regs.CTRL])
    env.set_streams("random", None, 0.2, 0.2)
    env.send(lambda n: mic[n], ticks)
    await env.wait_ticks()
    await env.check_final()


@cocotb.test()
async def diverge_both_channels(dut):
    """Both channels diverge on one tick and restore in the next pass."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 120
    pair = white_samples(rng, ticks, scale=2000)
    mic = [(y0, y0) for y0, _y1 in pair]
    settings = dict(PROBE_ONLY_SETTINGS)
    settings.update({regs.IRQ_ENABLE: regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1, regs.CTRL: ENABLED})
    snapshot = small_bank(rng)
    banks = {(0, 0): large_bank(), (0, 1): large_bank(), (1, 0): snapshot, (1, 1): snapshot}
    await probe_only_run(env, settings, banks, mic, ticks)
    both = [record.n for record in env.board.records if record.diverge == (True, True)]
    env.log.info("both channels diverged at ticks %s", both)
    assert both, "model: no tick with both channels diverging"
    assert all(env.board.records[n + 1].restore == (True, True) for n in both if n + 1 < ticks)
    env.finish()


@cocotb.test()
async def snapshot_due_at_divergence(dut):
    """Channel 0 diverges on the tick that ends a snapshot interval while channel 1 is due for its snapshot."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 120
    # a silent channel 1 keeps its e, averages and coefficients at zero, so it stays clean
    mic = [(y0, 0) for y0, _y1 in white_samples(rng, ticks, scale=2000)]
    settings = dict(PROBE_ONLY_SETTINGS)
    settings.update({regs.SNAP_INTERVAL: 0, regs.CTRL: ENABLED})
    banks = {(0, 0): large_bank(), (0, 1): [0] * 64, (1, 0): small_bank(rng), (1, 1): small_bank(rng)}

    # the interval is set to end on the tick of the first divergence, found by the model alone
    first = next(record.n for record in probe_only_model(settings, banks, mic, ticks) if record.diverge[0])
    settings[regs.SNAP_INTERVAL] = first + 1
    record = probe_only_model(settings, banks, mic, ticks)[first]
    assert record.interval_end and record.diverge == (True, False) and record.snapshot_due == (False, True), (
        f"model: tick {first} is not the intended meeting: {record}")
    env.log.info("divergence of channel 0 and snapshot of channel 1 due at tick %d", first)

    await probe_only_run(env, settings, banks, mic, ticks)
    following = env.board.records[first + 1]
    assert following.restore == (True, False) and following.snapshot == (False, True)
    env.finish()


# HOST WINDOW AT THE EDGES OF A PASS
@cocotb.test()
async def window_at_pass_end(dut):
    """COEF_DATA writes and reads whose access phase starts in the last cycles of a pass and just after it."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 200
    mic = await start_adapting(env, ticks, {regs.MU_SHIFT: 6, regs.PREFILL: 4})
    gap = await measure_gap(env, lambda n: mic[n])
    env.send(lambda n: mic[n], ticks - env.ticks)
    for write in (True, False):
        for offset in SWEEP:
            start_edge = gap + offset
            await next_fire(env)
            await env.apb.transfer(regs.COEF_ADDR, True, rng.randrange(256), aligned=True)
            await ClockCycles(dut.clk_i, start_edge - 2)
            value = rng.randrange(-(1 << 26), 1 << 26) & 0xFFFFFFFF
            await env.apb.transfer(regs.COEF_DATA, write, value if write else 0, aligned=True)
            wait = env.apb_waits[-1][3]
            env.log.info("COEF_DATA %s set up %d cycles after a transfer waited %d cycles",
                         "write" if write else "read", start_edge, wait)
    await env.wait_ticks()
    await env.check_final()
    env.finish()


# REGISTER ALIASES
def alias(rng, addr):
    return addr | rng.randint(1, 3)


@cocotb.test()
async def register_aliases(dut):
    """COEF_ADDR, COEF_DATA, the settings, ID and unmapped words accessed with PADDR bits 1:0 from 1 to 3."""
    env = await start(dut, bound_cycles=100_000)
    rng = env.rng
    model = env.model

    # window from COEF_ADDR = 0, then from random words
    for first in [0] + [rng.randrange(256) for _ in range(3)]:
        values = [rng.getrandbits(32) for _ in range(rng.randint(2, 8))]
        assert not await env.write(alias(rng, regs.COEF_ADDR), first)
        for value in values:
            assert not await env.write(alias(rng, regs.COEF_DATA), value)
        seen = await env.read(alias(rng, regs.COEF_ADDR))
        expected = model.read(regs.COEF_ADDR)[0]
        if seen != expected or expected != (first + len(values)) % 256:
            env.board.error(f"COEF_ADDR {seen:#x} after {len(values)} writes from {first:#x}, model {expected:#x}")
        assert not await env.write(alias(rng, regs.COEF_ADDR), first)
        for tap, value in enumerate(values):
            seen = await env.read(alias(rng, regs.COEF_DATA))
            if seen != value:
                env.board.error(f"COEF_DATA word {(first + tap) % 256:#x} read {seen:#010x}, written {value:#010x}")
        seen = await env.read(alias(rng, regs.COEF_ADDR))
        if seen != model.read(regs.COEF_ADDR)[0]:
            env.board.error(f"COEF_ADDR {seen:#x} after the readback, model {model.read(regs.COEF_ADDR)[0]:#x}")

    # settings, ID and unmapped words
    for addr, (mask, _reset) in regs.SETTINGS.items():
        if addr == regs.COEF_ADDR:
            continue
        low, high = regs.RANGES.get(addr, (0, mask))
        value = rng.randint(low, high)
        assert not await env.write(alias(rng, addr), value)
        seen = await env.read(alias(rng, addr))
        if seen != value & mask or seen != model.read(addr)[0]:
            env.board.error(f"setting {addr:#05x} read {seen:#x}, written {value:#x} under mask {mask:#x}")
    if await env.read(alias(rng, regs.ID)) != regs.ID_VALUE:
        env.board.error("ID differs at an alias")
    for addr in UNMAPPED:
        _data, err = await env.apb.transfer(alias(rng, addr), False)
        if not err:
            env.board.error(f"no PSLVERR on a read at {addr:#05x}")

    await env.check_final()
    env.finish()


# MODE CHANGES
@cocotb.test()
async def mode_toggles(dut):
    """EN, PROBE and ADAPT written at random times and in the cycle of a microphone transfer."""
    env = await start(dut, bound_cycles=400_000)
    rng = env.rng
    ticks = 700
    mic = await start_adapting(env, ticks, {regs.MU_SHIFT: 5, regs.PREFILL: 4, regs.SNAP_INTERVAL: 40})
    gap = await measure_gap(env, lambda n: mic[n])

    # writes that complete in the cycles around a transfer
    env.send(lambda n: mic[n], ticks - env.ticks)
    for offset in range(-4, 1):
        for _repeat in range(4):
            await next_fire(env)
            await ClockCycles(dut.clk_i, gap + offset)
            await env.apb.transfer(regs.CTRL, True, rng.choice(MODES), aligned=True)

    # random writes under random ticks and stalls
    env.set_streams("random", "steady", 0.3, 0.3)
    while not env.mic.finished():
        await env.clock_reset.wait(rng.randint(1, 400))
        await env.write(regs.CTRL, rng.choice(MODES))
    await env.write(regs.CTRL, ENABLED)
    await env.check_final()
    modes = {record.n: record.mantissa != (0, 0) for record in env.board.records}
    env.log.info("%d of %d ticks adapted", sum(modes.values()), len(modes))
    env.finish()


# BACKPRESSURE
@cocotb.test()
async def outputs_stalled(dut):
    """Both outputs stalled over many tick times, then one at a time, with the microphone offered throughout."""
    env = await start(dut, bound_cycles=300_000)
    ticks = 300
    mic = await start_adapting(env, ticks, {regs.MU_SHIFT: 6, regs.PREFILL: 4})
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    env.send(lambda n: mic[n], ticks)
    await env.wait_ticks(10)
    for err_stall, rcv_stall in ((1.0, 1.0), (0.0, 1.0), (1.0, 0.0), (1.0, 1.0)):
        before = env.ticks
        env.set_streams(err_stall=err_stall, rcv_stall=rcv_stall)
        await env.clock_reset.wait(8 * PASS_BOUND)
        taken = env.ticks - before
        held = {name: env.ticks - len(env.beats[name]) for name in ("err", "rcv")}
        env.log.info("stall e %.0f u %.0f: %d ticks taken, %s beats held", err_stall, rcv_stall, taken, held)
        assert max(held.values()) == 4, f"stalled outputs hold {held} beats, expected 4 on a stalled output"
        env.set_streams(err_stall=0.0, rcv_stall=0.0)
        await env.wait_ticks(env.ticks + 6)
    env.set_streams(err_stall=0.8, rcv_stall=0.8, max_run=40)
    await env.wait_ticks()
    await env.check_final()
    env.finish()


# SATURATION
@cocotb.test()
async def saturation(dut):
    """e, u and coefficients driven into saturation, counted in CLIP and SAT."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 300
    mic = white_samples(rng, ticks, scale=12000, extremes=0.3)
    forward = [rng.choice((32767, -32768, 30000, -30000)) if rng.random() < 0.5 else rng.randint(-20000, 20000)
               for _ in range(ticks + 64)]
    env.feed_forward(forward)
    await env.apply({
        regs.PROBE_MIN: 0x7FFF,
        regs.PROBE_MAX: 0x7FFF,
        regs.MU_SHIFT: 0,
        regs.DELTA: 0,
        regs.DELAY: 1,
        regs.PREFILL: 8,
        regs.DIV_HOLD: 0xFFFF,
    })
    await load_bank(env, None, 0, 0, [-ONE if tap == 0 else 0 for tap in range(64)])
    await load_bank(env, None, 0, 1, [COEF_MAX - tap if tap % 2 else COEF_MIN + tap for tap in range(64)])
    await env.write(regs.CTRL, ENABLED)
    env.set_streams("random", "ahead", 0.2, 0.2)
    env.send(lambda n: mic[n], ticks)
    await env.wait_ticks()
    await env.check_final()
    counters = env.model.counters
    env.log.info("CLIP %d, SAT %d over %d ticks", counters["CLIP"], counters["SAT"], ticks)
    assert counters["CLIP"] > 0 and counters["SAT"] > 0, "model: no saturation reached"
    env.finish()


# RESET
WALK_MISMATCH = "s_axis_fwd_tready and s_axis_mic_tready did not rise together after the walk"


async def watch_walk(env, edges):
    """Edges, counted from the first one with rst_ni high, at which each TREADY and PREADY is first seen."""
    dut = env.dut
    while level(dut.rst_ni):
        await RisingEdge(dut.clk_i)
    while not level(dut.rst_ni):
        await RisingEdge(dut.clk_i)
    names = {"fwd": dut.s_axis_fwd_tready, "mic": dut.s_axis_mic_tready, "pready": dut.s_apb_pready}
    for edge in range(4 * PASS_BOUND):
        for name, handle in names.items():
            if name not in edges and level(handle) and (name != "pready" or level(dut.s_apb_penable)):
                edges[name] = edge
        if len(edges) == len(names):
            return
        await RisingEdge(dut.clk_i)


async def reset_at(env, after_fire, cycles, access=None):
    """Reset `after_fire` edges after a microphone transfer. `access` (addr, write, data) starts its setup
    phase in the first cycle after reset. Returns the access's (data, pslverr)."""
    dut = env.dut
    await next_fire(env)
    await ClockCycles(dut.clk_i, after_fire)
    edges = {}
    watcher = cocotb.start_soon(watch_walk(env, edges))
    pending = None
    if access is not None:
        addr, write, data = access

        async def early():
            # the reset starts one edge after it is called and lasts `cycles` edges
            await ClockCycles(dut.clk_i, cycles + 1)
            return await env.apb.transfer(addr, write, data, aligned=True)

        pending = cocotb.start_soon(early())
    await env.reset(cycles)
    result = None
    if pending is not None:
        result = await pending
        # An access that ended with the walk, before the monitor of this run started, is given to the
        # model here. One that ended later was seen by the monitor.
        if not env.apb_waits:
            if write:
                env.model.write(addr, data)
            else:
                env.model.read(addr)
    await ClockCycles(dut.clk_i, 8)
    watcher.cancel()
    env.log.info("first edges after reset: %s", edges)

    # A COEF_DATA access that waited over the walk is served before the first tick, as an access and a
    # transfer offered together are, so the microphone TREADY may follow the forward one by the serving
    # cycles. The environment's check that they rise together does not hold there, and is replaced by this one.
    if access is not None and addr == regs.COEF_DATA:
        assert "pready" in edges and "mic" in edges and "fwd" in edges, f"no PREADY or TREADY after reset: {edges}"
        assert edges["pready"] < edges["mic"] <= edges["fwd"] + 3, (
            f"COEF_DATA access not served first within 3 cycles of the walk's end: {edges}")
        if WALK_MISMATCH in env.board.errors:
            env.board.errors.remove(WALK_MISMATCH)
    return result


async def traffic(env, mic, forward, count):
    await env.apply({regs.MU_SHIFT: 6, regs.PREFILL: 4})
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(forward)
    env.set_streams("random", "steady", 0.2, 0.2)
    env.send(lambda n: mic[n], count)


@cocotb.test()
async def reset_in_pass(dut):
    """Resets in mid-pass and in mid-traffic, each alone and with an APB access in the first cycle after it."""
    env = await start(dut, bound_cycles=600_000)
    rng = env.rng
    ticks = 120
    mic = white_samples(rng, ticks, scale=3000)
    forward = white_forward(rng, ticks + 64, scale=3000)
    delay = rng.randint(2, 64)
    cases = (
        ("alone, mid-pass", 40, None),
        ("alone, late in the pass", 120, None),
        ("DELAY write after it", 60, (regs.DELAY, True, delay)),
        ("ID read after it", 10, (regs.ID, False, 0)),
        ("COEF_DATA write after it", 90, (regs.COEF_DATA, True, 0x01234567)),
        ("COEF_DATA read after it", 2, (regs.COEF_DATA, False, 0)),
    )
    for name, after_fire, access in cases:
        await traffic(env, mic, forward, ticks)
        await env.wait_ticks(20)
        cycles = env.clock_reset.reset_length()
        result = await reset_at(env, after_fire, cycles, access)
        env.log.info("reset %s: %d edges after a transfer, %d cycles long, access result %s", name, after_fire,
                     cycles, result)
        if access is not None:
            addr, write, _data = access
            assert result[1] == 0, f"PSLVERR on the access after reset to {addr:#05x}"
            if addr == regs.ID:
                assert result[0] == regs.ID_VALUE, f"ID read after reset returned {result[0]:#x}"
            if addr == regs.COEF_DATA and not write:
                assert result[0] == 0, f"COEF_DATA read after reset returned {result[0]:#x}"
        await traffic(env, mic, forward, 40)
        await env.wait_ticks()
        await env.check_final()
    env.finish()
