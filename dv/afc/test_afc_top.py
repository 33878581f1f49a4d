import afc_regs as regs
import cocotb
from afc_cases import OpenLoop
from cocotb.triggers import RisingEdge

from afc_env import ENABLED, LATENCY_BOUND, PASS_BOUND, PROBE_HOLD, AfcEnv, figure
from afc_stimulus import UNMAPPED, HostTraffic, open_loop_samples, white_forward, white_samples

MAIN_TICKS = 2000
# (microphone, forward, e stall, u stall, longest stall run)
MAIN_PHASES = (
    ("back_to_back", "steady", 0.0, 0.0, 8),
    ("random", "ahead", 0.3, 0.3, 8),
    ("bursts", "steady", 0.5, 0.2, 20),
    ("back_to_back", "starved", 0.2, 0.4, 6),
    ("sparse", "steady", 0.6, 0.6, 40),
    ("back_to_back", "ahead", 0.1, 0.0, 4),
)
SPARSE_SHARE = 0.06  # of the main run's ticks, because sparse ticks take about 500 cycles each


async def start(dut, bound_cycles):
    env = AfcEnv(dut)
    env.start(bound_cycles)
    await env.reset()
    return env


async def run_phases(env, phases, counts):
    target = env.ticks
    for (mic, fwd, err_stall, rcv_stall, max_run), count in zip(phases, counts):
        env.set_streams(mic, fwd, err_stall, rcv_stall, max_run)
        env.log.info("phase: microphone %s, forward %s, stalls %.1f and %.1f, %d ticks", mic, fwd, err_stall,
                     rcv_stall, count)
        target = min(target + count, env.mic.limit)
        await env.wait_ticks(target)


def phase_counts(total, phases):
    sparse = int(total * SPARSE_SHARE)
    rest = (total - sparse) // (len(phases) - 1)
    counts = [sparse if phase[0] == "sparse" else rest for phase in phases]
    counts[-1] += total - sum(counts)
    return counts


def log_figures(env, name):
    worst = env.check_latency()
    shortest, longest, clean = env.check_pass()
    figure(env.log, "latency (%s): e %s cycles, u %s cycles after the microphone transfer (target %d)", name,
           worst["err"], worst["rcv"], LATENCY_BOUND)
    figure(env.log, "pass (%s): %s cycles from a transfer to TREADY with the outputs free, %s longest of %d gaps "
           "(target %d)", name, shortest, longest, clean, PASS_BOUND)


# MAIN
@cocotb.test()
@cocotb.parametrize(name=("white_a", "tone_a"))
async def main(dut, name):
    """An open-loop set with EN, PROBE and ADAPT, stalls and bursts on every stream, host traffic."""
    env = await start(dut, bound_cycles=1_200_000)
    case = OpenLoop(name, MAIN_TICKS)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.write(regs.IRQ_ENABLE, regs.IRQ_UNDERRUN | regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1)
    await env.write(regs.CTRL, case.settings[regs.CTRL] | ENABLED)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), MAIN_TICKS)
    host = HostTraffic(env).start()
    await run_phases(env, MAIN_PHASES, phase_counts(MAIN_TICKS, MAIN_PHASES))
    await host.stop()
    env.log.info("host transfers: %s", host.counts)
    await env.check_final()
    status = await env.read(regs.IRQ_STATUS)
    await env.write(regs.IRQ_STATUS, status)
    await env.clock_reset.cycles(2)
    assert await env.read(regs.IRQ_STATUS) == 0 and not int(dut.irq_o.value), "IRQ_STATUS or irq_o still set"
    log_figures(env, name)
    records = env.board.records
    env.log.info(
        "%d ticks, %d underruns, %d clipped, %d saturated updates, snapshots at ticks %s",
        len(records),
        sum(record.underrun for record in records),
        sum(record.clip for record in records),
        sum(record.sat for record in records),
        [record.n for record in records if any(record.snapshot)],
    )
    env.finish()


# LATENCY AND PASS LENGTH
@cocotb.test()
async def latency(dut):
    """Back-to-back ticks with free outputs, then random ticks with stalls and host accesses, then outputs
    blocked for several passes so that their FIFOs fill and hold the microphone stream."""
    ticks = 1200
    env = await start(dut, bound_cycles=800_000)
    case = OpenLoop("white_b", ticks)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), ticks)
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    await env.wait_ticks(400)
    clean_phase = env.check_pass()
    env.set_streams("random", "steady", 0.4, 0.4, 6)
    host = HostTraffic(env, {"window_read": 8}).start()
    await env.wait_ticks(700)
    env.set_streams("back_to_back", "ahead", 0.7, 0.1, 3)
    await env.wait_ticks(900)
    await host.stop()
    blocked = (("back_to_back", "ahead", 0.6, 0.0, 1200), ("back_to_back", "ahead", 0.0, 0.6, 1200),
               ("back_to_back", "ahead", 0.6, 0.6, 1200))
    await run_phases(env, blocked, (100, 100, 100))
    env.set_streams(err_stall=0.0, rcv_stall=0.0)
    await env.check_final()
    env.log.info("beats waiting at most: %d e, %d u", env.most_waiting["err"], env.most_waiting["rcv"])
    assert min(env.most_waiting.values()) == 4, "an output FIFO never filled"
    counts = {name: len(env.latencies(name)) for name in ("err", "rcv")}
    env.log.info("latency measured on %d e and %d u beats with no older beat waiting", counts["err"], counts["rcv"])
    figure(env.log, "pass, back to back with free outputs: %s cycles shortest, %s longest of %d gaps (target %d)",
           *clean_phase, PASS_BOUND)
    log_figures(env, "latency")
    env.finish()


# SETTINGS WRITTEN AROUND A TICK
async def write_near_tick(env, addr, data, offset):
    """A write aimed to complete `offset` cycles after the next tick of back-to-back ticks; returns the
    completion cycle minus the tick's cycle."""
    count = env.ticks
    while env.ticks == count:
        await RisingEdge(env.dut.clk_i)
    spacing = env.mic_cycles[-1] - env.mic_cycles[-2]
    target = env.mic_cycles[-1] + spacing + offset
    while env.clock_reset.cycle() < target - 2:
        await RisingEdge(env.dut.clk_i)
    await env.apb.transfer(addr, True, data, aligned=True)
    done = env.clock_reset.cycle()
    await env.clock_reset.cycles(12)
    tick = min(env.mic_cycles[count:], key=lambda cycle: abs(cycle - done))
    return done - tick


@cocotb.test()
async def settings_near_tick(dut):
    """Setting, CTRL and restore writes completing one cycle before, in and one cycle after a tick."""
    env = await start(dut, bound_cycles=400_000)
    rng = env.rng
    ticks = 1200
    case = OpenLoop("white_b", ticks)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.apply({regs.SNAP_INTERVAL: 40, regs.DIV_HOLD: 8})
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), ticks)
    env.set_streams("back_to_back", "ahead", 0.0, 0.0)
    await env.wait_ticks(100)
    choices = (
        (regs.MU_SHIFT, lambda: rng.randint(8, 12)),
        (regs.DELAY, lambda: rng.randint(6, 10)),
        (regs.DELTA, lambda: rng.choice((0, 1, 0x5555, 0x40000))),
        (regs.CTRL, lambda: rng.choice((ENABLED, ENABLED, regs.CTRL_EN, regs.CTRL_EN | regs.CTRL_PROBE, 0))),
        (regs.CTRL, lambda: ENABLED | rng.choice((regs.CTRL_RESTORE0, regs.CTRL_RESTORE1))),
        (regs.PROBE_SEED, lambda: rng.getrandbits(32)),
        (regs.PROBE_RATIO, lambda: rng.randint(0x1000, 0x3000)),
        (regs.PROBE_MIN, lambda: rng.randint(16, 200)),
        (regs.PROBE_MAX, lambda: rng.randint(0x800, 0x2000)),
        (regs.ENV_SHIFT, lambda: rng.randint(2, 6) | (rng.randint(8, 12) << regs.ENV_RELEASE_SHIFT)),
        (regs.POW_SHIFT, lambda: rng.randint(5, 8)),
        (regs.DIV_SHIFT, lambda: rng.randint(0, 3)),
        (regs.SNAP_INTERVAL, lambda: rng.randint(8, 60)),
        (regs.PREFILL, lambda: rng.randint(0, 4)),
    )
    offsets = {}
    while env.ticks < ticks - 10:
        addr, value = rng.choice(choices)
        offset = rng.choice((-1, 0, 1))
        seen = await write_near_tick(env, addr, value(), offset)
        offsets[seen] = offsets.get(seen, 0) + 1
    await env.write(regs.CTRL, ENABLED)
    await env.check_final()
    env.log.info("writes by completion cycle against the nearest tick: %s", dict(sorted(offsets.items())))
    assert env.board.meets["write with a tick"] >= 50, "too few writes met a tick in its cycle"
    assert min(offsets) >= -(PROBE_HOLD + 1), "a tick was held longer than the probe sample takes to form"
    env.finish()


# PASSTHROUGH
@cocotb.test()
async def passthrough(dut):
    """EN = 0 after reset: e = y and u = g, with prefill and underruns. The first transfers are offered
    during the walk."""
    env = AfcEnv(dut)
    env.start(bound_cycles=400_000)
    ticks = 700
    mic = white_samples(env.rng, ticks, scale=6000, extremes=0.05)
    forward = white_forward(env.rng, ticks + 64, scale=8000, zero=False)
    await env.reset(early=(lambda n: mic[n], ticks, forward))
    assert env.mic_cycles[:1] == [env.walk_end], "microphone transfer offered over the walk not taken at its end"
    assert env.fwd_cycles[:1] == [env.walk_end], "forward sample offered over the walk not taken at its end"
    host = HostTraffic(env, {"window_read": 1, "window_rewrite": 0}).start()
    await run_phases(
        env,
        (("back_to_back", "steady", 0.2, 0.2, 8), ("random", "starved", 0.3, 0.3, 8), ("bursts", "ahead", 0.0, 0.5, 8)),
        (250, 250, 200),
    )
    await host.stop()
    await env.check_final()

    # independent of the model: e is y, and u is the forward stream in order with zeros for prefill
    errors = [n for n in range(ticks) if env.beats["err"][n] != mic[n]]
    assert not errors, f"e differs from y at ticks {errors[:8]}"
    taken = [u for u in env.beats["rcv"] if u != 0]
    assert taken == forward[: len(taken)], "u is not the forward stream in order"
    zeros = ticks - len(taken)
    env.log.info("passthrough: %d of %d ticks took a forward sample, %d ticks had g = 0", len(taken), ticks, zeros)
    assert zeros >= 1, "no prefill tick seen"
    env.finish()


# REGISTERS
@cocotb.test()
async def registers(dut):
    """Reset values, an access during the clear walk, unlisted bits, PSTRB and PSLVERR cases."""
    env = AfcEnv(dut)
    env.start(bound_cycles=100_000)
    early = cocotb.start_soon(env.apb.transfer(regs.ID, False))
    await env.reset()
    data, err = await early
    assert (data, err) == (regs.ID_VALUE, 0), f"ID read over the walk returned {data:#x}, PSLVERR {err}"

    # reset values, against the register map rather than the model
    expected = {regs.ID: regs.ID_VALUE, regs.CTRL: 0, regs.STATUS: regs.STATUS_PREFILL, regs.IRQ_STATUS: 0}
    expected.update({addr: reset for addr, (_mask, reset) in regs.SETTINGS.items()})
    expected.update({addr: 0 for addr in regs.COUNTERS + regs.AVERAGES})
    for addr, value in expected.items():
        seen = await env.read(addr)
        assert seen == value, f"register {addr:#05x} reads {seen:#x} after reset, expected {value:#x}"
    await env.check_banks()

    # unlisted bits read as zero, ranges refused
    for addr, (mask, _reset) in regs.SETTINGS.items():
        if addr in regs.RANGES:
            continue
        assert not await env.write(addr, 0xFFFFFFFF), f"PSLVERR on write of {addr:#05x}"
        seen = await env.read(addr)
        assert seen == mask, f"register {addr:#05x} reads {seen:#x} after all ones, mask {mask:#x}"
    for addr, (low, high) in regs.RANGES.items():
        mask = regs.SETTINGS[addr][0]
        before = await env.read(addr)
        for value in (low - 1, high + 1, mask, 0xFFFFFFFF):
            if low <= (value & mask) <= high:
                continue
            assert await env.write(addr, value), f"no PSLVERR on {addr:#05x} = {value:#x}"
            assert await env.read(addr) == before, f"refused write changed {addr:#05x}"
        for value in (low, high, ~mask & 0xFFFFFFFF | high):
            assert not await env.write(addr, value), f"PSLVERR on {addr:#05x} = {value:#x}"
            assert await env.read(addr) == value & mask
    for addr in (regs.CTRL, regs.IRQ_STATUS):
        await env.write(addr, 0xFFFFFFFF)
        await env.read(addr)
    await env.write(regs.CTRL, 0)

    # PSTRB is ignored
    await env.write(regs.DELTA, 0x12345678, strb=0)
    assert await env.read(regs.DELTA) == 0x12345678, "PSTRB = 0 kept part of the write"
    await env.write(regs.DELTA, 0xCAFEF00D, strb=0x1)
    assert await env.read(regs.DELTA) == 0xCAFEF00D

    # PADDR bits 1:0 are ignored
    for offset in (1, 2, 3):
        assert await env.read(regs.ID + offset) == regs.ID_VALUE, f"ID at offset {offset} differs"
    assert not await env.write(regs.DELTA + 3, 0x00ABCDEF)
    assert await env.read(regs.DELTA) == 0x00ABCDEF, "write with PADDR bits 1:0 set missed DELTA"

    # PSLVERR: unmapped and read-only
    for addr in UNMAPPED:
        _data, err = await env.apb.transfer(addr, False)
        assert err, f"no PSLVERR on read of {addr:#05x}"
        assert await env.write(addr, 0xFFFFFFFF), f"no PSLVERR on write of {addr:#05x}"
    for addr in regs.READ_ONLY:
        before = await env.read(addr)
        assert await env.write(addr, ~before & 0xFFFFFFFF), f"no PSLVERR on write of read-only {addr:#05x}"
        assert await env.read(addr) == before, f"read-only {addr:#05x} changed"
    await env.check_final()
    env.finish()


# COEFFICIENT WINDOW
@cocotb.test()
async def window(dut):
    """Both banks written and read through the window with its wrap, then used by ticks, restored and snapshot."""
    env = await start(dut, bound_cycles=400_000)
    rng = env.rng
    specials = (0x7FFFFFFF, 0x80000000, 0x7FFFE000, 0x7FFFDFFF, 0, 0xFFFFFFFF, 0x00002000, 0xFFFFE000)
    values = []
    for _ in range(256):
        if rng.random() < 0.1:
            values.append(rng.choice(specials))
        else:
            reach = 1 << rng.randint(4, 31)
            values.append(rng.randrange(-reach, reach) & 0xFFFFFFFF)

    # one run over all 256 words, wrapping to 0
    start_addr = rng.randrange(256)
    await env.write(regs.COEF_ADDR, start_addr)
    for index in range(256):
        await env.write(regs.COEF_DATA, values[(start_addr + index) % 256])
    assert await env.read(regs.COEF_ADDR) == start_addr, "COEF_ADDR did not wrap back to its start"
    await env.write(regs.COEF_ADDR, 250)
    seen = [await env.read(regs.COEF_DATA) for _ in range(256)]
    assert seen == [values[(250 + index) % 256] for index in range(256)], "window readback differs from the writes"
    await env.check_banks()

    # ticks on the written live bank without updates, then restores of the snapshots
    ticks = 700
    case = OpenLoop("white_c", ticks)
    await env.apply({addr: value for addr, value in case.settings.items() if addr != regs.CTRL})
    await env.write(regs.DELAY, rng.randint(1, 64))
    await env.write(regs.CTRL, regs.CTRL_EN)
    env.feed_forward(case.g)
    env.send(open_loop_samples(env, case), ticks)
    env.set_streams("random", "ahead", 0.2, 0.2)
    host = HostTraffic(env, {"window_read": 6}).start()
    await env.wait_ticks(150)
    await host.stop()
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_RESTORE0)
    await env.wait_ticks(env.ticks + 5)
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_RESTORE1 | regs.CTRL_RESTORE0)
    await env.wait_ticks(env.ticks + 5)
    await env.clock_reset.wait(PASS_BOUND + 8)
    await env.check_banks()
    live = [int(value) for value in env.model.live.flatten()]
    snap = [int(value) for value in env.model.snap.flatten()]
    assert live == snap, "model: live bank differs from the snapshot after both restores"

    # adaptation from clear banks with short snapshot intervals, small host writes to both banks, then large ones
    for bank in (0, 1):
        for channel in (0, 1):
            await env.write_coefficients(bank, channel, [0] * 64)
    await env.apply({regs.DELAY: case.settings[regs.DELAY], regs.SNAP_INTERVAL: 16, regs.DIV_HOLD: 4})
    await env.write(regs.CTRL, ENABLED)
    host = HostTraffic(env, {"window_read": 6, "window_write": 1}, write_reach=(4, 16)).start()
    env.set_streams("back_to_back", "steady", 0.1, 0.1)
    await env.wait_ticks(env.ticks + 400)
    await host.stop()
    host = HostTraffic(env, {"window_read": 2, "window_write": 4}, write_reach=(28, 31)).start()
    await env.wait_ticks()
    await host.stop()
    await env.check_final()
    records = env.board.records
    env.log.info(
        "window: %d ticks, %d with a snapshot, %d with a restore, COEF_DATA waits up to %d cycles",
        len(records),
        sum(any(record.snapshot) for record in records),
        sum(any(record.restore) for record in records),
        max(wait for _cycle, addr, _write, wait in env.apb_waits if addr == regs.COEF_DATA),
    )

    # reset with ticks and output beats in flight: the walk clears both banks and the histories again
    mic = white_samples(rng, 200, scale=3000)
    env.send(lambda n: mic[n % len(mic)], 100)
    env.feed_forward(white_forward(rng, 100))
    env.set_streams("back_to_back", "steady", 0.8, 0.8, 40)
    target = env.ticks + 30
    while env.ticks < target:
        await env.clock_reset.cycles(8)
    env.log.info("reset with %d e and %d u beats waiting", env.ticks - len(env.beats["err"]),
                 env.ticks - len(env.beats["rcv"]))
    await env.reset()
    await env.check_banks()
    for addr in regs.COUNTERS + regs.AVERAGES + (regs.STATUS, regs.CTRL, regs.COEF_ADDR, regs.DELAY):
        await env.read(addr)
    await env.write(regs.CTRL, ENABLED)
    env.feed_forward(white_forward(rng, 260))
    env.send(lambda n: mic[n], 200)
    env.set_streams("random", "steady", 0.3, 0.3, 8)
    await env.check_final()
    env.finish()

