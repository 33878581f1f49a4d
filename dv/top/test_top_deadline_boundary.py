import cocotb

import lns8
import stimulus
from top_env import start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000


async def run_frames(env, frames, first_seq):
    seq = first_seq
    for feat in frames:
        env.send_frame(seq & 0xFFFF, feat)
        seq += 1
    await env.wait_frame_quiet()
    return seq


# WATCHDOG
@cocotb.test()
async def deadline_one_cycle_short(dut):
    """Frames with a host flush: a DEADLINE one cycle below the measured LAT_LAST aborts a later
    frame, and a DEADLINE equal to it lets a later frame complete. The later frames are dispatched
    in other cycles and can be a cycle longer or shorter than the measured one, so this does not
    pin the expiry to the handoff cycle."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=4 * LOAD_CYCLES + 20 * FRAME_CYCLES)
    reset_deadline = await env.read("DEADLINE")
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:2], 0x2800)

    await env.host_flush()
    env.send_frame(seq, frames[2], flush=True)
    seq += 1
    await env.wait_frame_quiet()
    length = await env.read("LAT_LAST")

    await env.host_flush()
    await env.set_deadline(length - 1)
    env.send_frame(seq, frames[3], flush=True, abort=True, passes=4)
    seq += 1
    await env.wait_frame_quiet()
    assert env.board.history[-1][0].fallback, f"DEADLINE {length - 1} did not abort a {length}-cycle frame"
    await env.set_deadline(reset_deadline)
    await env.load(image, expect_ok=True)

    await env.host_flush()
    await env.set_deadline(length)
    env.send_frame(seq, frames[4], flush=True)
    seq += 1
    await env.wait_frame_quiet()
    assert not env.board.history[-1][0].fallback, f"DEADLINE {length} aborted a {length}-cycle frame"
    await env.set_deadline(reset_deadline)
    env.check()


# Every run below starts from a reset of the block and repeats the same stimulus to the cycle. The
# same flushed frame took one cycle more when dispatched in an even cycle than in an odd one, so
# only a repeat from reset is sure to have the measured length.
RESET_HOLD = 4
WINDOW_FRAMES = 3
END_STEPS = (47, 48)  # mask, then commit and handoff


async def repeated_frame(env, image, frames, deadline, **variant):
    """From a reset: load, WINDOW_FRAMES frames one at a time, DEADLINE, then the frame under test.

    Returns the LAT_LAST of each earlier frame, the cycle of the tested frame's last beat after the
    reset, and its own LAT_LAST."""
    await env.reset_block(cycles=RESET_HOLD)
    start = env.clock_reset.cycle()
    await env.set_scrub(False)
    await env.load(image, expect_ok=True)
    seq = 0x2A00
    lengths = []
    for feat in frames[:WINDOW_FRAMES]:
        env.send_frame(seq, feat)
        seq += 1
        await env.wait_frame_quiet()
        lengths.append(await env.read("LAT_LAST"))

    await env.set_deadline(deadline)
    item = env.send_frame(seq, frames[WINDOW_FRAMES], **variant)
    await env.wait_frame_quiet()
    return lengths, item.last_cycle - start, await env.read("LAT_LAST")


async def log_matches_model(env):
    """Drain the log; its kinds and sequence numbers must be the model's. Returns the records."""
    records = await env.drain_log()
    expected = [(entry[0], (entry[6] or 0) & 0xFFFF) for entry in env.board.engine.log]
    seen = [(record["kind"], record["seq"]) for record in records]
    assert seen == expected, f"log records {seen}, model {expected}"
    return records


@cocotb.test()
async def deadline_boundary_from_reset(dut):
    """A frame is measured from reset, then run again from reset with DEADLINE one cycle below its
    LAT_LAST, which must abort it, and equal to it, where the handoff wins and the frame completes
    with the same LAT_LAST."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * (LOAD_CYCLES + (WINDOW_FRAMES + 2) * FRAME_CYCLES))
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")

    # MEASURE
    window, last_beat, length = await repeated_frame(env, image, frames, reset_deadline)
    env.log.info("frames before the test frame %s, last beat %d cycles after reset, LAT_LAST %d",
                 window, last_beat, length)
    assert not env.board.history[-1][0].fallback, "the measured frame did not run the network"
    assert length < reset_deadline, f"LAT_LAST {length} is not below the reset DEADLINE"
    await log_matches_model(env)

    # ONE CYCLE SHORT
    again = await repeated_frame(env, image, frames, length - 1, abort=True, passes=lns8.LAYERS)
    env.log.info("DEADLINE %d: frames before %s, last beat %d, LAT_LAST %d", length - 1, *again)
    assert again[:2] == (window, last_beat), (
        f"the repeat is not the measured run: {again[:2]}, measured {(window, last_beat)}"
    )
    assert env.board.history[-1][0].fallback, f"DEADLINE {length - 1} did not abort a {length}-cycle frame"
    assert again[2] >= length, f"aborted frame handed over after {again[2]} cycles, before the expiry"
    seen, differences = await env.compare_counters(["EvDeadline"])
    assert not differences and seen["EvDeadline"] == 1, f"DEADLINE counter {seen['EvDeadline']}, {differences}"
    records = await log_matches_model(env)
    assert records[-1]["where"] in END_STEPS, f"deadline record at step {records[-1]['where']}"

    # EXACT
    again = await repeated_frame(env, image, frames, length)
    env.log.info("DEADLINE %d: frames before %s, last beat %d, LAT_LAST %d", length, *again)
    assert again[:2] == (window, last_beat), (
        f"the repeat is not the measured run: {again[:2]}, measured {(window, last_beat)}"
    )
    assert not env.board.history[-1][0].fallback, f"DEADLINE {length} aborted a {length}-cycle frame"
    assert again[2] == length, f"LAT_LAST {again[2]} with DEADLINE {length}, measured {length}"
    seen, differences = await env.compare_counters(["EvDeadline"])
    assert not differences and seen["EvDeadline"] == 0, f"DEADLINE counter {seen['EvDeadline']}, {differences}"
    await log_matches_model(env)
    env.check()
