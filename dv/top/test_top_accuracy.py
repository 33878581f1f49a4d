import cocotb

import stimulus
from mask_accuracy import MAX_TARGET_DB, RMS_TARGET_DB, FloatReference, mask_db, set_error
from top_env import start_env, write_figures

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
FADE_FRAMES = 7  # network frames after a load whose masks are still limited by the fade-in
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
