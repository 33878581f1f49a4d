import random

import bf_regs as regs
import cocotb
from bf_link import Link
from cocotb.triggers import ClockCycles

from bf_env import (
    PASS_BOUND,
    BfEnv,
    figure,
    link_settings,
    local_time,
    load_beam,
    noise_pairs,
    from_list,
    quiet_read_state,
    seeded_pairs,
    tick_recip,
)
from bf_peer import (
    FRAME_TICKS,
    RemoteClock,
    ScriptedPeer,
    check,
    decode,
    reserved_bits,
    serial_diff,
    serial_newer,
    valid_field_zeros,
)

PERIOD = 260  # cycles a tick
LATENCY_TICKS = 12  # one-way, 0.75 ms at 16 kHz
BINAURAL_ADAPT = regs.MODE_BINAURAL | regs.SET_ADAPT | 4 << regs.SET_MU_SHIFT_SHIFT
UNMAPPED = (0x06C, 0x070, 0x07C, 0x0D0, 0x100, 0x7FC, 0xFFC)


async def start(dut, bound_cycles):
    env = BfEnv(dut)
    env.start(bound_cycles)
    await env.side.reset()
    env.side.apb_idle = (0, 4)
    return env


def attach_peer(env, seed, ppm=0.0, latency_ticks=LATENCY_TICKS, jitter=True, redundant=False, d=128,
                first_tick=0, offset=1000):
    """A scripted left ear paced at PERIOD (1 + ppm 1e-6) cycles, joined through a link model."""
    side = env.side
    clock = RemoteClock(env.cycle_now() + offset, PERIOD * (1 + ppm * 1e-6), tick_recip(PERIOD), first_tick)
    peer = ScriptedPeer(clock, random.Random(seed), side=1, d=d, redundant=redundant, seed=seed)
    peer.next_frame = (first_tick + FRAME_TICKS - 1) // FRAME_TICKS
    link = Link(seed, latency=latency_ticks * PERIOD, jitter=PERIOD if jitter else 0)
    env.connect_peer(peer, link, side)
    return peer, link


async def link_up(env, seed, ticks, redundant=False, delay=None, timeout=None, tick_count=None, **peer_args):
    """The instance as the right ear against a scripted peer, with a fixed beam, paced ticks and the link on."""
    side = env.side
    await load_beam(side)
    await link_settings(side, PERIOD, delay=delay, timeout=timeout, redundant=redundant, tick_count=tick_count)
    side.send(seeded_pairs(seed), ticks)
    side.pace(PERIOD)
    peer, link = attach_peer(env, seed, redundant=redundant, d=delay or 128,
                             first_tick=tick_count or 0, **peer_args)
    return peer, link


async def wait_locked(env, side, limit_ticks):
    await env.wait_until(lambda: side.board.model.link_state == 2 or side.ticks >= limit_ticks)
    assert side.board.model.link_state == 2, f"model not LOCKED after {side.ticks} ticks"
    return side.ticks


def check_tx_packets(side, expect_redundant=None, first_tick=0):
    """Independent checks of the packets sent: format, CRC, reserved bits, fields without their valid flag,
    one packet per frame in sequence, PREV_TX_TIME against the local time at the previous packet's first word,
    ECHO_RX_TIME against the local time at the first word of a received packet of that sequence number, and
    ECHO_SEQ older than a well-formed packet received before the first word, because the echo is never the
    newest accepted packet."""
    board = side.board
    previous = None
    recip = tick_recip(PERIOD)
    sent_times = {}
    rx_times = {}
    received = []  # (last cycle, seq) of the well-formed packets
    for _tag, words, first, last in side.rx_packets:
        rx_times.setdefault(words[0] >> 16, set()).add(local_time(side.mic_cycles, first, recip, first_tick))
        if not check(words):
            received.append((last, words[0] >> 16))
    for words, first, _offer in side.tx_packets:
        try:
            packet = decode(words)
        except ValueError as error:
            board.error(f"TX packet at cycle {first}: {error}")
            continue
        for wrong in valid_field_zeros(packet, words):
            board.error(f"TX packet {packet.seq} at cycle {first}: {wrong}")
        if reserved_bits(words):
            board.error(f"TX packet {packet.seq}: reserved bits set {reserved_bits(words)}")
        if expect_redundant is not None and (packet.redundant is not None) != expect_redundant:
            board.error(f"TX packet {packet.seq}: REDUNDANT {packet.redundant is not None}")
        if previous is not None and serial_diff(packet.seq, previous) < 1:
            board.error(f"TX packet {packet.seq} after {previous}")
        if packet.prev_valid and sent_times.get(packet.prev_seq) != packet.prev_tx_time:
            board.error(f"TX packet {packet.seq}: PREV_TX_TIME {packet.prev_tx_time:#010x} for packet "
                        f"{packet.prev_seq}, local time at its first word {sent_times.get(packet.prev_seq)}")
        if packet.echo_valid and packet.echo_rx_time not in rx_times.get(packet.echo_seq, ()):
            board.error(f"TX packet {packet.seq}: ECHO_RX_TIME {packet.echo_rx_time:#010x} matches no arrival of "
                        f"packet {packet.echo_seq}")
        if packet.echo_valid and not any(last < first and serial_newer(seq, packet.echo_seq) for last, seq in received):
            board.error(f"TX packet {packet.seq}: ECHO_SEQ {packet.echo_seq} with no newer packet received "
                        f"before cycle {first}")
        sent_times[packet.seq] = local_time(side.mic_cycles, first, recip, first_tick)
        previous = packet.seq


async def finish(env, side=None, checks=()):
    side = side or env.side
    await env.settle()
    await quiet_read_state(env, side)
    side.check_order()
    worst = side.check_pass()
    side.board.check_sent(side.tx_packets)
    figure(env.log, "pass: worst %s cycles from a transfer to its output beat (target %d)", worst, PASS_BOUND)
    env.log.info("%s: %d ticks, %d TX packets (%d compared), %d RX packets, reads %d exact and %d during a pass",
                 side.name, side.ticks, len(side.tx_packets), side.board.tx_checked, len(side.rx_packets),
                 side.board.exact_reads, side.board.loose_reads)
    env.log.info("model counters: %s", {k: v for k, v in side.board.model.counters.items() if v})
    for check in checks:
        check()
    env.finish()


# RESET AND REGISTERS
@cocotb.test()
async def reset_and_registers(dut):
    """Reset values of every register, unmapped reads, then every read-write register written with random
    values (PSTRB clear) and read back, all against the model."""
    env = await start(dut, bound_cycles=60_000)
    side = env.side
    side.apb_idle = (0, 3)
    for addr in range(0, 0xD0, 4):
        await side.read_err(addr)
    for addr in UNMAPPED:
        await side.read_err(addr)
    rng = env.rng
    for addr in sorted(regs.SETTINGS_REGS):
        if addr in (regs.CTRL, regs.COEF_ADDR):
            continue
        value = rng.getrandbits(32)
        if addr == regs.SETTINGS:
            value &= ~3
        await side.transfer(addr, True, value, strb=0)
        await side.read_err(addr)
    await side.read(regs.ID)
    assert await side.read(regs.ID) == regs.ID_VALUE
    await finish_quiet(env)


async def finish_quiet(env):
    await env.wait(PASS_BOUND)
    env.finish()


# PSLVERR
@cocotb.test()
async def pslverr_cases(dut):
    """Every refused access of the interface notes: each must end with PSLVERR and leave the register as it was."""
    env = await start(dut, bound_cycles=80_000)
    side = env.side
    refused = []

    async def expect(addr, data, write=True):
        data_read, err = await side.transfer(addr, write, data & 0xFFFFFFFF)
        refused.append((addr, write, err))
        assert err, f"{'write' if write else 'read'} {addr:#05x} = {data:#x} ended without PSLVERR"

    for addr in UNMAPPED:
        await expect(addr, 0x1234)
        await expect(addr, 0, write=False)
    for addr in (regs.ID, regs.STATUS, regs.ACTIVE, regs.EPOCHS, regs.THETA_INT, regs.EPSILON, regs.TICKS,
                 regs.RX_PACKETS, regs.SAT_OUTPUT):
        await expect(addr, 0xFFFFFFFF)
    await expect(regs.DELAY, 63)
    await expect(regs.DELAY, 0)
    await expect(regs.SETTINGS, 0x43)
    await side.read_err(regs.PROPOSE)  # write-only, but only unmapped reads are refused
    for coef_addr in (0x20, 0x3F, 0x80, 0xFF):
        assert not await side.write(regs.COEF_ADDR, coef_addr)
        await expect(regs.COEF_DATA, 0x1111)
        assert not await side.write(regs.COEF_ADDR, coef_addr)
        await expect(regs.COEF_DATA, 0, write=False)
    assert await side.read(regs.COEF_ADDR) == (0xFF + 1) & 0xFF

    await side.write(regs.CTRL, regs.CTRL_LINK_EN)
    await expect(regs.DELAY, 100)
    await expect(regs.TICK_COUNT, 5)
    await expect(regs.CTRL, regs.CTRL_LINK_EN | regs.CTRL_SIDE)
    await side.write(regs.CTRL, 0)
    await side.read(regs.DELAY)
    await side.read(regs.TICK_COUNT)
    await side.read(regs.CTRL)
    env.log.info("refused accesses: %d", len(refused))
    await finish_quiet(env)


# SIGNAL PATH WITHOUT THE LINK
@cocotb.test()
async def local_stream(dut):
    """Fixed beam, delay, mix and mode changes with the link off: the microphone stream stalls and bursts, the
    output is held back at random, the host changes modes and ETA, and no packet leaves."""
    ticks = 400
    env = await start(dut, bound_cycles=700_000)
    side = env.side
    side.apb_idle = (0, 20)
    await load_beam(side, [env.rng.randint(-0x6000, 0x6000) for _ in range(16)],
                    [env.rng.randint(-0x4000, 0x4000) for _ in range(16)])
    await side.write(regs.DELAY, 64)
    await side.write(regs.LEAD, 0)
    side.send(from_list(noise_pairs(env.rng, ticks, 16000)), ticks)
    plan = (("random", 0.3, 100), ("bursts", 0.6, 160), ("back_to_back", 0.2, 300), ("random", 0.0, ticks))
    settings = (regs.MODE_BYPASS | 0x40 << regs.SET_ETA_SHIFT | 0x40, 0x40 | 0xC0 << regs.SET_ETA_SHIFT,
                regs.MODE_BINAURAL | 0x40, 0x40)
    model = side.board.model
    for (mode, stall, until), value in zip(plan, settings):
        side.set_streams(mic=mode, out_stall=stall, max_run=12)
        await side.write(regs.SETTINGS, value)
        await env.wait_until(lambda: model.pending is None, step=16)
        assert not await side.write(regs.PROPOSE, 1), "PROPOSE refused with no pending"
        await env.wait_until(lambda: side.ticks >= min(until, ticks) or side.mic.finished())
        await side.read(regs.STATUS)
    assert not side.tx_packets, f"{len(side.tx_packets)} packets sent with LINK_EN clear"
    await finish(env)


# LINK BRING-UP AND TX PACKETS
@cocotb.test()
async def link_lock(dut):
    """The link against a scripted left ear with jitter: ACQUIRE, the snap and LOCKED, every TX word, theta,
    epsilon and the counters against the model, and the packets' format checked on their own."""
    ticks = 750
    env = await start(dut, bound_cycles=ticks * PERIOD + 200_000)
    side = env.side
    side.set_streams(out_stall=0.2, tx_stall=0.1, max_run=4)
    await link_up(env, 0x1A, ticks)
    locked = await wait_locked(env, side, ticks)
    figure(env.log, "one instance: LOCKED at tick %d against the scripted peer", locked)
    await quiet_read_state(env, side)
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False),))


# PROPOSAL AND APPLY
@cocotb.test()
async def proposal_apply(dut):
    """Once LOCKED, the host proposes binaural with adaptation and the instance applies it at its frame T; then
    the peer proposes local and the instance holds it and applies it at its read position's frame."""
    ticks = 1050
    env = await start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    peer, _link = await link_up(env, 0x2B, ticks)
    await wait_locked(env, side, 800)
    await side.write(regs.SETTINGS, BINAURAL_ADAPT)
    assert not await side.write(regs.PROPOSE, 1), "PROPOSE refused while LOCKED with no pending"
    await quiet_read_state(env, side)
    model = side.board.model
    assert model.pending is not None and model.pending.own
    peer.active_epoch, peer.active_settings = model.pending.epoch, model.pending.settings
    await env.wait_until(lambda: model.pending is None)
    await quiet_read_state(env, side)
    assert model.active[1] == BINAURAL_ADAPT, "own proposal not applied"
    status = await side.read(regs.IRQ_STATUS)
    assert status & regs.IRQ_APPLIED, "IRQ_STATUS.APPLIED not set by the apply"
    await side.write(regs.IRQ_STATUS, status)
    await side.read(regs.IRQ_STATUS)

    frame = (side.ticks >> 5) + 1
    peer.pending = ((model.active[0] & ~1) + 2 + 1, 0x40 | 0x20 << regs.SET_ETA_SHIFT, frame + 3)
    await env.wait_until(lambda: model.pending is not None or side.ticks > ticks - 100)
    await quiet_read_state(env, side)
    await env.wait_until(lambda: model.pending is None or side.ticks > ticks - 40)
    await quiet_read_state(env, side)
    peer.active_epoch, peer.active_settings = peer.pending[0], peer.pending[1]
    peer.pending = None
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False),))


# PEER ACTIVE TAKEN LATE, THEN AN EPOCH CONFLICT
@cocotb.test()
async def peer_epoch_conflict(dut):
    """Once the instance has left FRESH, the peer sends a newer active that it owns, which is applied at once
    and counted in LATE_APPLIES. The peer then sends the same epoch with other settings, which the instance
    takes at once as the non-owner and counts in EPOCH_CONFLICTS, and it stays out of FRESH."""
    ticks = 420
    env = await start(dut, bound_cycles=ticks * PERIOD + 200_000)
    side = env.side
    model = side.board.model
    peer, _link = await link_up(env, 0x8A, ticks)

    # out of FRESH from the peer's reset active
    await env.wait_until(lambda: not model.fresh or side.ticks >= 150)
    assert not model.fresh, f"model still FRESH after {side.ticks} ticks"
    status = await quiet_read_state(env, side)
    assert not status & regs.STATUS_FRESH, f"STATUS {status:#x} with FRESH after a non-fresh peer packet"
    await side.write(regs.IRQ_STATUS, await side.read(regs.IRQ_STATUS))

    # newer peer active
    peer.active_epoch, peer.active_settings = (1 << 1) | 1, BINAURAL_ADAPT
    await env.wait_until(lambda: model.counters["LATE_APPLIES"] or side.ticks >= 280)
    assert model.active == (peer.active_epoch, peer.active_settings), "model did not take the newer peer active"
    status = await quiet_read_state(env, side)
    late_cycle = env.cycle_now()
    assert not status & regs.STATUS_FRESH, f"STATUS {status:#x} with FRESH after a late apply"
    assert await side.read(regs.LATE_APPLIES) == 1, "LATE_APPLIES not 1 after the newer peer active"
    assert await side.read(regs.EPOCH_CONFLICTS) == 0, "EPOCH_CONFLICTS counted on a newer peer active"
    irq = await side.read(regs.IRQ_STATUS)
    assert irq & regs.IRQ_APPLIED, "IRQ_STATUS.APPLIED not set by the late apply"
    await side.write(regs.IRQ_STATUS, irq)

    # same epoch, other settings
    peer.active_settings = 0x40 | 0x20 << regs.SET_ETA_SHIFT
    await env.wait_until(lambda: model.counters["EPOCH_CONFLICTS"] or side.ticks >= 380)
    assert model.active == (peer.active_epoch, peer.active_settings), "model did not take the owner's settings"
    status = await quiet_read_state(env, side)
    assert not status & regs.STATUS_FRESH, f"STATUS {status:#x} with FRESH after an epoch conflict"
    assert await side.read(regs.EPOCH_CONFLICTS) == 1, "EPOCH_CONFLICTS not 1 after the conflicting peer active"
    assert await side.read(regs.LATE_APPLIES) == 1, "LATE_APPLIES counted on an epoch conflict"
    assert await side.read(regs.IRQ_STATUS) & regs.IRQ_APPLIED, "IRQ_STATUS.APPLIED not set by the conflict"

    def fresh_after_late_apply():
        for words, first, _offer in side.tx_packets:
            if first >= late_cycle and not check(words) and decode(words).fresh:
                side.board.error(f"TX packet {words[0] >> 16} at cycle {first}: FRESH after the late apply")

    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False), fresh_after_late_apply))


# RX CLASSIFICATION
@cocotb.test()
async def rx_classification(dut):
    """Duplicates, reordering, a gap, a late packet, bad CRC, short and long packets, a bad version and packets
    sent back to back with gaps between words, once LOCKED and binaural with adaptation, so the lost frames
    without a redundant copy are concealed: every counter against the model."""
    ticks = 1250
    env = await start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    side.set_streams(word_gap=0.1)
    peer, link = await link_up(env, 0x3C, ticks)
    await wait_locked(env, side, 850)
    await side.write(regs.SETTINGS, BINAURAL_ADAPT)
    await side.write(regs.PROPOSE, 1)
    base = side.ticks // FRAME_TICKS + 2
    link.duplicate(base, after=2 * PERIOD)
    link.duplicate(base + 1, after=0)
    link.reorder(base + 3)
    link.drop(base + 5)
    link.delay(base + 7, 220 * PERIOD)  # past the window: late
    for offset, kind in ((8, "crc"), (9, "short"), (10, "long"), (11, "version"), (12, "bit")):
        peer.corruptions[base + offset] = kind
    link.drop(base + 13)
    link.drop(base + 14)
    link.duplicate(base + 15, after=3 * FRAME_TICKS * PERIOD)  # behind the read position by then
    await env.wait_until(lambda: side.ticks >= ticks - 20)
    link.flush()
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False),))
    counters = side.board.model.counters
    for name in ("RX_DUPLICATE", "RX_REORDERED", "RX_LOST_FRAMES", "RX_LATE", "RX_BAD_CRC", "RX_BAD_LENGTH",
                 "RX_BAD_VERSION", "CONCEALED"):
        assert counters[name] > 0, f"the run never reached {name}"


# LOSS WITH AND WITHOUT REDUNDANCY
@cocotb.test()
async def loss(dut):
    """Binaural with adaptation and REDUNDANT set, one lost packet and then two in a row: the redundant copy
    refills what it can, against the model. Loss without the copy runs in rx_classification."""
    redundant = True
    ticks = 1150
    env = await start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    peer, link = await link_up(env, 0x4D, ticks, redundant=redundant)
    await wait_locked(env, side, 800)
    await side.write(regs.SETTINGS, BINAURAL_ADAPT)
    await side.write(regs.PROPOSE, 1)
    frame = side.ticks // FRAME_TICKS + 8
    link.drop(frame)
    link.drop(frame + 5)
    link.drop(frame + 6)
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=redundant),))
    counters = side.board.model.counters
    env.log.info("concealed %d ticks, refilled %d packets", counters["CONCEALED"], counters["RX_REFILLED"])
    assert counters["RX_REFILLED"] > 0, "no redundant copy refilled a slot"


# RESET IN MID-TRAFFIC
@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset while ticks, packets and host accesses are in flight, with a read set up in the first cycle after
    reset that waits over the clear walk, then the link comes up again."""
    env = await start(dut, bound_cycles=1_300_000)
    side = env.side
    peer, _link = await link_up(env, 0x5E, 2000)
    await env.wait_until(lambda: side.ticks >= 250)
    await ClockCycles(env.clk, env.rng.randint(0, PERIOD))
    first = {}

    def during():
        async def access():
            first["result"] = await side.transfer(regs.STATUS, False, aligned=True)
            first["cycle"] = env.cycle_now()

        first["task"] = cocotb.start_soon(access())

    await side.reset(during=during)
    await first["task"]
    data, err = first["result"]
    assert not err and data & ~regs.STATUS_BUSY == regs.STATUS_RESET, f"STATUS {data:#x} after the walk"
    assert first["cycle"] - side.walk_end <= 2, "access set up in reset not served at the walk's end"
    await link_settings(side, PERIOD)
    await load_beam(side)
    side.send(seeded_pairs(0x5E), 300)
    side.pace(PERIOD)
    await finish(env)


# THE FIRST CYCLES AFTER THE WALK
@cocotb.test()
@cocotb.parametrize(access=("none", "status", "coef"))
async def walk_end(dut, access):
    """Microphone pairs offered back to back from the release of reset, and an APB access (none, a STATUS read
    or a COEF_DATA write of h_f[0]) set up in the first cycle after reset: the access waits over the clear walk,
    a waiting COEF_DATA write goes ahead of the first tick, and the first outputs use it."""
    ticks = 40
    env = BfEnv(dut)
    env.start(bound_cycles=100_000)
    side = env.side
    done = {}

    def during():
        if access == "none":
            return

        async def setup():
            addr, write, data = (regs.STATUS, False, 0) if access == "status" else (regs.COEF_DATA, True, 0x4000)
            done["result"] = await side.transfer(addr, write, data, aligned=True)
            done["cycle"] = env.cycle_now()

        done["task"] = cocotb.start_soon(setup())

    await side.reset(during=during, early=(from_list(noise_pairs(env.rng, ticks, 12000)), ticks),
                     coef_first=access == "coef")
    await env.wait_until(lambda: side.ticks > 0, step=1)
    if "task" in done:
        await done["task"]
        _data, err = done["result"]
        assert not err, f"PSLVERR on the {access} access set up in reset"
        assert done["cycle"] >= side.walk_end, "an access set up in reset ended before the clear walk"
        first_tick = side.mic_cycles[0] if side.mic_cycles else None
        env.log.info("%s access served at cycle %d, walk end %d, first tick %s", access, done["cycle"],
                     side.walk_end, first_tick)
        if access == "coef":
            assert first_tick is not None and done["cycle"] < first_tick, "the waiting COEF_DATA write did not go first"
    else:
        assert side.mic_cycles and side.mic_cycles[0] == side.walk_end, "the transfer offered at the walk's end waited"
    await finish(env)


# DELAY AT ITS LIMITS
@cocotb.test()
@cocotb.parametrize(delay=(64, 255))
async def delay_limits(dut, delay):
    """D at 64 and 255 through the link and binaural output."""
    ticks = 950
    env = await start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    await link_up(env, 0x60 + delay, ticks, delay=delay, latency_ticks=8 if delay == 64 else 40)
    await wait_locked(env, side, 850)
    await side.write(regs.SETTINGS, BINAURAL_ADAPT)
    await side.write(regs.PROPOSE, 1)
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False),))


# TICK COUNT AND SEQUENCE WRAP
@cocotb.test()
async def tick_count_wrap(dut):
    """TICK_COUNT written near 2^24 on both ears, so the tick index and the sequence number wrap while the link
    runs."""
    ticks = 750
    start_count = (1 << 24) - 400
    env = await start(dut, bound_cycles=ticks * PERIOD + 300_000)
    side = env.side
    await link_up(env, 0x7F, ticks, tick_count=start_count)
    await wait_locked(env, side, ticks)
    await finish(env, checks=(lambda: check_tx_packets(side, expect_redundant=False, first_tick=start_count),))
    assert side.board.model.read(regs.TICK_COUNT) < start_count, "TICK_COUNT did not wrap"
