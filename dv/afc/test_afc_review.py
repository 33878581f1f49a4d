import afc_regs as regs
import cocotb
from afc_cases import OpenLoop

from afc_env import ENABLED, PASS_BOUND, AfcEnv, figure
from afc_stimulus import HostTraffic, open_loop_samples, white_forward, white_samples

TAPS = 64
COEF_MAX = 0x7FFFFFFF
COEF_MIN = -0x80000000
PROBE_LOUD = 0x400  # probe floor near -30 dBFS, where a lagging P_w moved tap 0 by about 14.5
UPDATES = TAPS


async def start(dut, bound_cycles):
    env = AfcEnv(dut)
    env.start(bound_cycles)
    await env.reset()
    return env


async def live_bank(env):
    return [await env.read_coefficients(0, channel) for channel in (0, 1)]


async def one_tick(env):
    env.mic.limit = env.mic.sent + 1
    await env.wait_ticks()


def sample_at(values, index):
    return values[index] if index >= 0 else 0


def update_bound(env, n, delay, mu_shift, delta):
    """Largest |f change| per tap of tick n allowed by mu e w / (P_w + delta), from the port samples alone.

    The forward path is silent, so u is w. The table's intervals are 1/64 wide and read at their middle,
    and the mantissa and update roundings add at most 1 / den and half an LSB."""
    u = env.beats["rcv"]
    window = [sample_at(u, n - delay - k) for k in range(TAPS)]
    den = sum(w * w for w in window) + (delta or 1)
    scale = 1 << (30 - mu_shift)
    bounds = []
    for channel in (0, 1):
        e = abs(env.beats["err"][n][channel])
        bounds.append([scale * abs(w) * (1.0079 * e + 1.0) / den + 0.5 for w in window])
    return bounds, window


async def probe_start_updates(env, delay, mu_shift, delta, count):
    """One tick at a time with the live bank read back after each, every change checked against its bound.

    Returns the largest change seen, in LSBs of Q2.30."""
    before = await live_bank(env)
    largest = 0
    updates = 0
    first_update = None
    for _ in range(count):
        n = env.ticks
        await one_tick(env)
        after = await live_bank(env)
        bounds, window = update_bound(env, n, delay, mu_shift, delta)
        for channel in (0, 1):
            for tap in range(TAPS):
                change = after[channel][tap] - before[channel][tap]
                largest = max(largest, abs(change))
                if abs(change) > bounds[channel][tap]:
                    env.board.error(
                        f"tick {n} channel {channel} tap {tap}: change {change} above the bound "
                        f"{bounds[channel][tap]:.1f} (w {window[tap]}, e {env.beats['err'][n][channel]})"
                    )
        if any(window):
            updates += 1
            if first_update is None:
                first_update = n
        before = after
    env.log.info("%d ticks with a non-zero update window from tick %s, largest change %d (2^%.1f)", updates,
                 first_update, largest, largest.bit_length() - 1 if largest else float("-inf"))
    return largest, updates


async def write_cycle(env, addr, data):
    """A register write; returns the cycle in which it completed."""
    await env.write(addr, data)
    await env.clock_reset.cycles(1)
    return next(cycle for cycle, where, _data, _err in reversed(env.board.writes) if where == addr)


# A2: PROBE STARTED AFTER SILENCE
# No forward sample is sent, so g is zero, u is w, and the open-loop microphones hear the probe alone.
@cocotb.test()
async def a2_probe_after_reset(dut):
    """Probe at about -30 dBFS from the first tick after reset, default DELTA: the first 64 updates."""
    env = await start(dut, bound_cycles=200_000)
    case = OpenLoop("white_a", 200)
    settings = {regs.PROBE_MIN: PROBE_LOUD, regs.DIV_HOLD: 0xFFFF}
    await env.apply(settings)
    await env.write(regs.CTRL, ENABLED)
    env.send(open_loop_samples(env, case), 0)
    env.set_streams("back_to_back", err_stall=0.0, rcv_stall=0.0)
    delay = regs.SETTINGS[regs.DELAY][1]
    _largest, updates = await probe_start_updates(
        env, delay, regs.SETTINGS[regs.MU_SHIFT][1], regs.SETTINGS[regs.DELTA][1], delay + UPDATES + 2
    )
    assert updates >= UPDATES, f"only {updates} ticks had a non-zero update window"
    assert all(record.g == 0 for record in env.board.records), "forward path not silent"
    await env.check_final()
    env.finish()


@cocotb.test()
async def a2_probe_toggled(dut):
    """Probe on, then off for longer than the histories while ADAPT stays on, then on again."""
    env = await start(dut, bound_cycles=400_000)
    case = OpenLoop("white_a", 800)
    await env.apply({regs.PROBE_MIN: PROBE_LOUD, regs.DIV_HOLD: 0xFFFF, regs.SNAP_INTERVAL: 0})
    await env.write(regs.CTRL, ENABLED)
    samples = open_loop_samples(env, case)
    env.send(samples, 200)
    env.set_streams("back_to_back", err_stall=0.2, rcv_stall=0.2)
    await env.wait_ticks()

    # probe off: the history keeps older w for a while, yet no coefficient may move
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_ADAPT)
    frozen = await live_bank(env)
    for count in (1, 20, 180):
        env.send(samples, count)
        await env.wait_ticks()
        assert await live_bank(env) == frozen, f"coefficients moved with PROBE = 0 after {env.ticks} ticks"

    # probe on again after silence
    await env.write(regs.CTRL, ENABLED)
    env.set_streams(err_stall=0.0, rcv_stall=0.0)
    delay = regs.SETTINGS[regs.DELAY][1]
    env.send(samples, 0)
    _largest, updates = await probe_start_updates(
        env, delay, regs.SETTINGS[regs.MU_SHIFT][1], regs.SETTINGS[regs.DELTA][1], delay + UPDATES + 2
    )
    assert updates >= UPDATES, f"only {updates} ticks had a non-zero update window"
    await env.check_final()
    env.finish()


@cocotb.test()
async def a2_delta_zero(dut):
    """DELTA = 0, taken as one LSB, at the reset probe floor: steps before and after the probe reaches the window."""
    env = await start(dut, bound_cycles=200_000)
    case = OpenLoop("white_b", 200)
    await env.apply({regs.DELTA: 0, regs.DIV_HOLD: 0xFFFF})
    await env.write(regs.CTRL, ENABLED)
    env.send(open_loop_samples(env, case), 0)
    env.set_streams("back_to_back", err_stall=0.0, rcv_stall=0.0)
    delay = regs.SETTINGS[regs.DELAY][1]
    _largest, updates = await probe_start_updates(env, delay, regs.SETTINGS[regs.MU_SHIFT][1], 0,
                                                  delay + UPDATES + 2)
    assert updates >= UPDATES, f"only {updates} ticks had a non-zero update window"
    await env.check_final()
    env.finish()


# A3: COEFFICIENTS AT THE LIMITS
def filter_coef(f):
    return max(-(1 << 17), min((1 << 17) - 1, (f + (1 << 13)) >> 14))


def estimate(coefficients, u, n, delay):
    total = sum(filter_coef(f) * sample_at(u, n - delay - k) for k, f in enumerate(coefficients) if f)
    return max(-32768, min(32767, (total + (1 << 15)) >> 16))


@cocotb.test()
async def a3_coefficient_limits(dut):
    """Host-written coefficients at both limits and at 0x7FFFE000: e against a filter computed here, then
    updates that saturate."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    delay = regs.SETTINGS[regs.DELAY][1]
    positive = [0] * TAPS
    negative = [0] * TAPS
    positive[0], positive[5], positive[17] = 0x7FFFE000, COEF_MAX, 0x7FFFDFFF
    negative[0], negative[9], negative[40] = COEF_MIN, COEF_MIN + 0x1FFF, -0x7FFFE000
    await env.write_coefficients(0, 0, positive)
    await env.write_coefficients(0, 1, negative)
    await env.check_banks()

    # no updates, microphones silent, so e is minus the estimate
    ticks = 300
    forward = white_forward(rng, ticks + 64, scale=4000)
    await env.write(regs.PREFILL, 1)
    await env.write(regs.CTRL, regs.CTRL_EN)
    env.feed_forward(forward)
    env.send(lambda n: (0, 0), ticks)
    env.set_streams("random", "ahead", 0.2, 0.2)
    await env.wait_ticks()
    u = env.beats["rcv"]
    wrong = []
    for n in range(ticks):
        expected = tuple(max(-32768, min(32767, -estimate(coefs, u, n, delay))) for coefs in (positive, negative))
        if env.beats["err"][n] != expected:
            wrong.append((n, env.beats["err"][n], expected))
    assert not wrong, f"e differs from the filter at the limits: {wrong[:4]}"
    await env.check_banks()

    # updates from the limits, with a loud probe so that they saturate
    mixed = [[rng.choice((COEF_MAX, COEF_MIN, 0x7FFFE000, -0x7FFFE000, 0)) for _ in range(TAPS)] for _ in (0, 1)]
    for channel in (0, 1):
        await env.write_coefficients(0, channel, mixed[channel])
    await env.apply({regs.PROBE_MIN: PROBE_LOUD, regs.DIV_HOLD: 0xFFFF, regs.MU_SHIFT: 2})
    await env.write(regs.CTRL, ENABLED)
    mic = white_samples(rng, 200, scale=8000, extremes=0.1)
    env.feed_forward(white_forward(rng, 260, scale=4000))
    env.send(lambda n: mic[n - ticks], 0)
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    for _ in range(10):
        await one_tick(env)
        await env.check_banks()
    env.send(lambda n: mic[n - ticks], 150)
    await env.check_final()
    saturated = sum(record.sat for record in env.board.records)
    env.log.info("saturated updates in the model: %d", saturated)
    assert saturated > 0, "no update saturated, so the limits were not reached"
    env.finish()


# A4: EN OFF FOR THOUSANDS OF TICKS
@cocotb.test()
async def a4_enable_switch(dut):
    """Cancelling, 3,000 ticks with EN = 0, cancelling again, bit-exact through both switches."""
    adapt, off, again = 500, 3000, 400
    total = adapt + off + again
    env = await start(dut, bound_cycles=1_200_000)
    case = OpenLoop("white_b", total)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), total)
    env.set_streams("back_to_back", "ahead", 0.1, 0.1)
    await env.wait_ticks(adapt)
    off_cycle = await write_cycle(env, regs.CTRL, 0)
    await env.wait_ticks(adapt + off)
    on_cycle = await write_cycle(env, regs.CTRL, ENABLED)
    await env.wait_ticks()
    await env.check_final()

    # with EN = 0 e is y, taken from the write cycles rather than the model
    disabled = [n for n, cycle in enumerate(env.mic_cycles) if off_cycle < cycle <= on_cycle]
    wrong = [n for n in disabled if env.beats["err"][n] != env.board.y_sent[n]]
    assert len(disabled) >= off, f"only {len(disabled)} ticks with EN = 0"
    assert not wrong, f"e differs from y with EN = 0 at ticks {wrong[:8]}"
    first = disabled[-1] + 1
    record = env.board.records[first]
    env.log.info("first enabled tick %d: y %s, e %s", first, record.y, record.e)
    env.finish()


# A5: HOST WINDOW AGAINST BACK-TO-BACK TICKS
@cocotb.test()
async def a5_window_back_to_back(dut):
    """Ticks back to back with host reads and writes of both banks: PREADY waits and readback."""
    ticks = 900
    env = await start(dut, bound_cycles=600_000)
    case = OpenLoop("white_c", ticks)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), ticks)
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    host = HostTraffic(
        env,
        {"setting": 0, "status": 0, "counter": 0, "error": 0, "rewrite": 0,
         "window_read": 4, "window_rewrite": 2, "window_write": 2},
        idle=(0, 3),
        write_reach=(4, 20),
    ).start()
    await env.wait_ticks()
    await host.stop()
    await env.check_final()

    waits = [wait for _cycle, addr, _write, wait in env.apb_waits if addr == regs.COEF_DATA]
    long_waits = [wait for wait in waits if wait > PASS_BOUND]
    gaps = [b - a for a, b in zip(env.mic_cycles, env.mic_cycles[1:])]
    figure(env.log, "window wait under back-to-back ticks: %d cycles longest of %d COEF_DATA accesses (target %d)",
           max(waits), len(waits), PASS_BOUND)
    env.log.info("tick spacing %d to %d cycles, %d ticks", min(gaps), max(gaps), len(env.mic_cycles))
    assert not long_waits, f"{len(long_waits)} COEF_DATA accesses waited more than {PASS_BOUND} cycles"
    assert host.counts["window_read"] + host.counts["window_write"] > ticks // 4, "too few window accesses"
    env.finish()
