import stimulus
from mask_accuracy import MAX_TARGET_DB, RMS_TARGET_DB, FloatReference, frame_error
from ram_access import kv_line_of, slot_words, word_bit
from top_env import start_env, write_figures

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
FADE_FRAMES = 7  # network frames after a load whose masks are still limited by the fade-in
RECOVERY_FRAMES = 128
WARM_FRAMES = 20  # the first page of every layer is closed after frame 16
AFTER_FRAMES = RECOVERY_FRAMES + 4  # frames 128 to 131 after the error must all be within target
HANDLED_FRAMES = 4  # frames sent one at a time while the host watches the interrupt
FIRST_SEQ = 0x5000
COUNTERS = ["EvCrcFail", "EvDeadline", "EvKvUe", "EvKvRetire", "EvWUe"]


async def run_case(dut, name, inject, after_frame=None):
    """tones_a with weights a: one error after WARM_FRAMES frames, then AFTER_FRAMES frames, each
    measured against float32 and checked bit-exactly against the model.

    inject(env) returns the model options of the first frame after the error (or None), and
    after_frame(env, index) runs after each frame sent one at a time, ahead of the host's
    reaction to the interrupt."""
    frames = stimulus.features("tones_a")[: WARM_FRAMES + AFTER_FRAMES]
    assert len(frames) == WARM_FRAMES + AFTER_FRAMES, f"feature set holds only {len(frames)} frames"
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=4 * LOAD_CYCLES + (len(frames) + 8) * FRAME_CYCLES)
    reference = FloatReference(image)
    bypass_irq = env.field("IRQ", "BYPASS")
    await env.write("IRQ_ENABLE", bypass_irq)
    await env.load(image, expect_ok=True)
    await env.write("IRQ_STATUS", bypass_irq)  # a load start enters bypass too
    per_frame = {}
    order = []

    def measure(mask, prediction):
        order.append(mask.seq)
        per_frame[mask.index] = frame_error(mask, reference.frame(mask.seq, frames[mask.index]))

    env.board.listeners.append(measure)
    reloads = 0

    async def interrupt():
        # irq_o follows IRQ_STATUS from its flops, so it is sampled two edges after the last write
        await env.cycles(2)
        return int(dut.irq_o.value)

    async def host_reload():
        nonlocal reloads
        await env.wait_frame_quiet()
        await env.load(image, expect_ok=True)
        await env.write("IRQ_STATUS", bypass_irq)
        reloads += 1

    # warm-up, streamed
    env.board.detach()
    for index in range(WARM_FRAMES):
        env.send_frame(FIRST_SEQ + index, frames[index])
    await env.wait_frame_quiet()
    env.board.attach()
    options = await inject(env)

    # frame by frame while the host watches the interrupt
    index = WARM_FRAMES
    while index < WARM_FRAMES + HANDLED_FRAMES:
        if await interrupt():
            await host_reload()
        if index == WARM_FRAMES and options:
            env.send_frame(FIRST_SEQ + index, frames[index], variants=options)
        else:
            env.send_frame(FIRST_SEQ + index, frames[index])
        index += 1
        await env.wait_idle()
        if after_frame is not None:
            await after_frame(env, index - 1)
        if await interrupt():
            await host_reload()

    # the rest, streamed
    await env.wait_frame_quiet()
    env.board.detach()
    for position in range(index, len(frames)):
        env.send_frame(FIRST_SEQ + position, frames[position])
    await env.wait_frame_quiet()
    env.check()
    env.board.attach()
    seen, differences = await env.compare_counters(COUNTERS)

    masks = len(env.sink.masks)
    assert masks == len(frames), f"{masks} masks for {len(frames)} frames"
    expected_order = [(FIRST_SEQ + position) & 0xFFFF for position in range(len(frames))]
    assert order == expected_order, "masks out of frame order"
    assert sorted(per_frame) == list(range(len(frames))), "a frame has no measured mask"
    per_frame = [per_frame[index] for index in range(len(frames))]
    bad = [index for index, (rms, worst) in enumerate(per_frame)
           if index >= FADE_FRAMES and (rms > RMS_TARGET_DB or worst > MAX_TARGET_DB)]
    before = [index for index in bad if index < WARM_FRAMES]
    last_bad = max(bad) if bad else None
    frames_to_return = 0 if last_bad is None or last_bad < WARM_FRAMES else last_bad - WARM_FRAMES + 1
    after = per_frame[WARM_FRAMES:]
    settled = per_frame[WARM_FRAMES + frames_to_return :]
    tail = per_frame[WARM_FRAMES + RECOVERY_FRAMES :]
    figures = {"injected_at_frame": WARM_FRAMES, "frames_after": AFTER_FRAMES,
               "first_frame_back": frames_to_return, "target_frames": RECOVERY_FRAMES, "reloads": reloads,
               "frames_out_of_target_before": len(before),
               "frames_out_of_target_after": len([index for index in bad if index >= WARM_FRAMES]),
               "worst_frame_rms_db_after": round(max(p[0] for p in after), 4),
               "worst_band_db_after": round(max(p[1] for p in after), 4),
               "worst_frame_rms_db_from_return": round(max(p[0] for p in settled), 4) if settled else None,
               "worst_band_db_from_return": round(max(p[1] for p in settled), 4) if settled else None,
               "worst_frame_rms_db_from_128": round(max(p[0] for p in tail), 4),
               "worst_band_db_from_128": round(max(p[1] for p in tail), 4),
               "events": {name: seen[name] for name in COUNTERS}}
    env.log.info("recovery %s: %s", name, figures)
    write_figures(f"recovery_{name}", figures)
    assert not differences, f"event counters differ (seen, model): {differences}"
    assert not before, f"frames {before} out of target before the error"
    assert frames_to_return <= RECOVERY_FRAMES, f"{frames_to_return} frames to return, target {RECOVERY_FRAMES}"
    return figures


def kv_injector(layer, half, head, pick, word_index, bits=(7, 41)):
    """A double-bit error in one word of a valid slot of the oldest closed page of a layer."""

    async def inject(env):
        entry = env.board.engine.kv.tables[layer].closed[0]
        slot = [s for s in range(16) if entry.mask >> s & 1][pick]
        word = slot_words(slot)[word_index]
        env.inject_kv(half, entry.page, kv_line_of(head, slot), [word_bit(word, bit) for bit in bits])
        return None

    return inject


def weight_injector(line, word, bits=(11, 50)):
    """A double-bit error in one word of a weight line."""

    async def inject(env):
        env.inject_weight(line, [word_bit(word, bit) for bit in bits])
        return None

    return inject
