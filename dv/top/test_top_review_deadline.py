import cocotb

import stimulus
from top_env import start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
STEP = 500
# frames whose length lies this close to the deadline may complete either way
MARGIN = 150


@cocotb.test()
async def deadline_sweep(dut):
    """The deadline expiring every 500 cycles from dispatch to the end of a frame, each followed by a
    reload and a network frame: masks bit-exact, one per frame, and the model's pool intact."""
    image = stimulus.weights_image("a")
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=30 * LOAD_CYCLES + 60 * FRAME_CYCLES)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.load(image, expect_ok=True)
    seq = 0x5009
    for _ in range(3):
        env.send_frame(seq, next(frames))
        seq += 1
    await env.wait_frame_quiet()
    length = await env.read("LAT_LAST")
    env.log.info("frame length before the sweep: %d cycles", length)

    outcomes = []
    wrong = []
    deadline = STEP
    while True:
        await env.set_deadline(deadline)
        env.send_frame(seq, next(frames), variants=[{"abort": True, "passes": 4}, {}])
        seq += 1
        await env.wait_frame_quiet()
        await env.set_deadline(reset_deadline)
        aborted = bool(env.board.history[-1][0].fallback)
        if deadline < length - MARGIN and not aborted:
            wrong.append(f"deadline {deadline} below the frame length {length}: the frame completed")
        if deadline > length + MARGIN and aborted:
            wrong.append(f"deadline {deadline} above the frame length {length}: the frame was aborted")
        if aborted:
            await env.load(image, expect_ok=True)
        env.send_frame(seq, next(frames))
        seq += 1
        await env.wait_frame_quiet()
        outcomes.append((deadline, length, aborted))
        if deadline > length + MARGIN:
            break
        length = await env.read("LAT_LAST")
        deadline += STEP

    env.log.info("deadline, frame length, aborted: %s", outcomes)
    env.board.settle()
    seen, differences = await env.compare_counters(["EvDeadline", "EvKvUe", "EvKvRetire", "EvWUe"])
    assert not differences, f"event counters differ (seen, model): {differences}"
    assert env.board.masks_seen == env.board.frames_queued == len(env.sink.masks), (
        f"{len(env.sink.masks)} masks for {env.board.frames_queued} frames"
    )
    env.board.engine.kv.check()
    env.check()
    assert not wrong, " | ".join(wrong)
