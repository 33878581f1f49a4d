import bisect
import random

import bf_regs as regs
import bf_rules as rules
import cocotb
from bf_link import Link
from cocotb.triggers import RisingEdge, Timer

from bf_env import (
    PASS_BOUND,
    figure,
    level,
    link_settings,
    load_beam,
    pair_start,
    pair_up,
    quiet_read_state,
    seeded_pairs,
    single_start,
    tick_recip,
)
from bf_peer import ACQUIRE, FRAME_TICKS, Packet, RemoteClock, ScriptedPeer
from clock_reset import PERIOD_PS

PERIOD = 260
LATENCY_TICKS = 12
LOCAL, BYPASS = regs.MODE_LOCAL, regs.MODE_BYPASS
LOCKED, LOST = 2, 3
SETTINGS_ONE = regs.MODE_BINAURAL | regs.SET_ADAPT | 4 << regs.SET_MU_SHIFT_SHIFT
SETTINGS_TWO = regs.MODE_LOCAL | 0x30 << regs.SET_ETA_SHIFT | 5 << regs.SET_MU_SHIFT_SHIFT
APB_SETUP = 2  # cycles from the edge an aimed access starts at to its completion, with no wait state


# HARNESS
class ShiftedPeer(ScriptedPeer):
    """The scripted peer with its PREV_TX_TIME and ECHO_RX_TIME moved by a set amount in chosen frames."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.shifts = {}  # frame -> shift in units of 2^-8 tick
        self.pending_from = None  # (first frame, pending) sent from that frame on

    def build(self, frame, cycle):
        if self.pending_from is not None and frame >= self.pending_from[0]:
            self.pending = self.pending_from[1]
        packet = super().build(frame, cycle)
        shift = self.shifts.get(frame, 0)
        packet.prev_tx_time += shift
        packet.echo_rx_time += shift
        return packet


async def single_up(env, seed, ticks, redundant=False, timeout=None, **peer_args):
    side = env.side
    await load_beam(side)
    await link_settings(side, PERIOD, acq_count=4, timeout=timeout, redundant=redundant, left=True)
    side.send(seeded_pairs(seed), ticks)
    side.pace(PERIOD)
    clock = RemoteClock(env.cycle_now() + 1000, PERIOD * (1 + 250e-6), tick_recip(PERIOD), 0)
    peer = ShiftedPeer(clock, random.Random(seed), side=0, redundant=redundant, seed=seed, **peer_args)
    link = Link(seed, latency=LATENCY_TICKS * PERIOD, jitter=PERIOD)
    env.connect_peer(peer, link, side)
    return peer, link


async def link_only(env, ticks, timeout=None, samples=None):
    """One ear with the link on and no peer, ticks paced from a known cycle."""
    side = env.side
    await load_beam(side)
    await link_settings(side, PERIOD, timeout=timeout, left=True)
    side.send(samples or seeded_pairs(0xC0), ticks)
    side.pace(PERIOD, delay=400)


def locked(side):
    return side.board.model.link_state == LOCKED


async def wait_locked(env, sides, limit_ticks):
    await env.wait_until(lambda: all(locked(side) for side in sides) or env.side.ticks >= limit_ticks)
    assert all(locked(side) for side in sides), f"not LOCKED after {env.side.ticks} ticks"


async def finish(env):
    await env.settle()
    for side in env.sides:
        await quiet_read_state(env, side)
        side.check_order()
        side.check_pass()
        side.board.check_sent(side.tx_packets)
        env.log.info("%s: %d ticks, %d TX packets compared, model counters %s", side.name, side.ticks,
                     side.board.tx_checked, {k: v for k, v in side.board.model.counters.items() if v})
    env.finish()


def processing_tick(side, last_cycle):
    """Index of the tick whose pass takes a packet whose last word was taken in `last_cycle`."""
    return bisect.bisect_right(side.mic_cycles, last_cycle)


def delivered(side, frame):
    """(first, last) cycles of the first delivery of a frame's packet on an RX port."""
    for tag, _words, first, last in side.rx.delivered:
        if tag == frame:
            return first, last
    return None


def active_at(side, cycle):
    """The active (epoch, settings) that the pass of the last transfer at or before `cycle` left."""
    index = bisect.bisect_right(side.mic_cycles, cycle) - 1
    if index < 0:
        return None
    _n, epoch, settings = side.board.actives[index]
    return epoch, settings


def mode_changes(side):
    """(tick index, fade target before, after) of every change of the effective mode."""
    records = side.board.records
    return [(index, records[index - 1].mode, records[index].mode) for index in range(1, len(records))
            if records[index].mode != records[index - 1].mode]


def read_frame(side):
    return (side.board.model.last.read_int >> 5) & 0xFFFF


async def edge_at(env, cycle):
    """Returns right after the rising edge of `cycle`."""
    ahead = cycle - env.cycle_now()
    assert ahead >= 1, f"cycle {cycle} already passed"
    if ahead > 8:
        await Timer((ahead - 4) * PERIOD_PS, unit="ps")
    while env.cycle_now() < cycle:
        await RisingEdge(env.clk)


async def aimed_write(side, cycle, addr, data):
    """A write set up so that it completes in `cycle` when the register has no wait state; returns
    (completion cycle, PSLVERR)."""
    await edge_at(side.env, cycle - APB_SETUP)
    _data, err = await side.transfer(addr, True, data, aligned=True)
    return side.apb_log[-1][0], err


class IrqProbe:
    """irq_o sampled at every edge over a window, as the port monitor samples the other outputs."""

    def __init__(self, env, side):
        self.env = env
        self.irq = side.ports.irq_o
        self.rises = []
        self.falls = []

    async def watch(self, first, last):
        await edge_at(self.env, first)
        before = level(self.irq)
        while self.env.cycle_now() < last:
            await RisingEdge(self.env.clk)
            now = level(self.irq)
            if now != before:
                (self.rises if now else self.falls).append(self.env.cycle_now())
            before = now


# 1: PACKET OF THE APPLY FRAME LOST
@cocotb.test()
async def apply_frame_packet_lost(dut):
    """The left ear's packet of the apply frame T is dropped on its way to the right ear: both ears hold the same
    active settings from 2 frames after a packet has passed each way since the loss."""
    ticks = 1000
    env = await pair_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    left, right = env.sides
    l2r, r2l = await pair_up(env, 0x901, ticks, PERIOD, LATENCY_TICKS)
    await wait_locked(env, env.sides, 800)
    await left.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await left.write(regs.PROPOSE, 1)
    epoch, frame = left.board.model.pending.epoch, left.board.model.pending.frame
    l2r.drop(frame)
    await finish(env)

    assert l2r.stats["dropped"] == 1, "the packet of the apply frame was not dropped"
    through = [delivered(right, frame + 1), delivered(left, frame + 1)]
    assert all(through), "no packet passed each way after the loss"
    limit = max(last for _first, last in through) + 2 * FRAME_TICKS * PERIOD
    differ = [cycle for side in env.sides for cycle in side.mic_cycles
              if cycle >= limit and active_at(left, cycle) != active_at(right, cycle)]
    figure(env.log, "apply frame %d lost left to right: ears differ at %d transfers after cycle %d", frame,
           len(differ), limit)
    for side in env.sides:
        assert side.board.model.active == (epoch, SETTINGS_ONE), f"{side.name} did not apply the proposal"
    assert not differ, f"ears on different active settings at cycle {differ[0]}"


# 2: TWO PACKETS LOST IN A ROW WITH REDUNDANCY
@cocotb.test()
async def two_lost_with_redundancy(dut):
    """Two packets lost in a row while LOCKED with REDUNDANT set: the copy in the next packet holds only the
    second lost frame, so the first is concealed and the second refilled."""
    ticks = 950
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    model = side.board.model
    peer, link = await single_up(env, 0x902, ticks, redundant=True)
    await wait_locked(env, [side], 800)
    before = dict(model.counters)
    first = peer.next_frame + 2
    link.drop(first)
    link.drop(first + 1)
    await env.wait_until(lambda: side.ticks >= (first + 10) * FRAME_TICKS or side.ticks >= ticks - 40)
    await quiet_read_state(env, side)
    delta = {name: model.counters[name] - before[name] for name in ("RX_LOST_FRAMES", "RX_REFILLED", "CONCEALED")}
    figure(env.log, "two lost in a row with REDUNDANT: counter increase %s", delta)
    await finish(env)
    assert delta["RX_LOST_FRAMES"] == 2, "the model did not see two lost frames"
    assert delta["RX_REFILLED"] == 1, "the model did not refill the second lost frame once"
    assert delta["CONCEALED"] > 0, "the model concealed nothing of the first lost frame"


# 3: PROPOSAL ARRIVING AFTER ITS APPLY FRAME
@cocotb.test()
async def late_proposal_applied_on_arrival(dut):
    """While LOCKED the peer sends a pending whose apply frame T has already passed the read position: it is
    applied in the pass that takes the packet."""
    ticks = 900
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    model = side.board.model
    peer, _link = await single_up(env, 0x903, ticks)
    await wait_locked(env, [side], 800)
    epoch = (1 << 1) | 0  # counter 1, right side
    passed = (read_frame(side) - 3) & 0xFFFF
    peer.pending = (epoch, SETTINGS_TWO, passed)
    await env.wait_until(lambda: model.active[0] == epoch or side.ticks >= ticks - 100, step=16)
    await quiet_read_state(env, side)
    peer.active_epoch, peer.active_settings = epoch, SETTINGS_TWO
    peer.pending = None
    await finish(env)

    carrying = [last for _tag, words, _first, last in side.rx.delivered if words[0] >> 11 & 1]
    assert carrying, "no packet carried the pending"
    arrival = processing_tick(side, carrying[0])
    applied = next(index for index, (_n, active, _s) in enumerate(side.board.actives) if active == epoch)
    figure(env.log, "pending with T %d passed: taken in the pass of tick %d, applied at tick %d", passed, arrival,
           applied)
    assert applied == arrival, "the late pending was not applied in the pass that took it"
    assert model.active == (epoch, SETTINGS_TWO)


# 4: FOUR OUTLIERS IN A ROW
@cocotb.test()
async def outlier_run_of_four(dut):
    """While LOCKED the peer's timestamps move by 12 ticks (UNLOCK_TOL is 4) for three packets, which keeps
    LOCKED, then for four packets, and the fourth makes the state LOST."""
    ticks = 1100
    shift = 12 << 8
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    model = side.board.model
    peer, _link = await single_up(env, 0x904, ticks)
    await wait_locked(env, [side], 800)
    lock_index = len(side.board.records)

    first = peer.next_frame + 1
    peer.shifts.update({frame: shift for frame in range(first, first + 3)})
    await env.wait_until(lambda: delivered(side, first + 4) is not None, step=32)
    await quiet_read_state(env, side)
    states = {record.link_state for record in side.board.records[lock_index:]}
    three = dict(model.counters)
    assert three["OUTLIERS"] == 3, f"the model counted {three['OUTLIERS']} outliers for three shifted packets"
    assert three["LINK_LOSSES"] == 0 and states == {LOCKED}, "three outliers in a row ended the lock"

    second = peer.next_frame + 1
    peer.shifts.update({frame: shift for frame in range(second, second + 4)})
    await env.wait_until(lambda: delivered(side, second + 4) is not None, step=32)
    await finish(env)
    lost = [index for index, record in enumerate(side.board.records) if record.link_state == LOST]
    fourth = processing_tick(side, delivered(side, second + 3)[1])
    figure(env.log, "outliers: %d after three, %d after four, LOST at tick %s, fourth shifted packet taken at tick "
           "%d", three["OUTLIERS"], model.counters["OUTLIERS"], lost[:1], fourth)
    assert model.counters["OUTLIERS"] == 7 and model.counters["LINK_LOSSES"] == 1
    assert lost and lost[0] == fourth, "LOST did not come with the fourth outlier"


# 5: PACKET AT THE FRAME START OF THE TIMEOUT
@cocotb.test()
async def timeout_met_by_packet(dut):
    """With LINK_TIMEOUT 2, a packet whose last word is taken in the last cycle before the transfer of the frame
    start at which the count expires prevents LOST, twice in a row. One whose last word comes in the cycle of
    that transfer waits for the next pass, so the link is lost."""
    ticks = 140
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    model = side.board.model
    await link_only(env, ticks, timeout=2)
    transfer = side.mic.due_cycle
    plan = ((32, 0, -1), (64, 1, -1), (96, 2, 0))  # (expiry tick, SEQ, last word against its transfer)
    for tick, seq, offset in plan:
        words = Packet(seq=seq, side=0, link_state=ACQUIRE).words()
        side.rx.send(words, release=transfer(tick) + offset - (len(words) - 1), tag=seq)
    env.kick()
    await env.wait_until(lambda: side.ticks >= 90)
    await quiet_read_state(env, side)
    assert model.counters["LINK_LOSSES"] == 0, "the model lost the link at a frame start that a packet met"
    await finish(env)

    for tick, seq, offset in plan:
        _first, last = delivered(side, seq)
        assert last - side.mic_cycles[tick] == offset, f"packet {seq} missed its aim at tick {tick}"
    lost = [index for index, record in enumerate(side.board.records) if record.link_state == LOST]
    figure(env.log, "timeout at the frame start: LOST at ticks %s", lost)
    assert lost == [96], "the model did not lose the link only at tick 96"


# 6: LINK_EN CLEARED WITH A PACKET WAITING
@cocotb.test()
async def link_off_with_waiting_packet(dut):
    """The TX port is held in the middle of the packet of frame 1 while the packet of frame 2 waits, and LINK_EN
    is cleared: both are still sent, the waiting one without PREV fields, and no packet is queued while the
    link is off."""
    ticks = 260
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    await link_only(env, ticks)
    transfer = side.mic.due_cycle
    await env.wait_until(lambda: len(side.tx_packets) >= 1)
    await env.wait_until(lambda: side.tx_offer is not None, step=1)
    side.tx_ready.stalls.append((env.cycle_now() + 5, transfer(112)))
    await env.wait_until(lambda: side.ticks > 100)
    await env.wait_until(lambda: not side.board.pass_may_run(env.cycle_now()) and side.mic.current is None, step=4)
    assert side.board.model.waiting is not None, "no packet waited when LINK_EN was cleared"
    await side.write(regs.CTRL, regs.CTRL_SIDE)
    await env.wait_until(lambda: side.ticks > 145)
    await env.wait_until(lambda: not side.board.pass_may_run(env.cycle_now()) and side.mic.current is None, step=4)
    await side.write(regs.CTRL, regs.CTRL_SIDE | regs.CTRL_LINK_EN)
    await finish(env)

    sent = [words[0] >> 16 for words, _first, _offer in side.tx_packets]
    waiting = next(words for words, _first, _offer in side.tx_packets if words[0] >> 16 == 2)
    figure(env.log, "LINK_EN cleared with a packet waiting: packets sent %s", sent)
    assert sent[:3] == [0, 1, 2] and 3 not in sent, "packets around the LINK_EN clear not as the model sent them"
    assert not waiting[0] >> 9 & 1, "the waiting packet went out with PREV_VALID"
    assert side.board.model.counters["TX_REPLACED"] == 0


# 7: MODE 3 FROM THE PEER
@cocotb.test()
async def peer_mode_three_taken_as_local(dut):
    """The peer's active and then its pending carry MODE 3 with ADAPT and a mix: the ear takes both words and
    runs local mode, also once LOCKED and with adaptive coefficients that would change a binaural output."""
    ticks = 900
    mode_three = 3 | regs.SET_ADAPT | 4 << regs.SET_MU_SHIFT_SHIFT | 0x40 << regs.SET_ETA_SHIFT
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    model = side.board.model
    draw = random.Random(0x907)
    await side.write(regs.COEF_ADDR, regs.COEF_ADAPT)
    for _ in range(64):
        await side.write(regs.COEF_DATA, draw.randint(-(1 << 27), 1 << 27) & 0xFFFFFFFF)
    peer, _link = await single_up(env, 0x907, ticks)
    peer.active_settings = mode_three
    await wait_locked(env, [side], 800)
    second = mode_three ^ 0xC0 << regs.SET_ETA_SHIFT
    epoch = (1 << 1) | 0
    peer.pending = (epoch, second, (read_frame(side) + 2) & 0xFFFF)
    await env.wait_until(lambda: model.active[0] == epoch or side.ticks >= ticks - 100, step=16)
    peer.active_epoch, peer.active_settings, peer.pending = epoch, second, None
    await finish(env)

    records = side.board.records
    modes = {record.mode for record in records}
    binaural_differs = sum(1 for record in records if record.link_state == LOCKED and record.z != record.y_delayed)
    figure(env.log, "MODE 3 from the peer: effective modes %s, %d locked ticks where z differs from y_d", modes,
           binaural_differs)
    assert model.active == (epoch, second), "the MODE 3 pending was not applied"
    assert modes == {LOCAL}, "MODE 3 was not taken as local in the model"
    assert binaural_differs, "no tick where a binaural reading of MODE 3 would change the output"


# 8: LEAK, AND A CROSSFADE CUT SHORT
@cocotb.test()
async def leak_and_cut_fade(dut):
    """Binaural with ADAPT and LEAK_SHIFT 3 runs for some frames. Then the own proposal of bypass is applied at
    once by a crossing peer proposal of another counter, and that proposal applies at its read frame about 20
    ticks later, which cuts the fade to bypass short."""
    ticks = 1150
    leaky = SETTINGS_ONE | 3 << regs.SET_LEAK_SHIFT_SHIFT
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 400_000)
    side = env.side
    model = side.board.model
    peer, _link = await single_up(env, 0x908, ticks)
    await wait_locked(env, [side], 800)
    await side.write(regs.SETTINGS, leaky)
    assert not await side.write(regs.PROPOSE, 1)
    first_epoch = model.pending.epoch
    await env.wait_until(lambda: model.active[0] == first_epoch, step=16)
    peer.active_epoch, peer.active_settings = first_epoch, leaky
    start = side.ticks
    await env.wait_until(lambda: side.ticks >= start + 4 * FRAME_TICKS)

    await side.write(regs.SETTINGS, regs.MODE_BYPASS)
    assert not await side.write(regs.PROPOSE, 1)
    own = model.pending.epoch
    peer_epoch = ((own >> 1) + 1) << 1  # next counter, right side
    # The packet of remote frame k arrives with the read position in frame k - 3, about 12 ticks in.
    frame = peer.next_frame + 1
    peer.pending_from = (frame, (peer_epoch, SETTINGS_TWO, frame - 2))
    await env.wait_until(lambda: model.active[0] == peer_epoch or side.ticks >= ticks - 100, step=16)
    peer.active_epoch, peer.active_settings, peer.pending, peer.pending_from = peer_epoch, SETTINGS_TWO, None, None
    await finish(env)

    records = side.board.records
    leaking = sum(1 for record in records if record.allowed and record.settings == leaky)
    changes = mode_changes(side)
    figure(env.log, "leak on %d ticks with the step allowed; mode changes %s", leaking, changes)
    assert leaking >= 64, "the leak ran on fewer than 64 ticks"
    assert model.counters["LATE_APPLIES"] >= 1, "the own proposal was not applied by the crossing"
    cut = [(a, b) for a, b in zip(changes, changes[1:]) if a[2] == BYPASS and b[0] - a[0] < 32]
    assert cut, "no fade to bypass was cut short by a second apply"
    assert records[cut[0][1][0] - 1].fade_k < 32


# 9: IRQ CLEAR MEETING ITS EVENT
@cocotb.test()
async def irq_clear_meets_event(dut):
    """Packets with another D set D_MISMATCH in chosen passes, and a write of 1 to that bit is swept over the
    cycles around the event. The event's cycle is taken from irq_o, which follows the status bit by one
    register both when it is set and when it is cleared. A write after the event clears the bit, and a write
    before it or in its cycle leaves it set."""
    first_trial, spacing, sweep = 24, 4, 4
    trials = 1 + 2 * (2 * sweep + 1)
    ticks = first_trial + spacing * trials + 8
    env = await single_start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    model = side.board.model
    await side.write(regs.LINK_TIMEOUT, 255)
    await link_only(env, ticks)
    await side.write(regs.IRQ_ENABLE, regs.IRQ_D_MISMATCH)
    transfer = side.mic.due_cycle
    probe = IrqProbe(env, side)
    results = []  # (tick, write offset, rise, fall)
    lag = None
    event = None
    for trial in range(trials):
        tick = first_trial + spacing * trial
        words = Packet(seq=trial + 1, side=0, link_state=ACQUIRE, d=100).words()
        side.rx.send(words, release=transfer(tick) - 90, tag=trial)
        env.kick()
        await aimed_write(side, transfer(tick) - 40, regs.IRQ_STATUS, regs.IRQ_D_MISMATCH)
        if trial == 0:
            offset = PASS_BOUND - 10
        else:
            offset = event + (trial - 1) % (2 * sweep + 1) - sweep
        watch = cocotb.start_soon(probe.watch(transfer(tick) - 20, transfer(tick) + PASS_BOUND))
        rises, falls = len(probe.rises), len(probe.falls)
        done, err = await aimed_write(side, transfer(tick) + offset, regs.IRQ_STATUS, regs.IRQ_D_MISMATCH)
        assert not err
        await watch
        actual = side.mic_cycles[tick]
        rise = probe.rises[rises] - actual if len(probe.rises) > rises else None
        fall = probe.falls[falls] - actual if len(probe.falls) > falls else None
        results.append((tick, done - actual, rise, fall))
        if trial == 0:
            assert rise is not None and fall is not None, "no D_MISMATCH event seen on irq_o for calibration"
            lag = fall - (done - actual)
            event = rise - lag
        await aimed_write(side, actual + PASS_BOUND + 20, regs.IRQ_STATUS, regs.IRQ_D_MISMATCH)
    await finish(env)

    assert model.counters["RX_PACKETS"] == trials
    figure(env.log, "IRQ meet: irq_o lag %d, event %d cycles after the transfer, (tick, write, rise, fall) %s",
           lag, event, results)
    met = 0
    problems = []
    for tick, write, rise, fall in results[1:]:
        if rise is None:
            problems.append(f"tick {tick}: clear {write} cycles after the transfer, no event seen")
            continue
        at = rise - lag
        met += write == at
        if write > at and fall != write + lag:
            problems.append(f"tick {tick}: clear at {write} after the event at {at}, irq_o fall at {fall}")
        if write <= at and fall is not None:
            problems.append(f"tick {tick}: clear at {write}, event at {at}, the bit did not stay set")
    assert met, "no clear was aimed at the event's cycle"
    assert not problems, "; ".join(problems)


# 10: REGISTER WRITE IN THE CYCLE OF A TRANSFER
def step_differs(side, tick, old, new):
    """True when DELTA old and new give different steps at a tick whose step was allowed."""
    records = side.board.records
    record = records[tick]
    if not record.allowed:
        return False
    power = sum(entry.b * entry.b for entry in records[tick - 63:tick + 1])
    mu_shift = rules.settings_fields(record.settings)[2]
    return rules.step(record.z, power, old, mu_shift) != rules.step(record.z, power, new, mu_shift)


@cocotb.test()
async def write_meets_tick(dut):
    """Register writes completing one cycle before, in and one cycle after a transfer: a write in the
    transfer's cycle leaves that tick on the old value. DELAY is written with the link off in local mode, then
    DELTA after a reset, LOCKED in binaural mode with ADAPT. A COEF_DATA write aimed at a transfer goes first
    and holds the microphone stream for that cycle."""
    ticks, link_ticks = 160, 950
    env = await single_start(dut, bound_cycles=(ticks + link_ticks) * PERIOD + 600_000)
    side = env.side
    await load_beam(side)
    side.send(seeded_pairs(0x90A), ticks)
    side.pace(PERIOD, delay=400)
    transfer = side.mic.due_cycle
    writes = []
    for index, offset in enumerate((-1, 0, 1, 0, 0)):
        tick = 80 + 10 * index
        value = 64 + 9 * index
        cycle, err = await aimed_write(side, transfer(tick) + offset, regs.DELAY, value)
        assert not err
        writes.append((tick, cycle, value))
    await env.wait_until(lambda: side.ticks >= 135)
    await env.wait_until(lambda: not side.board.pass_may_run(env.cycle_now()) and side.mic.current is None, step=4)
    await side.write(regs.COEF_ADDR, regs.COEF_FRONT)
    coef_tick = 140
    coef_cycle, coef_err = await aimed_write(side, transfer(coef_tick), regs.COEF_DATA, 0x2000)
    await env.settle()
    await quiet_read_state(env, side)
    records = side.board.records
    met = 0
    for tick, done, value in writes:
        if done == side.mic_cycles[tick]:
            met += 1
            assert records[tick].y_delayed != records[tick - value].y, f"D {value} would not change tick {tick}"
    figure(env.log, "DELAY writes (tick, completion, D): %s, transfers %s", writes,
           [side.mic_cycles[tick] for tick, _c, _v in writes])
    assert met, "no DELAY write completed in the cycle of a transfer"
    assert not coef_err and side.mic_cycles[coef_tick] > coef_cycle, \
        "the COEF_DATA write did not go before the transfer"
    assert not side.board.errors, side.board.errors[0]

    # DELTA, locked and adapting
    await side.reset(cycles=4)
    _peer, _link = await single_up(env, 0x90B, link_ticks)
    model = side.board.model
    await wait_locked(env, [side], 800)
    await side.write(regs.SETTINGS, SETTINGS_ONE)
    assert not await side.write(regs.PROPOSE, 1)
    epoch = model.pending.epoch
    await env.wait_until(lambda: model.active[0] == epoch, step=16)
    start = side.ticks + 8
    transfer = side.mic.due_cycle
    writes = []
    old = model.regs[regs.DELTA]
    for index, offset in enumerate((-1, 0, 1, 0, 0, 0)):
        tick = start + 6 * index
        value = 0xFFFFFFFF if index % 2 == 0 else 1
        cycle, err = await aimed_write(side, transfer(tick) + offset, regs.DELTA, value)
        assert not err
        writes.append((tick, cycle, old, value))
        old = value
    await finish(env)
    met = [tick for tick, done, old, value in writes
           if done == side.mic_cycles[tick] and step_differs(side, tick, old, value)]
    figure(env.log, "DELTA writes (tick, completion, old, new): %s, transfers %s, met with a different step %s",
           writes, [side.mic_cycles[tick] for tick, _c, _o, _v in writes], met)
    assert met, "no DELTA write met a transfer whose step the new value would change"
