import cocotb

import stimulus
from mask_accuracy import MAX_TARGET_DB, RMS_TARGET_DB, FloatReference, frame_error, mask_db, set_error
from axis import padded_features
from top_env import LOAD_BASE, start_env, write_figures

FRAME_CYCLES = 13_000  # bound per frame for the test watchdogs, above the 11,500-cycle budget
LOAD_CYCLES = 40_000
LATENCY_TARGET = 18_000
UTILIZATION_TARGET = 0.80
FULL_WINDOW = 112  # frames besides the own slot when the window holds seven closed pages
FADE_FRAMES = 7  # network frames after a load whose masks are still limited by the fade-in


def float_check(env, reference, sent, checked):
    """Compare chosen masks with float32; sent maps a mask index to the features the engine saw."""
    results = {}

    def measure(mask, prediction):
        reference_db = reference.frame(mask.seq, sent[mask.index])
        if mask.index in checked:
            results[mask.index] = frame_error(mask, reference_db)

    env.board.listeners.append(measure)
    return results


@cocotb.test()
async def smoke(dut):
    """Weights through AXI with a good CRC, then a few frames, bit-exact."""
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 8 * FRAME_CYCLES)
    assert await env.read("ID") == env.regs.get("LNTL_ID_VALUE")
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    for index, feat in enumerate(stimulus.features("tones_a")[:6]):
        env.send_frame(0x100 + index, feat)
    await env.wait_idle()
    env.check()


@cocotb.test()
async def load_across_4k(dut):
    """A load from an address 32 bytes below a 4 KiB boundary, with a slow and stalling memory."""
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 6 * FRAME_CYCLES)
    env.memory.latency = 30
    env.memory.ar_ready_probability = 0.3
    env.memory.r_gap_probability = 0.3
    await env.load(stimulus.weights_image("b"), base=LOAD_BASE + 0x1000 - 32, expect_ok=True)
    assert all(burst.addr % 4096 + 8 * (burst.len + 1) <= 4096 for burst in env.memory.bursts)
    for index, feat in enumerate(stimulus.features("tones_b")[:3]):
        env.send_frame(0x0700 + index, feat)
    await env.wait_idle()
    env.check()


async def measure_frame(env, seq, feat):
    """Send one frame to an idle engine; returns (latency, busy delta, phase delta, window length)."""
    await env.wait_idle()
    busy_before = await env.read("MAC_BUSY")
    phase_before = await env.read("PHASE_CYCLES")
    item = env.send_frame(seq, feat)
    await env.wait_idle()
    mask, prediction = env.board.history[-1]
    latency = mask.cycle - item.last_cycle
    busy = (await env.read("MAC_BUSY")) - busy_before
    phase = (await env.read("PHASE_CYCLES")) - phase_before
    lat_last = await env.read("LAT_LAST")
    window = prediction.window
    shortest = min(len(window[layer][head]) for layer in range(4) for head in range(4)) if window else 0
    env.log.info(
        "seq %#06x: latency %d cycles (LAT_LAST %d), MAC busy %d of %d phase cycles, window %d frames",
        seq, latency, lat_last, busy, phase, shortest,
    )
    return latency, busy, phase, shortest


@cocotb.test()
async def main(dut):
    """300 frames through the window filling, page boundaries, the sequence wrap and a full window."""
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + (len(frames) + 40) * FRAME_CYCLES)
    env.memory.latency = 12
    env.memory.ar_ready_probability = 0.6
    env.memory.r_gap_probability = 0.1
    image = stimulus.weights_image("a")
    await env.load(image, expect_ok=True)
    reference = FloatReference(image)
    errors = []

    sent = list(frames) + list(frames[:2])

    def measure(mask, prediction):
        reference_db = reference.frame(mask.seq, sent[mask.index])
        if FADE_FRAMES <= mask.index < len(frames):
            errors.append(mask_db(mask) - reference_db)

    env.board.listeners.append(measure)
    env.board.detach()

    # the 16-bit sequence number wraps once the window is full, and the last frame sits in slot 15
    first_seq = 0x10000 - 140
    measured = []
    for index, feat in enumerate(frames):
        seq = (first_seq + index) & 0xFFFF
        # slot 15 gives the longest window (127 frames besides the own slot)
        if index >= 136 and (seq % 16 == 15 or index % 48 == 0):
            measured.append(await measure_frame(env, seq, feat))
        else:
            env.send_frame(seq, feat)

    # a gap of 127 after slot 15 with a full window: the largest begin
    seq = (first_seq + len(frames) + 127) & 0xFFFF
    for feat in sent[len(frames):]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_idle()
    env.check()

    full = [entry for entry in measured if entry[3] >= FULL_WINDOW]
    assert full, "no measured frame had a full window"
    worst = max(entry[0] for entry in full)
    utilization = min(entry[1] / entry[2] for entry in full if entry[2])
    lat_worst = await env.read("LAT_WORST")
    rms, worst_db = set_error(errors)
    figures = {
        "frames": len(frames),
        "measured_frames": len(full),
        "latency_worst_cycles": worst,
        "latency_target_cycles": LATENCY_TARGET,
        "lat_worst_register": lat_worst,
        "lane_utilization_lowest": round(utilization, 4),
        "lane_utilization_target": UTILIZATION_TARGET,
        "mask_rms_db": round(rms, 4),
        "mask_max_db": round(worst_db, 4),
    }
    env.log.info("figures: %s", figures)
    write_figures("main", figures)
    assert worst <= LATENCY_TARGET, f"latency {worst} cycles above {LATENCY_TARGET}"
    assert utilization >= UTILIZATION_TARGET, f"lane utilization {utilization:.3f} below {UTILIZATION_TARGET}"
    assert rms <= RMS_TARGET_DB and worst_db <= MAX_TARGET_DB, f"mask error {rms:.3f} dB RMS, {worst_db:.3f} dB max"


@cocotb.test()
async def backpressure(dut):
    """Random mask backpressure and feature gaps, with long holds across and inside a mask."""
    frames = stimulus.features("tones_b")[:24]
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 200_000 + len(frames) * FRAME_CYCLES, stall_cycles=120_000)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    env.board.detach()
    env.source.gap_probability = 0.3
    env.sink.ready_probability = 0.5
    env.sink.hold_after_beats(3 * 4, 40_000)  # on a frame boundary
    for index, feat in enumerate(frames[:12]):
        env.send_frame(0x2000 + index, feat)
    await env.wait_masks(count=8)
    env.sink.hold_after_beats(env.sink.beat_count + 6, 30_000)  # inside a mask
    for index, feat in enumerate(frames[12:]):
        env.send_frame(0x2000 + 12 + index, feat)
    await env.wait_idle()
    env.check()


@cocotb.test()
async def silent_and_short(dut):
    """A silent (all-zero) frame, a short frame with an early TLAST and one cut without TLAST."""
    frames = stimulus.features("tones_a")[:20]
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 30 * FRAME_CYCLES)
    image = stimulus.weights_image("a")
    await env.load(image, expect_ok=True)
    sent = list(frames[:10]) + [
        stimulus.silent_frame(),
        padded_features(frames[10], "early", 2),
        padded_features(frames[11], "cut", 3),
    ] + list(frames[12:])
    results = float_check(env, FloatReference(image), sent, checked={10, 11, 12})
    env.board.detach()
    seq = 0x0300
    for feat in frames[:10]:
        env.send_frame(seq, feat)
        seq += 1
    env.send_frame(seq, stimulus.silent_frame())
    seq += 1
    env.send_frame(seq, frames[10], shape="early", count=2)
    seq += 1
    env.send_frame(seq, frames[11], shape="cut", count=3)
    seq += 1
    for feat in frames[12:]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_idle()
    env.check()
    seen, differences = await env.compare_counters(["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    assert not differences, f"event counters (seen, model): {differences}"
    env.log.info("silent, short and cut frames against float32 (RMS, max dB): %s", results)
    assert all(worst <= MAX_TARGET_DB for _, worst in results.values()), f"band error above 2 dB: {results}"


@cocotb.test()
async def stationary_tone(dut):
    """A steady tone: identical keys over the whole window."""
    frames = stimulus.features("steady")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + (len(frames) + 4) * FRAME_CYCLES)
    image = stimulus.weights_image("b")
    await env.load(image, expect_ok=True)
    results = float_check(env, FloatReference(image), frames, checked=set(range(FADE_FRAMES, len(frames))))
    env.board.detach()
    for index, feat in enumerate(frames):
        env.send_frame(0x0500 + index, feat)
    await env.wait_idle()
    env.check()
    rms = max(value[0] for value in results.values())
    worst = max(value[1] for value in results.values())
    env.log.info("steady tone against float32: worst frame %.3f dB RMS, %.3f dB max", rms, worst)
    assert worst <= MAX_TARGET_DB, f"band error {worst:.3f} dB above {MAX_TARGET_DB}"
