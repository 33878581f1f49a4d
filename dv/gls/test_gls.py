import time

import cocotb

import stimulus
from top_env import start_env, write_figures

FRAME_CYCLES = 13_000  # bound per frame for the watchdog, above the 11,500-cycle budget
LOAD_CYCLES = 40_000
FIRST_SEQ = 0x0100  # slot 0 of a page
FULL_WINDOW = 112  # frames besides the own slot when the window holds seven closed pages
FULL_FRAMES = 8  # frames checked with a full window
REPORT_EVERY = 8


@cocotb.test()
async def full_window(dut):
    """Weights through AXI, then frames from slot 0 until eight frames have run with a full window,
    all bit-exact.

    The window is counted in sequence numbers, so it fills only with real frames: seven closed pages
    of 16 take 112 frames, and the 113th is the first to see them all.
    """
    frames = stimulus.features("tones_a")[: FULL_WINDOW + FULL_FRAMES]
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + (len(frames) + 4) * FRAME_CYCLES)
    started = time.monotonic()
    start_cycle = env.clock_reset.cycle()

    def progress(mask, prediction):
        if mask.index % REPORT_EVERY == 0 or mask.index == len(frames) - 1:
            cycles = env.clock_reset.cycle() - start_cycle
            seconds = time.monotonic() - started
            env.log.info("mask %d at cycle %d, %.0f s, %.1f cycles/s", mask.index, cycles, seconds, cycles / seconds)

    await env.load(stimulus.weights_image("a"), expect_ok=True)
    load_cycles = env.clock_reset.cycle() - start_cycle
    load_seconds = time.monotonic() - started
    env.log.info("load done at cycle %d after %.0f s, %.1f cycles/s", load_cycles, load_seconds, load_cycles / load_seconds)

    env.board.listeners.append(progress)
    env.board.detach()
    for index, feat in enumerate(frames):
        env.send_frame(FIRST_SEQ + index, feat)
    await env.wait_idle()
    env.check()

    def shortest_window(prediction):
        window = prediction.window
        return min(len(window[layer][head]) for layer in range(4) for head in range(4)) if window else 0

    shortest = min(shortest_window(prediction) for _, prediction in env.board.history[-FULL_FRAMES:])
    cycles = env.clock_reset.cycle() - start_cycle
    seconds = time.monotonic() - started
    figures = {
        "frames": len(frames),
        "masks_matched": env.board.matched,
        "full_window_frames": FULL_FRAMES,
        "shortest_window": shortest,
        "cycles": cycles,
        "wall_seconds": round(seconds),
        "cycles_per_second": round(cycles / seconds, 1),
    }
    env.log.info("figures: %s", figures)
    write_figures("gls_full_window", figures)
    assert env.board.matched == len(frames), f"{env.board.matched} of {len(frames)} masks matched"
    assert shortest >= FULL_WINDOW, f"a frame of the last {FULL_FRAMES} saw {shortest} frames of window, not a full window"
