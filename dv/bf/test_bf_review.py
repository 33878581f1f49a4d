import random
import statistics

import bf_regs as regs
import cocotb
from bf_link import Link

from bf_env import (
    alignment_errors,
    figure,
    link_settings,
    load_beam,
    pair_start,
    pair_up,
    quiet_read_state,
    seeded_pairs,
    single_env,
    single_start,
    tick_recip,
)
from bf_peer import FRAME_TICKS, RemoteClock, ScriptedPeer

PERIOD = 260
LATENCY_TICKS = 12
ALIGN_RMS = 0.1
ALIGN_PEAK = 0.5
SETTINGS_ONE = regs.MODE_BINAURAL | regs.SET_ADAPT | 4 << regs.SET_MU_SHIFT_SHIFT
SETTINGS_TWO = regs.MODE_LOCAL | 0x30 << regs.SET_ETA_SHIFT | 5 << regs.SET_MU_SHIFT_SHIFT


# HARNESS
def attach_peer(env, seed, redundant=False, offset=1000, ppm=250.0, jitter=True):
    side = env.side
    clock = RemoteClock(env.cycle_now() + offset, PERIOD * (1 + ppm * 1e-6), tick_recip(PERIOD), 0)
    peer = ScriptedPeer(clock, random.Random(seed), side=0, redundant=redundant, seed=seed)
    link = Link(seed, latency=LATENCY_TICKS * PERIOD, jitter=PERIOD if jitter else 0)
    env.connect_peer(peer, link, side)
    return peer, link


async def single_up(env, seed, ticks, redundant=False, timeout=None, acq_count=4, silent=(), **peer_args):
    side = env.side
    await load_beam(side)
    await link_settings(side, PERIOD, acq_count=acq_count, timeout=timeout, redundant=redundant, left=True)
    side.send(seeded_pairs(seed), ticks)
    side.pace(PERIOD)
    peer, link = attach_peer(env, seed, redundant=redundant, **peer_args)
    peer.silent.update(silent)
    return peer, link


def locked(side):
    return side.board.model.link_state == 2


async def wait_locked(env, sides, limit_ticks):
    await env.wait_until(lambda: all(locked(side) for side in sides) or env.side.ticks >= limit_ticks)
    assert all(locked(side) for side in sides), f"not LOCKED after {env.side.ticks} ticks"


async def finish(env, checks=()):
    await env.settle()
    for side in env.sides:
        await quiet_read_state(env, side)
        side.check_order()
        side.check_pass()
        side.board.check_sent(side.tx_packets)
        env.log.info("%s: %d ticks, %d TX packets compared, model counters %s", side.name, side.ticks,
                     side.board.tx_checked, {k: v for k, v in side.board.model.counters.items() if v})
    for check in checks:
        check()
    env.finish()


def apply_tick(side, epoch):
    for n, active_epoch, _settings in side.board.actives:
        if active_epoch == epoch:
            return n
    return None


# B1: PROPOSE RIGHT AFTER A PEER RESET
@cocotb.test()
@cocotb.parametrize(order=("propose_first", "packet_first"))
async def b1_propose_after_peer_reset(dut, order):
    """The right host's proposal is applied on both ears, the right ear is reset, and its host proposes other
    settings either before the first left packet reaches it or just after: both ears end on the new settings
    under one epoch, never on two settings under one epoch."""
    ticks = 2000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 600_000)
    left, right = env.sides
    await pair_up(env, 0xB1, ticks, PERIOD, LATENCY_TICKS)
    await wait_locked(env, env.sides, 800)
    await right.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await right.write(regs.PROPOSE, 1)
    first_epoch = right.board.model.pending.epoch
    await env.wait_until(lambda: all(side.board.model.active[0] == first_epoch for side in env.sides))

    await env.wait(env.rng.randint(0, FRAME_TICKS * PERIOD))
    await right.reset()
    await load_beam(right)
    await link_settings(right, PERIOD, acq_count=4)
    right.send(seeded_pairs(0xB2), ticks - left.ticks)
    right.pace(PERIOD * (1 + 250e-6))
    if order == "packet_first":
        await env.wait_until(lambda: right.board.model.counters["RX_PACKETS"] > 0, step=8)
    await right.write(regs.SETTINGS, SETTINGS_TWO)
    assert not await right.write(regs.PROPOSE, 1), "PROPOSE refused right after reset"
    status = await right.read(regs.STATUS)
    held = bool(status & regs.STATUS_PROPOSE_HELD)
    env.log.info("order %s: PROPOSE_HELD %d after the PROPOSE", order, held)
    if order == "propose_first":
        assert held, "a PROPOSE on a fresh ear with the link on was not held"
    await env.wait_until(lambda: right.ticks >= ticks - left.ticks - 30)
    await finish(env)
    left_active, right_active = left.board.model.active, right.board.model.active
    figure(env.log, "B1 %s: left active %s, right active %s, first epoch %#x", order, left_active, right_active,
           first_epoch)
    assert left_active == right_active, "the ears rest on different active settings"
    assert left_active[1] == SETTINGS_TWO, "the proposal after the reset was not applied"
    assert left_active[0] != first_epoch, "the proposal after the reset reused the old epoch"


# B2: ONE LOST PACKET WITH REDUNDANCY
async def b2_run(env, drop_frame):
    """One run from reset: binaural with adaptation and redundancy, optionally losing one packet."""
    env.routes.clear()
    env.wakes.clear()
    side = env.side
    side.on_tx_packet.clear()
    await side.reset(cycles=4)
    peer, link = await single_up(env, 0xB2, 1250, redundant=True, ppm=0.0, jitter=False)
    await env.wait_until(lambda: side.ticks >= 700)
    if drop_frame is not None:
        link.drop(drop_frame)
    await side.write(regs.SETTINGS, SETTINGS_ONE)
    await side.write(regs.PROPOSE, 1)
    await env.settle()
    await quiet_read_state(env, side)
    return list(side.outs), dict(side.board.model.counters), side.board.model.link_state


@cocotb.test()
async def b2_loss_with_redundancy(dut):
    """The same run twice from reset, once with one packet dropped while LOCKED in binaural mode with
    adaptation, D = 128 and REDUNDANT set: no output sample differs. The link has a fixed latency and both ears
    the same tick period, because a lost packet also takes its timestamps from the loop, so with jitter theta
    and the output move whatever the payload refill does."""
    env = single_env(dut)
    env.start(2 * 1250 * PERIOD + 600_000)
    side = env.side
    clean, clean_counters, state = await b2_run(env, None)
    assert state == 2, "the clean run did not end LOCKED"
    drop_frame = 30
    lossy, lossy_counters, _state = await b2_run(env, drop_frame)
    differ = [n for n, (a, b) in enumerate(zip(clean, lossy)) if a != b]
    figure(env.log, "B2: %d of %d output samples differ after one lost packet with redundancy (target 0), "
           "refilled %d, concealed %d", len(differ), len(lossy), lossy_counters["RX_REFILLED"],
           lossy_counters["CONCEALED"])
    assert len(clean) == len(lossy)
    assert lossy_counters["RX_LOST_FRAMES"] == 1, "the dropped packet was not seen as one lost frame"
    assert not differ, f"output samples differ from tick {differ[0]}"
    env.finish()
    assert side.ticks == 1250


# B3: ONE PROPOSAL IN FLIGHT
@cocotb.test()
async def b3_propose_refused(dut):
    """A PROPOSE is refused while a PROPOSE is held, while the ear's own pending is held and while the peer's
    pending is held, and accepted again once the pending is applied."""
    ticks = 1150
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    peer, _link = await single_up(env, 0xB3, ticks, silent=range(0, 3))
    model = side.board.model
    await side.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await side.write(regs.PROPOSE, 1)
    assert model.held is not None, "PROPOSE on a fresh ear was not held"
    assert await side.write(regs.PROPOSE, 1), "a PROPOSE while one is held was not refused"

    await env.wait_until(lambda: model.pending is not None, step=16)
    assert await side.write(regs.PROPOSE, 1), "a PROPOSE while the own pending is held was not refused"
    peer.active_epoch, peer.active_settings = model.pending.epoch, model.pending.settings
    await env.wait_until(lambda: model.pending is None, step=16)
    await wait_locked(env, [side], 800)

    frame = side.ticks // FRAME_TICKS
    peer.pending = ((model.active[0] & ~1) + 2, SETTINGS_TWO, frame + 8)  # next counter, right side
    await env.wait_until(lambda: model.pending is not None, step=16)
    assert await side.write(regs.PROPOSE, 1), "a PROPOSE while the peer's pending is held was not refused"
    await env.wait_until(lambda: model.pending is None, step=16)
    peer.active_epoch, peer.active_settings = peer.pending[0], peer.pending[1]
    peer.pending = None
    await side.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await side.write(regs.PROPOSE, 1), "PROPOSE refused with nothing pending"
    await finish(env)


@cocotb.test()
async def b3_crossing_proposals(dut):
    """Both hosts propose in the same frame with the same counter: the left proposal wins on both ears, the
    right host sees PROPOSAL_LOST, and both apply it on the same frame."""
    ticks = 1000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    await pair_up(env, 0xB4, ticks, PERIOD, LATENCY_TICKS)
    await wait_locked(env, env.sides, 800)
    await left.write(regs.SETTINGS, SETTINGS_ONE)
    await right.write(regs.SETTINGS, SETTINGS_TWO)
    frame = left.ticks // FRAME_TICKS
    await env.wait_until(lambda: left.ticks // FRAME_TICKS > frame, step=4)
    proposals = [cocotb.start_soon(side.write(regs.PROPOSE, 1)) for side in (left, right)]
    for task in proposals:
        assert not await task
    left_epoch = left.board.model.pending.epoch
    right_epoch = right.board.model.pending.epoch
    assert left_epoch >> 1 == right_epoch >> 1, "the proposals did not cross with one counter"
    await finish(env)
    assert right.board.model.irq_status & regs.IRQ_PROPOSAL_LOST, "the right host did not see PROPOSAL_LOST"
    for side in env.sides:
        assert side.board.model.active == (left_epoch, SETTINGS_ONE), f"{side.name} did not apply the left proposal"
    n_left, n_right = apply_tick(left, left_epoch), apply_tick(right, left_epoch)
    delay = left.board.model.delay
    record = right.board.records[n_right - right.board.records[0].n]
    figure(env.log, "B3: left applied at tick %d (delayed frame %d), right at tick %d (read frame %d)", n_left,
           (n_left - delay) >> 5, n_right, record.read_int >> 5)
    assert ((n_left - delay) >> 5) == (record.read_int >> 5), "the ears applied on different frames"


# B4: A LONG FADE IS NO RESTART
@cocotb.test()
async def b4_fade_and_restart(dut):
    """A 20-frame fade while LOCKED with LINK_TIMEOUT 32 keeps the lock with no restart; then a real reset of the
    peer is confirmed as a restart."""
    ticks = 1650
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    peer, link = await single_up(env, 0xB5, ticks, timeout=32)
    await wait_locked(env, [side], 800)
    model = side.board.model
    fade_start = side.ticks // FRAME_TICKS + 1
    link.fade(fade_start, 20)
    states = []
    await env.wait_until(lambda: states.append(model.link_state) or side.ticks >= (fade_start + 24) * FRAME_TICKS)
    await quiet_read_state(env, side)
    assert model.counters["LINK_LOSSES"] == 0 and model.counters["RESTARTS"] == 0, "the fade ended the lock"
    assert model.link_state == 2, "not LOCKED after the fade"
    assert set(states) == {2}, f"link states during the fade: {sorted(set(states))}"

    peer.restart(env.cycle_now() + 2000, 0)
    await env.wait_until(lambda: model.counters["RESTARTS"] > 0 or side.ticks >= ticks - 100)
    await finish(env)
    assert model.counters["RESTARTS"] == 1 and model.counters["LINK_LOSSES"] == 1, "the peer reset was not confirmed"
    assert model.irq_status & regs.IRQ_PEER_RESTART


# B5: DUPLICATES AND RETRIES AT THE LOOP'S INPUT
@cocotb.test()
async def b5_duplicates_and_retries(dut):
    """While LOCKED, a duplicate 16 ticks after its original, three duplicates in a row, and two packets that
    arrive only as a late retry: the alignment error stays within 0.1 tick RMS and 0.5 tick peak.

    ACQ_COUNT keeps its reset value, because the target holds for a lock whose last measurements ran at the
    tracking gains, and with a small ACQ_COUNT LOCKED comes before epsilon has settled."""
    lock_limit = 128 + 256 * FRAME_TICKS
    after_lock = 720
    ticks = lock_limit + after_lock
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    peer, link = await single_up(env, 0xB6, ticks, acq_count=None)
    await wait_locked(env, [side], lock_limit)
    side.send(side.mic.samples, after_lock)
    frame = side.ticks // FRAME_TICKS + 2
    link.duplicate(frame, after=16 * PERIOD)
    for offset in (4, 5, 6):
        link.duplicate(frame + offset, after=16 * PERIOD)
    for offset in (10, 11):
        link.delay(frame + offset, 16 * PERIOD)
    await finish(env)
    clock = peer.clock
    errors = alignment_errors(side.board.records, side.mic_cycles,
                              lambda cycle: (cycle - clock.start) / clock.period + clock.first_tick)
    rms = statistics.fmean(error * error for error in errors) ** 0.5
    peak = max(abs(error) for error in errors)
    figure(env.log, "B5: alignment error over %d LOCKED ticks %.3f tick RMS, %.3f tick peak (target %.1f and %.1f), "
           "outliers %d", len(errors), rms, peak, ALIGN_RMS, ALIGN_PEAK, side.board.model.counters["OUTLIERS"])
    assert side.board.model.counters["RX_DUPLICATE"] >= 4
    assert rms <= ALIGN_RMS and peak <= ALIGN_PEAK, f"alignment error {rms:.3f} RMS, {peak:.3f} peak"


# MURPHI COUNTEREXAMPLES
@cocotb.test()
@cocotb.parametrize(order=("propose_first", "packet_first"))
async def murphi_reset_while_pending(dut, order):
    """Right proposes S0 and left holds it as pending; right is reset and its host proposes S1 at once, before or
    after the first left packet reaches it. Right's PROPOSE is held until a left packet echoes a packet it sent
    since the reset, then issued above left's counter, and both ears end on S1 under one epoch."""
    ticks = 2000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 600_000)
    left, right = env.sides
    await pair_up(env, 0xC1, ticks, PERIOD, LATENCY_TICKS)
    await wait_locked(env, env.sides, 800)
    await right.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await right.write(regs.PROPOSE, 1)
    first_epoch = right.board.model.pending.epoch
    await env.wait_until(lambda: left.board.model.pending is not None, step=16)
    assert left.board.model.pending.epoch == first_epoch

    await right.reset()
    await load_beam(right)
    await link_settings(right, PERIOD, acq_count=4)
    right.send(seeded_pairs(0xC2), ticks - left.ticks)
    right.pace(PERIOD * (1 + 250e-6))
    if order == "packet_first":
        await env.wait_until(lambda: right.board.model.counters["RX_PACKETS"] > 0, step=8)
    await right.write(regs.SETTINGS, SETTINGS_TWO)
    assert not await right.write(regs.PROPOSE, 1), "PROPOSE refused right after reset"
    status = await right.read(regs.STATUS)
    assert status & regs.STATUS_PROPOSE_HELD, "PROPOSE after reset was not held"
    await env.wait_until(lambda: right.ticks >= ticks - left.ticks - 30)
    await finish(env)
    left_active, right_active = left.board.model.active, right.board.model.active
    figure(env.log, "reset while pending, %s: left %s, right %s, first epoch %#x", order, left_active, right_active,
           first_epoch)
    assert left_active == right_active and left_active[1] == SETTINGS_TWO, "the ears did not end on S1 together"
    assert left_active[0] != first_epoch, "S1 reused the epoch of S0"


@cocotb.test()
async def murphi_second_propose_refused(dut):
    """Both ears agreed; right proposes P1 and left holds it; right's host proposes P2 in the next frame. The
    second PROPOSE ends with PSLVERR and no effect, and both ears apply P1 on the same frame."""
    ticks = 1000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    await pair_up(env, 0xC3, ticks, PERIOD, LATENCY_TICKS)
    await wait_locked(env, env.sides, 800)
    await right.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await right.write(regs.PROPOSE, 1)
    pending = right.board.model.pending
    epoch, frame = pending.epoch, pending.frame
    await env.wait_until(lambda: left.board.model.pending is not None, step=16)
    start_frame = right.ticks // FRAME_TICKS
    await env.wait_until(lambda: right.ticks // FRAME_TICKS > start_frame, step=4)
    await right.write(regs.SETTINGS, SETTINGS_TWO)
    assert await right.write(regs.PROPOSE, 1), "a second PROPOSE while P1 is pending was not refused"
    assert right.board.model.pending.epoch == epoch, "the refused PROPOSE changed the pending"
    await finish(env)
    for side in env.sides:
        assert side.board.model.active == (epoch, SETTINGS_ONE), f"{side.name} does not end on P1"
    n_right, n_left = apply_tick(right, epoch), apply_tick(left, epoch)
    delay = right.board.model.delay
    record = left.board.records[n_left - left.board.records[0].n]
    figure(env.log, "second PROPOSE: right applied at tick %d (delayed frame %d), left at tick %d (read frame %d), "
           "T %d", n_right, (n_right - delay) >> 5, n_left, record.read_int >> 5, frame)
    assert ((n_right - delay) >> 5) & 0xFFFF == frame and (record.read_int >> 5) & 0xFFFF == frame, \
        "the ears applied P1 on different frames"


@cocotb.test()
async def murphi_fresh_overtaken(dut):
    """The peer's last fresh packet is overtaken by its first non-fresh one: the late fresh packet is merely
    reordered, never a restart candidate, so the link is neither suspect nor LOST."""
    ticks = 500
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    peer, link = await single_up(env, 0xC4, ticks)
    peer.fresh = 1
    change = 8
    link.reorder(change - 1)
    await env.wait_until(lambda: peer.next_frame >= change, step=16)
    peer.fresh = 0
    await finish(env)
    counters = side.board.model.counters
    assert counters["RX_REORDERED"] + counters["RX_LATE"] + counters["RX_DUPLICATE"] >= 1, \
        "the fresh packet did not arrive after the non-fresh one"
    assert counters["RESTARTS"] == 0 and counters["LINK_LOSSES"] == 0, "an overtaken fresh packet ended the link"
