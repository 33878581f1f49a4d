import statistics
import time

import bf_regs as regs
import cocotb

from bf_env import (
    PASS_BOUND,
    alignment_errors,
    figure,
    interpolated_index,
    link_settings,
    load_beam,
    pair_start,
    pair_up,
    quiet_read_state,
    seeded_pairs,
)
from bf_peer import FRAME_TICKS

PERIOD = 260
LATENCY_TICKS = 12
LOCK_FRAMES = 256
ALIGN_RMS = 0.1
ALIGN_PEAK = 0.5
TICKS_PER_MS = 16
SPAN_FRAMES = 100  # frames after LOCKED that the alignment target is held over
WINDOW_FRAMES = 20
READBACK_FRAMES = 10
FIRST_PACKET_TICKS = 128  # a frame, 4 ms and the jitter, rounded up
READ_ROOM_CYCLES = 48  # four reads with their random idle cycles
POLL_CYCLES = 1024  # the lock and the readbacks need no finer step, and each wake costs CPU time
# rate offset of the right ear (ppm) and one-way latency (ms), both signs near the limits, one in the middle and
# one with the left ear's packets reaching the right ear at its frame-end pass
SYNC_DRAWS = [(-116, 2.36), (245, 3.9), (-245, 0.6), (30, 2.64)]
# The right ear starts this many cycles after the left where a draw sets it. At 2.64 ms the left ear's packets then
# reach the right ear within the jitter of its frame-end pass, where an echo of the newest accepted packet would
# bias the left ear's theta.
SYNC_RIGHT_DELAYS = {(30, 2.64): 2770}
BINAURAL_ADAPT = regs.MODE_BINAURAL | regs.SET_ADAPT | 4 << regs.SET_MU_SHIFT_SHIFT


def both_locked(env):
    return all(side.board.model.link_state == 2 for side in env.sides)


async def wait_both_locked(env, limit_ticks):
    await env.wait_until(lambda: both_locked(env) or env.side.ticks >= limit_ticks)
    assert both_locked(env), f"not both LOCKED after {env.side.ticks} ticks"


def apply_ticks(side, epoch):
    """The first tick whose pass left `epoch` active, with its record."""
    for index, (n, active_epoch, _settings) in enumerate(side.board.actives):
        if active_epoch == epoch:
            return n, side.board.records[index]
    return None, None


def alignment(env, side, other, after_tick=0):
    records = [record for record in side.board.records if record.n >= after_tick]
    cycles = side.mic_cycles[len(side.mic_cycles) - len(side.board.records):]
    cycles = cycles[len(cycles) - len(records):]
    errors = alignment_errors(records, cycles, interpolated_index(other.mic_cycles))
    if not errors:
        return None, None, 0, None
    rms = statistics.fmean(error * error for error in errors) ** 0.5
    return rms, max(abs(error) for error in errors), len(errors), statistics.fmean(errors)


async def finish(env, checks=()):
    await env.settle()
    for side in env.sides:
        await quiet_read_state(env, side)
        side.check_order()
        worst = side.check_pass()
        side.board.check_sent(side.tx_packets)
        figure(env.log, "%s pass: worst %s cycles (target %d)", side.name, worst, PASS_BOUND)
        env.log.info("%s: %d ticks, %d TX packets compared, %d RX packets, model counters %s", side.name,
                     side.ticks, side.board.tx_checked, len(side.rx_packets),
                     {k: v for k, v in side.board.model.counters.items() if v})
    for check in checks:
        check()
    env.finish()


# LOCK AT THE RATE OFFSET LIMITS
@cocotb.test()
@cocotb.parametrize(ppm=(250.0, -250.0))
async def lock_rate_offset(dut, ppm):
    """Both ears with a rate offset of +-250 ppm and jitter of +-1 tick: LOCKED, and theta and epsilon read back
    bit-exact on both ears. At +250 ppm ACQ_COUNT is 96 and LOCKED must come within 256 frames of the first
    packet. At -250 ppm ACQ_COUNT is 4 to keep the run short.

    The alignment error is logged over the frames after the lock but not held to its target here, because
    those first frames are the loop's worst and the target is measured over 800 frames by the model-level
    accuracy run."""
    acq_count = 96 if ppm > 0 else 4
    ticks = 3400 if ppm > 0 else 800
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    await pair_up(env, 0x100 + int(ppm), ticks, PERIOD, LATENCY_TICKS, ppm=ppm, acq_count=acq_count)
    await wait_both_locked(env, LOCK_FRAMES * FRAME_TICKS)
    first_packet = min(cycle for side in env.sides for _tag, _words, cycle, _last in side.rx.delivered)
    lock_frames = (env.cycle_now() - first_packet) / (PERIOD * FRAME_TICKS)
    figure(env.log, "LOCKED %.1f frames after the first packet at %+g ppm (target %d)", lock_frames, ppm,
           LOCK_FRAMES)
    await finish(env)
    for side, other in ((left, right), (right, left)):
        rms, peak, count, mean = alignment(env, side, other)
        figure(env.log, "%s alignment error over the %d ticks after the lock: %.3f tick RMS, %.3f tick peak, "
               "%.3f tick mean (not held to the target here)", side.name, count, rms, peak, mean)
    assert lock_frames <= LOCK_FRAMES, f"LOCKED after {lock_frames:.1f} frames"


# ALIGNMENT FROM LOCKED ON
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_room(env, side):
    """True between passes with room for the loop's reads before the next transfer, so they compare exactly."""
    now = env.cycle_now()
    due = side.mic.next_due()
    return (not side.board.pass_may_run(now) and side.mic.current is None
            and (due is None or due - now > READ_ROOM_CYCLES))


async def read_loop(env, side):
    """STATUS, theta and epsilon read between passes, each compared with the model by the scoreboard."""
    await env.wait_until(lambda: read_room(env, side), step=8)
    status = await side.read(regs.STATUS)
    theta = (await side.read(regs.THETA_INT)) << 24 | await side.read(regs.THETA_FRAC)
    epsilon = signed(await side.read(regs.EPSILON), 24)
    return side.ticks, status & 3, theta, epsilon


async def readbacks(env, side, last_tick, every):
    values = []
    while side.ticks + every < last_tick:
        values.append(await read_loop(env, side))
        target = side.ticks + every
        await env.wait_until(lambda: side.ticks >= target, step=POLL_CYCLES)
    return values


def span_figures(side, other, period):
    """Lock time and the alignment error over the span after LOCKED, from the transfer cycles of both ears."""
    records = side.board.records
    cycles = side.mic_cycles[len(side.mic_cycles) - len(records):]
    locked = next((index for index, record in enumerate(records) if record.link_state == 2), None)
    if locked is None or not side.rx.delivered:
        return None
    span = SPAN_FRAMES * FRAME_TICKS
    first_packet = side.rx.delivered[0][2]
    figures = {
        "lock_frames": (cycles[locked] - first_packet) / (period * FRAME_TICKS),
        "lock_tick": records[locked].n,
        "epsilon_lock": signed(records[locked].epsilon, 24),
        "epsilon_end": signed(records[min(locked + span, len(records)) - 1].epsilon, 24),
        "unlocked": sum(record.link_state != 2 for record in records[locked:locked + span]),
    }
    errors = alignment_errors(records[locked:locked + span], cycles[locked:locked + span],
                              interpolated_index(other.mic_cycles))
    figures["ticks"] = len(errors)
    if errors:
        figures["rms"] = statistics.fmean(error * error for error in errors) ** 0.5
        figures["peak"] = max(abs(error) for error in errors)
        figures["mean"] = statistics.fmean(errors)
        width = WINDOW_FRAMES * FRAME_TICKS
        figures["windows"] = [statistics.fmean(errors[start:start + width]) for start in range(0, len(errors), width)]

    # from LOCKED to the end of the run
    errors = alignment_errors(records[locked:], cycles[locked:], interpolated_index(other.mic_cycles))
    figures["run_ticks"] = len(errors)
    figures["run_rms"] = statistics.fmean(error * error for error in errors) ** 0.5 if errors else None
    figures["run_peak"] = max((abs(error) for error in errors), default=None)
    return figures


@cocotb.test()
@cocotb.parametrize((("ppm", "latency_ms"), SYNC_DRAWS))
async def sync_after_lock(dut, ppm, latency_ms):
    """Both ears with the loop gains, ACQ_COUNT, TOLERANCE, LINK_TIMEOUT and LEAD at their reset values and jitter
    of +-1 tick each way: LOCKED within 256 frames of each ear's first packet, then at most 0.1 tick RMS and 0.5 tick
    peak of alignment error over the frames right after LOCKED, with theta and epsilon read back every few frames."""
    started = time.process_time()
    span = SPAN_FRAMES * FRAME_TICKS
    tail = 2 * FRAME_TICKS
    lock_limit = FIRST_PACKET_TICKS + LOCK_FRAMES * FRAME_TICKS
    ticks = lock_limit + span + tail
    env = await pair_start(dut, bound_cycles=int(ticks * PERIOD * 1.001) + 400_000)
    left, right = env.sides
    seed = 0x900 + SYNC_DRAWS.index((ppm, latency_ms))
    latency_ticks = latency_ms * TICKS_PER_MS
    await pair_up(env, seed, ticks, PERIOD, latency_ticks, ppm=ppm, acq_count=None, lead=None,
                  right_delay=SYNC_RIGHT_DELAYS.get((ppm, latency_ms)))
    figure(env.log, "%+d ppm, %.2f ms: right ear started %d cycles after the left", ppm, latency_ms,
           right.mic.start - left.mic.start)
    await env.wait_until(lambda: both_locked(env) or left.ticks >= lock_limit, step=POLL_CYCLES)

    # Each ear runs on for the span from here, which covers the span after its own lock.
    if both_locked(env):
        for side in env.sides:
            side.send(side.mic.samples, span + tail)
        tasks = [cocotb.start_soon(readbacks(env, side, side.ticks + span, READBACK_FRAMES * FRAME_TICKS))
                 for side in env.sides]
        reads = {side.name: await task for side, task in zip(env.sides, tasks)}
    else:
        for side in env.sides:
            side.send(side.mic.samples, tail)
        reads = {side.name: [] for side in env.sides}
    await env.settle()

    results = {}
    periods = {"left": PERIOD, "right": PERIOD * (1 + ppm * 1e-6)}
    for side, other in ((left, right), (right, left)):
        figures = results[side.name] = span_figures(side, other, periods[side.name])
        if figures is None:
            figure(env.log, "%s: %+d ppm, %.2f ms: not LOCKED by tick %d", side.name, ppm, latency_ms, side.ticks)
            continue
        figure(env.log, "%s: %+d ppm, %.2f ms: LOCKED at tick %d, %.1f frames after the first packet (target %d), "
               "epsilon %d at LOCKED and %d at the span's end", side.name, ppm, latency_ms, figures["lock_tick"],
               figures["lock_frames"], LOCK_FRAMES, figures["epsilon_lock"], figures["epsilon_end"])
        if figures["ticks"]:
            figure(env.log, "%s: alignment error over %d ticks after LOCKED: %.3f tick RMS, %.3f tick peak "
                   "(targets %.1f, %.1f), %.3f tick mean, %d ticks out of LOCKED, %d-frame means %s", side.name,
                   figures["ticks"], figures["rms"], figures["peak"], ALIGN_RMS, ALIGN_PEAK, figures["mean"],
                   figures["unlocked"], WINDOW_FRAMES, " ".join(f"{mean:+.3f}" for mean in figures["windows"]))
            figure(env.log, "%s: alignment error over the %d LOCKED ticks to the end of the run: %.3f tick RMS, "
                   "%.3f tick peak", side.name, figures["run_ticks"], figures["run_rms"], figures["run_peak"])
        for tick, state, theta, epsilon in reads[side.name]:
            env.log.info("%s readback at tick %d: state %d, theta %#014x, epsilon %d", side.name, tick, state, theta,
                         epsilon)
    await finish(env)
    for side in env.sides:
        figure(env.log, "%s: %d exact register reads, %d during a pass", side.name, side.board.exact_reads,
               side.board.loose_reads)
    figure(env.log, "%+d ppm, %.2f ms: %.1f CPU seconds", ppm, latency_ms, time.process_time() - started)

    misses = []
    for name, figures in results.items():
        if figures is None:
            misses.append(f"{name} not LOCKED")
            continue
        if figures["lock_frames"] > LOCK_FRAMES:
            misses.append(f"{name} LOCKED after {figures['lock_frames']:.1f} frames")
        if figures["unlocked"] or figures["ticks"] < span:
            misses.append(f"{name} out of LOCKED in {figures['unlocked']} ticks of {figures['ticks']} measured")
        if figures["ticks"] and (figures["rms"] > ALIGN_RMS or figures["peak"] > ALIGN_PEAK):
            misses.append(f"{name} alignment error {figures['rms']:.3f} tick RMS, {figures['peak']:.3f} tick peak")
        if figures["run_ticks"] and (figures["run_rms"] > ALIGN_RMS or figures["run_peak"] > ALIGN_PEAK):
            misses.append(f"{name} alignment error to the end of the run {figures['run_rms']:.3f} tick RMS, "
                          f"{figures['run_peak']:.3f} tick peak")
    assert not misses, "; ".join(misses)


# AGREEMENT
@cocotb.test()
async def agreement_no_loss(dut):
    """The left host proposes binaural with adaptation: both ears apply it on the same audio frame."""
    ticks = 1000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    await pair_up(env, 0x200, ticks, PERIOD, LATENCY_TICKS)
    await wait_both_locked(env, 800)
    await left.write(regs.SETTINGS, BINAURAL_ADAPT)
    assert not await left.write(regs.PROPOSE, 1)
    model = left.board.model
    epoch, frame = model.pending.epoch, model.pending.frame
    await finish(env)
    n_left, _ = apply_ticks(left, epoch)
    n_right, record = apply_ticks(right, epoch)
    assert n_left is not None and n_right is not None, "the proposal was not applied on both ears"
    delay = model.delay
    left_frame = ((n_left - delay) >> 5) & 0xFFFF
    right_frame = (record.read_int >> 5) & 0xFFFF if record.read_int is not None else None
    figure(env.log, "apply: left at tick %d (delayed frame %d), right at tick %d (read frame %s), T %d", n_left,
           left_frame, n_right, right_frame, frame)
    assert left_frame == frame and right_frame == frame, "the ears applied on different frames"


@cocotb.test()
async def agreement_after_loss(dut):
    """A proposal whose packets are lost both ways for several frames: once one packet has passed each way, both
    ears hold the same active settings within 2 frames."""
    ticks = 1250
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    l2r, r2l = await pair_up(env, 0x300, ticks, PERIOD, LATENCY_TICKS, timeout=64)
    await wait_both_locked(env, 800)
    frame = left.ticks // FRAME_TICKS
    l2r.fade(frame, 12)
    r2l.fade(frame + 2, 6)
    await left.write(regs.SETTINGS, BINAURAL_ADAPT)
    assert not await left.write(regs.PROPOSE, 1)
    epoch = left.board.model.pending.epoch
    await finish(env)
    n_left, _ = apply_ticks(left, epoch)
    n_right, _ = apply_ticks(right, epoch)
    assert n_left is not None and n_right is not None, "the proposal was not applied on both ears"
    through = [first for tag, _words, first, _last in right.rx.delivered if tag is not None and tag >= frame + 12]
    limit = through[0] + 2 * FRAME_TICKS * PERIOD if through else None
    apply_cycle = right.mic_cycles[n_right - right.board.records[0].n]
    figure(env.log, "after loss: right applied at cycle %d, first packet through at %s", apply_cycle,
           through[:1])
    assert limit is None or apply_cycle <= limit, "right ear disagreed for more than 2 frames after a packet"
    assert left.board.model.active == right.board.model.active, "ears end on different active settings"


# LINK SILENCE AND REACQUISITION
@cocotb.test()
async def silence_reacquire(dut):
    """Both directions silent for longer than LINK_TIMEOUT: both ears go LOST and lock again."""
    ticks = 1700
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    l2r, r2l = await pair_up(env, 0x400, ticks, PERIOD, LATENCY_TICKS, timeout=6)
    await wait_both_locked(env, 800)
    frame = left.ticks // FRAME_TICKS + 1
    l2r.fade(frame, 10)
    r2l.fade(frame, 10)
    await env.wait_until(lambda: all(side.board.model.counters["LINK_LOSSES"] for side in env.sides) or
                         left.ticks > ticks - 600)
    await env.wait_until(lambda: both_locked(env) or left.ticks >= ticks - 20)
    assert both_locked(env), "not LOCKED again after the silence"
    await finish(env)
    for side in env.sides:
        assert side.board.model.counters["LINK_LOSSES"] == 1


# PEER RESET IN MID-STREAM
@cocotb.test()
async def peer_reset(dut):
    """The right ear is reset while locked and comes back: the left ear confirms the restart, both lock again,
    and every output sample of the left ear stays in order."""
    ticks = 1700
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 500_000)
    left, right = env.sides
    await pair_up(env, 0x500, ticks, PERIOD, LATENCY_TICKS)
    await wait_both_locked(env, 800)
    await env.wait(env.rng.randint(0, FRAME_TICKS * PERIOD))
    await right.reset()
    await load_beam(right)
    await link_settings(right, PERIOD, acq_count=4)
    right.send(seeded_pairs(0x501), ticks - left.ticks)
    right.pace(PERIOD * (1 + 250e-6))
    await env.wait_until(lambda: both_locked(env) or right.ticks >= ticks - left.ticks - 20)
    await finish(env)
    assert left.board.model.counters["RESTARTS"] == 1, "the left ear did not confirm one restart"


# DUPLICATES AND REORDERING
@cocotb.test()
async def duplicate_reorder_burst(dut):
    """A burst of duplicated and reordered packets both ways while locked."""
    ticks = 1050
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    l2r, r2l = await pair_up(env, 0x600, ticks, PERIOD, LATENCY_TICKS)
    await wait_both_locked(env, 800)
    frame = left.ticks // FRAME_TICKS + 2
    for offset in range(10):
        for link in (l2r, r2l):
            if offset % 3 == 0:
                link.reorder(frame + offset)
            link.duplicate(frame + offset, after=env.rng.randint(0, 3 * FRAME_TICKS * PERIOD))
    await env.wait_until(lambda: left.ticks >= ticks - 40)
    l2r.flush()
    r2l.flush()
    await finish(env)
    for side in env.sides:
        counters = side.board.model.counters
        assert counters["RX_DUPLICATE"] + counters["RX_REORDERED"] + counters["RX_LATE"] > 0


# BOTH STAGING BUFFERS FULL
@cocotb.test()
async def rx_back_to_back(dut):
    """Deliveries held and then released together, so that packets arrive back to back and fill both staging
    buffers: TREADY falls and nothing is lost."""
    ticks = 450
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    l2r, r2l = await pair_up(env, 0x700, ticks, PERIOD, LATENCY_TICKS)
    await env.wait_until(lambda: right.board.model.counters["RX_PACKETS"] >= 3)
    now = env.cycle_now()
    l2r.stall(now, now + 3 * FRAME_TICKS * PERIOD + PERIOD // 2)
    await env.wait_until(lambda: right.ticks >= ticks - 40)
    await finish(env)
    held = right.board.model.counters["RX_PACKETS"]
    assert held > 0
    full = [cycle for cycle in right.rx_blocked]
    figure(env.log, "right RX TREADY low with a word offered in %d cycles", len(full))
    assert full, "both staging buffers never filled"


# TX STALLED ACROSS A FRAME BOUNDARY
@cocotb.test()
async def tx_stall_frame_boundary(dut):
    """The left TX port held for about two frames across frame boundaries, in the middle of a packet: the packet
    in progress finishes, a waiting one is replaced, and the right ear copes with the gap."""
    ticks = 450
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    await pair_up(env, 0x800, ticks, PERIOD, LATENCY_TICKS)
    await env.wait_until(lambda: len(left.tx_packets) >= 2)
    await env.wait_until(lambda: left.tx_offer is not None, step=1)
    now = env.cycle_now() + 5
    left.tx_ready.stalls.append((now, now + 2 * FRAME_TICKS * PERIOD + FRAME_TICKS * PERIOD // 2))
    await env.wait_until(lambda: left.ticks >= ticks - 40)
    await finish(env)
    counters = left.board.model.counters
    assert counters["TX_REPLACED"] >= 1, "no waiting packet was replaced"
    assert not left.board.model.tx_ambiguous, "the replacement depended on where the pass queues its packet"
