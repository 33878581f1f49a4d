import cocotb

import stimulus
from mask_accuracy import MAX_TARGET_DB, RMS_TARGET_DB, FloatReference, frame_error, mask_db, set_error
from ram_access import kv_line_of, slot_words, word_bit
from top_env import start_env, write_figures

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
FADE_FRAMES = 7  # network frames after a load whose masks are still limited by the fade-in
RECOVERY_FRAMES = 128
INJECT_AT = 24
AFTER = RECOVERY_FRAMES + 4
ACCURACY_FRAMES = 160


@cocotb.test()
async def accuracy(dut):
    """Tone-and-noise set b with weights b: RMS and largest band error against float32.

    The first 160 frames are run, which fill the window; set a is measured in full by the main test."""
    frames = stimulus.features("tones_b")[:ACCURACY_FRAMES]
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + (len(frames) + 4) * FRAME_CYCLES)
    reference = FloatReference(image)
    await env.load(image, expect_ok=True)
    errors = []

    def measure(mask, prediction):
        index = mask.index
        reference_db = reference.frame(prediction_seq[index], frames[index])
        if index >= FADE_FRAMES:
            errors.append(mask_db(mask) - reference_db)

    prediction_seq = [(0x4000 + index) & 0xFFFF for index in range(len(frames))]
    env.board.listeners.append(measure)
    env.board.detach()
    for index, feat in enumerate(frames):
        env.send_frame(prediction_seq[index], feat)
    await env.wait_idle()
    env.check()
    rms, worst = set_error(errors)
    figures = {"set": "tones_b", "frames": len(errors), "rms_db": round(rms, 4), "max_db": round(worst, 4),
               "rms_target_db": RMS_TARGET_DB, "max_target_db": MAX_TARGET_DB}
    env.log.info("accuracy: %s", figures)
    write_figures("accuracy", figures)
    assert rms <= RMS_TARGET_DB and worst <= MAX_TARGET_DB, f"mask error {rms:.3f} dB RMS, {worst:.3f} dB max"


async def recovery_run(dut, name, inject):
    """Run tones_a with weights a, inject one error before frame INJECT_AT, and measure every frame."""
    frames = stimulus.features("tones_a")[: INJECT_AT + AFTER]
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + (len(frames) + 8) * FRAME_CYCLES)
    reference = FloatReference(image)
    bypass_irq = env.field("IRQ", "BYPASS")
    await env.write("IRQ_ENABLE", bypass_irq)
    await env.load(image, expect_ok=True)
    await env.write("IRQ_STATUS", bypass_irq)  # a load start enters bypass too
    per_frame = {}

    def measure(mask, prediction):
        per_frame[mask.index] = frame_error(mask, reference.frame(mask.seq, frames[mask.index]))

    env.board.listeners.append(measure)
    first_seq = 0x5000
    reloads = 0

    # warm-up, streamed
    env.board.detach()
    for index in range(INJECT_AT):
        env.send_frame(first_seq + index, frames[index])
    await env.wait_frame_quiet()
    env.board.attach()
    await inject(env)

    # frame by frame until the error has been handled
    index = INJECT_AT
    while index < INJECT_AT + 4:
        env.send_frame(first_seq + index, frames[index])
        index += 1
        await env.wait_idle()
        if int(dut.irq_o.value):
            # the host reloads on the interrupt; frames come every 2 ms, so the reload ends before the next
            await env.wait_frame_quiet()
            await env.load(image, expect_ok=True)
            await env.write("IRQ_STATUS", bypass_irq)
            reloads += 1

    # the rest, streamed
    await env.wait_frame_quiet()
    env.board.detach()
    for position in range(index, len(frames)):
        env.send_frame(first_seq + position, frames[position])
    await env.wait_frame_quiet()
    env.check()

    assert sorted(per_frame) == list(range(len(frames))), "a frame has no measured mask"
    per_frame = [per_frame[index] for index in range(len(frames))]
    bad = [index for index, (rms, worst) in enumerate(per_frame)
           if index >= FADE_FRAMES and (rms > RMS_TARGET_DB or worst > MAX_TARGET_DB)]
    before = [index for index in bad if index < INJECT_AT]
    last_bad = max(bad) if bad else None
    frames_to_return = 0 if last_bad is None or last_bad < INJECT_AT else last_bad - INJECT_AT + 1
    after = per_frame[INJECT_AT + RECOVERY_FRAMES :]
    figures = {"injected_at_frame": INJECT_AT, "frames_after": AFTER, "frames_to_return": frames_to_return,
               "target_frames": RECOVERY_FRAMES, "reloads": reloads, "frames_out_of_target_before": len(before),
               "worst_frame_rms_db_after_128": round(max(p[0] for p in after), 4),
               "worst_band_db_after_128": round(max(p[1] for p in after), 4)}
    env.log.info("recovery %s: %s", name, figures)
    write_figures(f"recovery_{name}", figures)
    assert not before, f"frames {before} out of target before the error"
    assert frames_to_return <= RECOVERY_FRAMES, f"{frames_to_return} frames to return, target {RECOVERY_FRAMES}"
    return figures


@cocotb.test()
async def recovery_kv(dut):
    """A double-bit error in a closed K page of layer 0 costs one slot until it ages out."""

    async def inject(env):
        entry = env.board.engine.kv.tables[0].closed[0]
        slot = [s for s in range(16) if entry.mask >> s & 1][2]
        line = kv_line_of(1, slot)
        word = slot_words(slot)[0]
        env.inject_kv("k", entry.page, line, [word_bit(word, 3), word_bit(word, 30)])

    await recovery_run(dut, "kv", inject)


@cocotb.test()
async def recovery_weight(dut):
    """A double-bit error in a weight line aborts a frame; the host reloads on the interrupt."""
    line = 128 + 1 * 1028 + 516 + 9  # a row of W1 in layer 1

    async def inject(env):
        env.inject_weight(line, [word_bit(2, 11), word_bit(2, 50)])

    figures = await recovery_run(dut, "weight", inject)
    assert figures["reloads"] == 1, f"{figures['reloads']} reloads on the bypass interrupt, expected 1"
