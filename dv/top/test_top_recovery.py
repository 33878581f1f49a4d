import cocotb

import stimulus
from mask_accuracy import MAX_TARGET_DB, RMS_TARGET_DB, FloatReference, frame_error
from ram_access import kv_line_of, slot_words, word_bit
from test_top_accuracy import FADE_FRAMES, FRAME_CYCLES, LOAD_CYCLES, RECOVERY_FRAMES
from top_env import image_crc, start_env, write_figures

WARM_FRAMES = 20  # the first page of every layer is closed after frame 16
# Frames measured after the error. Every case is back within target well inside this span (see the
# figures), and the span is kept short so that the module stays within its simulation budget.
AFTER_FRAMES = 100
HANDLED_FRAMES = 4  # frames sent one at a time while the host watches the interrupt
FIRST_SEQ = 0x5000
DEADLINE_SHORT = 64
COUNTERS = ["EvCrcFail", "EvDeadline", "EvKvUe", "EvKvRetire", "EvWUe"]


async def run_case(dut, name, inject, after_frame=None):
    """tones_a with weights a: one error after WARM_FRAMES frames, every frame measured.

    inject(env) returns the model options of the first frame after the error (or None), and
    after_frame(env, index) runs after each frame sent one at a time, ahead of the host's
    reaction to the interrupt."""
    frames = stimulus.features("tones_a")[: WARM_FRAMES + AFTER_FRAMES]
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=4 * LOAD_CYCLES + (len(frames) + 8) * FRAME_CYCLES)
    reference = FloatReference(image)
    bypass_irq = env.field("IRQ", "BYPASS")
    await env.write("IRQ_ENABLE", bypass_irq)
    await env.load(image, expect_ok=True)
    await env.write("IRQ_STATUS", bypass_irq)  # a load start enters bypass too
    per_frame = {}

    def measure(mask, prediction):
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
    assert sorted(per_frame) == list(range(len(frames))), "a frame has no measured mask"
    per_frame = [per_frame[index] for index in range(len(frames))]
    bad = [index for index, (rms, worst) in enumerate(per_frame)
           if index >= FADE_FRAMES and (rms > RMS_TARGET_DB or worst > MAX_TARGET_DB)]
    before = [index for index in bad if index < WARM_FRAMES]
    last_bad = max(bad) if bad else None
    frames_to_return = 0 if last_bad is None or last_bad < WARM_FRAMES else last_bad - WARM_FRAMES + 1
    after = per_frame[WARM_FRAMES:]
    settled = per_frame[WARM_FRAMES + frames_to_return :]
    figures = {"injected_at_frame": WARM_FRAMES, "frames_after": AFTER_FRAMES, "frames_to_return": frames_to_return,
               "target_frames": RECOVERY_FRAMES, "reloads": reloads, "frames_out_of_target_before": len(before),
               "worst_frame_rms_db_after": round(max(p[0] for p in after), 4),
               "worst_band_db_after": round(max(p[1] for p in after), 4),
               "frames_within_target_after_return": len(settled),
               "worst_frame_rms_db_after_return": round(max(p[0] for p in settled), 4) if settled else None,
               "worst_band_db_after_return": round(max(p[1] for p in settled), 4) if settled else None,
               "events": {name: seen[name] for name in COUNTERS}}
    env.log.info("recovery %s: %s", name, figures)
    write_figures(f"recovery_{name}", figures)
    assert not differences, f"event counters differ (seen, model): {differences}"
    assert not before, f"frames {before} out of target before the error"
    assert frames_to_return <= RECOVERY_FRAMES, f"{frames_to_return} frames to return, target {RECOVERY_FRAMES}"
    assert len(settled) >= AFTER_FRAMES // 2, f"only {len(settled)} frames measured after the return"
    return figures


def kv_injector(layer, half, head, pick, word_index):
    """A double-bit error in one word of a valid slot of the oldest closed page of a layer."""

    async def inject(env):
        entry = env.board.engine.kv.tables[layer].closed[0]
        slot = [s for s in range(16) if entry.mask >> s & 1][pick]
        word = slot_words(slot)[word_index]
        env.inject_kv(half, entry.page, kv_line_of(head, slot), [word_bit(word, 7), word_bit(word, 41)])
        return None

    return inject


@cocotb.test()
async def recovery_crc(dut):
    """A reload whose CRC does not match leaves the block in bypass; the host reloads with the right CRC."""
    image = stimulus.weights_image("a")

    async def inject(env):
        await env.load(image, crc=image_crc(image) ^ 0x0000_0100, expect_ok=False)
        assert int(dut.irq_o.value), "no interrupt after a load with a CRC mismatch"
        return None

    figures = await run_case(dut, "crc", inject)
    assert figures["reloads"] == 1, f"{figures['reloads']} reloads on the bypass interrupt, expected 1"


@cocotb.test()
async def recovery_deadline(dut):
    """The deadline set short for one frame aborts it; it is restored and the host reloads on the interrupt."""
    restored = []

    async def inject(env):
        await env.set_deadline(DEADLINE_SHORT)
        # the passes run before the expiry depend on timing, so every count is a model branch
        return [{"abort": True, "passes": passes} for passes in range(5)]

    async def after_frame(env, index):
        if not restored:
            assert env.board.history[-1][0].fallback, "the frame with the short deadline was not aborted"
            await env.set_deadline(env.regs.get("LNTL_DEADLINE_RESET"))
            restored.append(index)

    figures = await run_case(dut, "deadline", inject, after_frame)
    assert figures["reloads"] == 1, f"{figures['reloads']} reloads on the bypass interrupt, expected 1"


@cocotb.test()
async def recovery_kv_middle(dut):
    """Double-bit error in a V word of a closed page of layer 2 (head 2)."""
    figures = await run_case(dut, "kv_layer2", kv_injector(2, "v", 2, 1, 1))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"


@cocotb.test()
async def recovery_kv_last(dut):
    """Double-bit error in a K word of a closed page of the last layer (head 3)."""
    figures = await run_case(dut, "kv_layer3", kv_injector(3, "k", 3, 3, 0))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"
