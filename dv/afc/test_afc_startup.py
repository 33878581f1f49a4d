import afc_regs as regs
import cocotb
from cocotb.triggers import ClockCycles

from afc_env import ENABLED, AfcEnv
from afc_stimulus import white_forward, white_samples

TAPS = 64
WALK_MISMATCH = "s_axis_fwd_tready and s_axis_mic_tready did not rise together after the walk"
ACCEPT_SLACK = 3  # cycles in which a COEF_DATA access waiting at the walk's end is served


def offered_from(env, mic, offset):
    """Microphone pairs offered from `offset` cycles after the walk's end, 0 for over the walk."""

    def samples(n):
        if offset and not (env.active and env.cycle >= env.walk_end + offset - 1):
            return None
        return mic[n]

    return samples


async def reset_with_walk_access(env, early, addr=None, value=0):
    """Reset with the first transfers offered as `early` gives; a write of `value` to `addr`, when given, is
    set up in the first cycle after reset and waits over the clear walk. Returns its completion cycle."""
    dut = env.dut
    cycles = env.clock_reset.reset_length()
    pending = None
    if addr is not None:

        async def walk_write():
            # the reset starts one edge after it is called and lasts `cycles` edges
            await ClockCycles(dut.clk_i, cycles + 1)
            return await env.apb.transfer(addr, True, value & 0xFFFFFFFF, aligned=True)

        pending = cocotb.start_soon(walk_write())
    await env.reset(cycles, early=early)
    if pending is None:
        return None
    _data, err = await pending
    assert not err, f"PSLVERR on the write of {addr:#05x} over the walk"
    # one that ended with the walk, before the monitor started, goes to the model here
    if not env.apb_waits:
        env.model.write(addr, value)
    # a waiting COEF_DATA access goes first, so the microphone TREADY may follow the forward one
    if WALK_MISMATCH in env.board.errors:
        env.board.errors.remove(WALK_MISMATCH)
    served = [cycle for cycle, where, write, _wait in env.apb_waits if where == addr and write]
    return served[0] if served else env.walk_end


# FIRST TICKS AFTER THE CLEAR WALK
# (COEF_DATA write over the walk, microphone offered from this many cycles after the walk's end)
FIRST_TICK_CASES = ((True, 0), (True, 3), (True, 4), (False, 0), (False, 1), (False, 2))
FIRST_TICK_RUN = 24


@cocotb.test()
async def back_to_back_from_walk_end(dut):
    """Coefficients written through the window over the clear walk or between the first passes, back-to-back
    ticks from the walk's end or a few cycles later, EN from the second tick: e bit-exact while yhat uses them."""
    env = AfcEnv(dut)
    env.start(bound_cycles=200_000)
    rng = env.rng
    for walk_write, offset in FIRST_TICK_CASES:
        mic = white_samples(rng, FIRST_TICK_RUN, scale=3000)
        forward = white_forward(rng, FIRST_TICK_RUN + 64, scale=3000)
        coefs = [rng.choice((1, -1)) * rng.randrange(1 << 28, 1 << 30) for _ in range(3)]
        env.set_streams("back_to_back", "ahead", 0.0, 0.0)
        early = (offered_from(env, mic, offset), FIRST_TICK_RUN, forward)
        served = await reset_with_walk_access(env, early, regs.COEF_DATA if walk_write else None, coefs[0])

        # settings for the second tick on, written while the first pass runs
        await env.apply({regs.DELAY: 1, regs.PREFILL: 1, regs.PROBE_MIN: 0x200})
        await env.write(regs.CTRL, ENABLED)
        if not walk_write:
            # each waits for a pass to end and goes ahead of the next tick
            await env.write_coefficients(0, 0, coefs[:2])
            await env.write_coefficients(0, 1, coefs[2:])
        await env.wait_ticks()
        await env.check_final()

        walk_end = env.walk_end
        first = env.mic_cycles[0] - walk_end
        spacing = [b - a for a, b in zip(env.mic_cycles, env.mic_cycles[1:6])]
        env.log.info("walk write %s, offered from +%d: first tick at walk end +%d, walk write served at +%s, "
                     "next ticks %s cycles apart", walk_write, offset, first,
                     "-" if served is None else served - walk_end, spacing)
        assert first <= offset + (ACCEPT_SLACK if walk_write else 0), (
            f"first tick {first} cycles after the walk, offered from {offset}")
        records = env.board.records
        live = env.model.live
        assert live[0][0] != 0, "model: tap 0 of channel 0 not written"
        reached = [record.n for record in records[:6] if record.e != record.y]
        assert reached and reached[0] <= 3, f"model: e equals y on the first ticks, yhat at {reached}"
        env.log.info("model: e differs from y from tick %d, tap 0 of channel 0 %#x", reached[0],
                     int(live[0][0]) & 0xFFFFFFFF)
    env.finish()


def offered_after(env, mic, last_addr, offset):
    """Microphone pairs offered from `offset` cycles after the write to `last_addr` has completed."""

    def samples(n):
        done = [cycle for cycle, addr, _data, _err in env.board.writes if addr == last_addr]
        if not env.active or not done or env.cycle < done[0] + offset:
            return None
        return mic[n]

    return samples


# (write waiting over the walk, microphone offered from this many cycles after the last setting)
SETUP_CASES = ((regs.COEF_DATA, 0), (regs.COEF_DATA, 1), (regs.COEF_DATA, 2), (regs.CTRL, 0), (regs.CTRL, 1),
               (regs.CTRL, 2))


@cocotb.test()
async def second_tick_uses_first_pass(dut):
    """A tap and the settings written from the clear walk on, the first tick a few cycles after them and the
    next ones back to back: e of the second tick subtracts the yhat of the first pass, bit-exact."""
    env = AfcEnv(dut)
    env.start(bound_cycles=200_000)
    rng = env.rng
    for walk_addr, offset in SETUP_CASES:
        mic = white_samples(rng, FIRST_TICK_RUN, scale=3000)
        forward = white_forward(rng, FIRST_TICK_RUN + 64, scale=3000, zero=False)
        tap = rng.choice((1, -1)) * rng.randrange(1 << 29, 1 << 30)
        window = {regs.COEF_DATA: tap, regs.CTRL: ENABLED}
        # D = 1 and PREFILL = 1, so that the first pass forms yhat from g of the first tick and the tap
        settings = [(regs.DELAY, 1), (regs.PREFILL, 1)]
        settings += [(addr, value) for addr, value in window.items() if addr != walk_addr]
        last_addr = settings[-1][0]
        env.set_streams("back_to_back", "ahead", 0.0, 0.0)
        early = (offered_after(env, mic, last_addr, offset), FIRST_TICK_RUN, forward)
        served = await reset_with_walk_access(env, early, walk_addr, window[walk_addr])
        for addr, value in settings:
            assert not await env.write(addr, value), f"PSLVERR on the setting {addr:#05x}"
        await env.wait_ticks()
        await env.check_final()

        walk_end = env.walk_end
        first = env.mic_cycles[0]
        spacing = [b - a for a, b in zip(env.mic_cycles, env.mic_cycles[1:6])]
        done = next(cycle for cycle, addr, _data, _err in env.board.writes if addr == last_addr)
        env.log.info("%s over the walk, served at walk end +%d, settings done at +%d, first tick at +%d, next "
                     "ticks %s cycles apart", "COEF_DATA" if walk_addr == regs.COEF_DATA else "CTRL",
                     served - walk_end, done - walk_end, first - walk_end, spacing)
        records = env.board.records
        assert first == done + 1 + offset, (
            f"first tick {first - done} cycles after the last setting, offered from {offset + 1}")
        assert records[0].took, "model: the first tick took no forward sample"
        assert records[1].e != records[1].y, "model: e of the second tick does not depend on the first pass"
        env.log.info("model: g %d at the first tick, y %s and e %s at the second", records[0].g, records[1].y,
                     records[1].e)
    env.finish()


# SNAPSHOT INTERVAL COUNTED FROM RESET
SNAP_INTERVALS = (3, 4, 5)
SNAP_RUN = 40
PATH_TAPS = 8


def path_samples(env, paths, noise, delay):
    """Microphone pairs from the receiver samples through `paths` (Q2.30), plus noise, once u[n-D] has left."""

    def samples(n):
        u = env.u_history()
        if len(u) < n - delay + 1:
            return None
        pair = []
        for channel in (0, 1):
            total = sum(h * u[n - delay - k] for k, h in enumerate(paths[channel]) if n - delay - k >= 0)
            value = noise[n][channel] + ((total + (1 << 29)) >> 30)
            pair.append(max(-32768, min(32767, value)))
        return tuple(pair)

    return samples


async def read_snapshots(env):
    return [await env.read_coefficients(1, channel) for channel in (0, 1)]


@cocotb.test()
async def snapshot_interval_from_reset(dut):
    """A small SNAP_INTERVAL set right after reset, with adaptation on host-written coefficients: the snapshot
    bank read back after the first interval and after some tens of ticks."""
    env = AfcEnv(dut)
    env.start(bound_cycles=300_000)
    rng = env.rng
    intervals = list(SNAP_INTERVALS)
    rng.shuffle(intervals)
    for interval in intervals:
        delay = rng.randint(1, 2)
        ticks = interval + 1 + SNAP_RUN
        paths = [[rng.randrange(-(1 << 29), 1 << 29) for _ in range(PATH_TAPS)] for _ in (0, 1)]
        live = [[(paths[c][k] if k < PATH_TAPS else 0) + rng.randrange(-(1 << 22), 1 << 22) for k in range(TAPS)]
                for c in (0, 1)]
        snap = [[rng.randrange(-(1 << 24), 1 << 24) for _ in range(TAPS)] for _ in (0, 1)]
        noise = white_samples(rng, ticks, scale=300)
        env.set_streams("back_to_back", "ahead", 0.0, 0.0)
        await env.reset()

        # right after reset
        env.feed_forward(white_forward(rng, ticks + 64, scale=3000))
        await env.apply({regs.SNAP_INTERVAL: interval, regs.DELAY: delay, regs.PREFILL: 1})
        for channel in (0, 1):
            await env.write_coefficients(0, channel, live[channel])
            await env.write_coefficients(1, channel, snap[channel])
        await env.write(regs.CTRL, ENABLED)
        samples = path_samples(env, paths, noise, delay)

        # to the first snapshot, then the bank
        env.send(samples, interval + 1)
        await env.settle()
        await read_snapshots(env)
        records = env.board.records
        taken = [record.n for record in records if any(record.snapshot)]
        env.log.info("interval %d, D %d: model snapshots in passes %s of %d", interval, delay, taken, len(records))
        assert taken == [interval], f"model: first snapshot not in pass {interval}"
        assert [[int(value) for value in bank] for bank in env.model.snap] != snap, "model: snapshot bank not written"

        # some tens of ticks more
        env.send(samples, SNAP_RUN)
        await env.wait_ticks()
        await read_snapshots(env)
        await env.check_final()
        taken = [record.n for record in env.board.records if any(record.snapshot)]
        moved = sum(record.mantissa != (0, 0) for record in env.board.records)
        env.log.info("model: snapshots in passes %s, %d ticks with a non-zero step", taken, moved)
        assert len(taken) >= SNAP_RUN // interval, "model: too few snapshots"
    env.finish()
