import cocotb

import stimulus
from ram_access import kv_line_of, word_bit
from top_env import start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
LAYERS = 4
PAGE_FRAMES = 16
CLOSED_PAGES = 7
LAYER_BASE = 128  # first weight line of layer 0
LAYER_LINES = 1028
WQ_ROW_LINE = 2 + 40  # a row of Wq, from the layer's first line
W1_ROW_LINE = 516 + 100  # a row of W1, from the layer's first line


# HELPERS
def single(word):
    return [word_bit(word, 9)]


def double(word):
    return [word_bit(word, 9), word_bit(word, 40)]


async def send(env, frames, seqs):
    """Send one frame per sequence number and wait until every mask is out and frame-end work is over."""
    for feat, seq in zip(frames, seqs):
        env.send_frame(seq & 0xFFFF, feat)
    await env.wait_frame_quiet()


async def expect_counters(env, names):
    seen, differences = await env.compare_counters(names)
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


# KV POOL
@cocotb.test()
async def pool_exhaustion(dut):
    """One frame in each of nine logical pages fills every window. Correctable words in every layer
    overflow the KV write-back queue. Then nine closed pages with an uncorrectable word leave eight
    copied into spares and one dropped, and the next frame in the same logical page finds the pool empty."""
    frames = iter(stimulus.features("tones_a"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 24 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("a"), expect_ok=True)
    engine = env.board.engine

    # every window full, a single valid slot (slot 0) in each closed page
    base = 0x5000
    seqs = [base + PAGE_FRAMES * k for k in range(9)]
    await send(env, [next(frames) for _ in seqs], seqs)
    for layer in range(LAYERS):
        closed = engine.kv.tables[layer].closed
        assert len(closed) == CLOSED_PAGES, f"layer {layer} holds {len(closed)} closed pages"

    # correctable words: one line in every layer, then nine more lines of layer 0, so that the
    # eight-entry queue overflows
    for layer in range(LAYERS):
        page = engine.kv.tables[layer].closed[3].page
        env.inject_kv("k", page, kv_line_of(0, 0), single(0))
    crowded = engine.kv.tables[0].closed[4].page
    for half in ("k", "v"):
        for head in range(LAYERS):
            env.inject_kv(half, crowded, kv_line_of(head, 0), single(1))
    env.inject_kv("v", engine.kv.tables[0].closed[5].page, kv_line_of(2, 0), single(0))
    seq = seqs[-1] + PAGE_FRAMES
    await send(env, [next(frames)], [seq])
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvWbDrop"])

    # uncorrectable words in nine closed pages that stay in the window for the next frame
    bad = []
    for layer in range(LAYERS):
        for index in (1, 2):
            bad.append(engine.kv.tables[layer].closed[index].page)
    bad.append(engine.kv.tables[0].closed[3].page)
    for page in bad:
        env.inject_kv("k", page, kv_line_of(1, 0), double(0))
    seq += PAGE_FRAMES
    await send(env, [next(frames)], [seq])
    assert all(page in engine.kv.retired for page in bad), "a page with an uncorrectable word was not retired"

    # the next frames stay in the open logical page, so no page ages out to refill the pool
    seqs = [seq + 1, seq + 2]
    await send(env, [next(frames) for _ in seqs], seqs)
    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire", "EvKvWbDrop"])
    env.check()


# SEQUENCE GAPS
@cocotb.test()
async def gap_classes(dut):
    """Gaps of 1 and 32,767 frames and a backward step, in bypass with the weights never loaded."""
    frames = iter(stimulus.features("tones_b"))
    env = await start_env(dut, bound_cycles=20 * FRAME_CYCLES)
    base = 0x7000
    seqs = [base, base + 2, base + 3, base + 3 + 32_768, base + 3 + 32_769, base + 3 + 32_769 - 40, base + 3 + 32_730]
    await send(env, [next(frames) for _ in seqs], seqs)
    await expect_counters(env, ["EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvFrameBad"])
    env.check()


# WEIGHT ERRORS BY LAYER
@cocotb.test()
async def weight_errors_by_layer(dut):
    """A correctable weight word in every layer in one frame, then an uncorrectable one in each layer
    in turn, each followed by a reload."""
    frames = iter(stimulus.features("tones_a"))
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=6 * LOAD_CYCLES + 24 * FRAME_CYCLES)
    await env.set_scrub(False)
    await env.load(image, expect_ok=True)
    seq = 0x6100
    await send(env, [next(frames)], [seq])
    seq += 1

    for layer in range(LAYERS):
        env.inject_weight(LAYER_BASE + layer * LAYER_LINES + W1_ROW_LINE, single(layer))
    await send(env, [next(frames)], [seq])
    seq += 1
    await expect_counters(env, ["EvWCe", "EvWUe"])

    for layer in range(LAYERS):
        env.inject_weight(LAYER_BASE + layer * LAYER_LINES + WQ_ROW_LINE, double(layer))
        await send(env, [next(frames)], [seq])
        seq += 1
        assert env.board.history[-1][0].fallback, f"frame with an uncorrectable weight word in layer {layer} ran"
        await env.load(image, expect_ok=True)
        await send(env, [next(frames)], [seq])
        seq += 1
    await expect_counters(env, ["EvWCe", "EvWUe", "EvWWbDrop"])
    env.check()


# MASK BACKPRESSURE
@cocotb.test()
async def mask_backpressure(dut):
    """Mask TREADY held low until both mask slots are full, then two feature frames taken into the
    intake buffers across the frame boundary, then the hold released."""
    frames = iter(stimulus.features("tones_b"))
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 12 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    env.sink.hold(3 * FRAME_CYCLES)
    seqs = [0x6800 + k for k in range(4)]
    for seq in seqs[:2]:
        env.send_frame(seq, next(frames))
    await env.cycles(2 * FRAME_CYCLES + 2000)
    assert env.board.masks_seen == 0, "a mask left while TREADY was held low"
    for seq in seqs[2:]:
        env.send_frame(seq, next(frames))
    await env.wait_frame_quiet()
    env.check()


# RESET DURING A RELOAD
@cocotb.test()
async def reset_in_reload(dut):
    """A reset while a reload of good weights runs: the engine comes back in bypass with invalid weights,
    and a further load brings the network back."""
    frames = iter(stimulus.features("tones_a"))
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 10 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    seqs = [0x6A00, 0x6A01]
    await send(env, [next(frames) for _ in seqs], seqs)
    await env.start_load(image)
    await env.cycles(4000)
    assert await env.status() & env.field("STATUS", "LOAD_BUSY"), "the reload was not running at the reset"
    await env.reset_block()
    seqs = [0x6A02, 0x6A03]
    await send(env, [next(frames) for _ in seqs], seqs)
    assert all(mask.fallback for mask, _ in env.board.history[-2:]), "a frame after the reset ran the network"
    await env.load(image, expect_ok=True)
    seqs = [0x6A04, 0x6A05, 0x6A06]
    await send(env, [next(frames) for _ in seqs], seqs)
    env.check()
