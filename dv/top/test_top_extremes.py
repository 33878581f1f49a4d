import cocotb
from cocotb.triggers import RisingEdge

import lns8
import lntl_model
import stimulus
from ram_access import word_bit
from top_env import start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
WEIGHT_LINE_W2_LAST = 128 + 3 * 1028 + 772 + 17  # a row of W2 in the last layer


async def run_frames(env, frames, first_seq):
    seq = first_seq
    for feat in frames:
        env.send_frame(seq & 0xFFFF, feat)
        seq += 1
    await env.wait_frame_quiet()
    return seq


async def stray_beats(env, count, spacing=3):
    """Single stray R beats while no load runs; the model counts each one."""
    dut = env.dut
    clk = env.clock_reset.clk
    for _ in range(count):
        await RisingEdge(clk)
        dut.m_axi_rvalid.value = 1
        dut.m_axi_rdata.value = 0x0123_4567_89AB_CDEF
        dut.m_axi_rlast.value = 1
        dut.m_axi_rresp.value = 0
        dut.m_axi_rid.value = 0
        await RisingEdge(clk)
        assert int(dut.m_axi_rready.value) == 1, "stray R beat met RREADY low"
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rlast.value = 0
        for _ in range(spacing):
            await RisingEdge(clk)
    env.board.call("stray_r", count)


# WEIGHT STORE
@cocotb.test()
async def scrub_beside_stream(dut):
    """The scrubber runs at its shortest interval while frames stream weights: every mask stays
    bit-exact, and a single-bit error found by the stream is still written back."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 20 * FRAME_CYCLES)
    await env.load(image, expect_ok=True)
    await env.set_scrub(True, interval=1)
    seq = await run_frames(env, frames[:4], 0x2200)

    env.inject_weight(WEIGHT_LINE_W2_LAST, [word_bit(2, 9)])
    seq = await run_frames(env, frames[4:6], seq)
    await env.cycles(4096)
    assert env.ram.read_weight(WEIGHT_LINE_W2_LAST) == env.board.engine.wgt_ram[WEIGHT_LINE_W2_LAST], (
        "corrected weight line not written back while the scrubber runs"
    )
    env.check()


# RESIDUAL PATH
@cocotb.test()
async def residual_saturation(dut):
    """Input, attention-output and second feed-forward weights at the most negative code drive the
    residual sums below the accumulator range, so every layer saturates them; masks bit-exact."""
    weights = lntl_model.Weights.from_image(stimulus.weights_image("a"))
    most_negative = lns8.encode(1, 63)
    weights.win[:] = most_negative
    for layer in weights.layers:
        layer.wo[:] = most_negative
        layer.w2[:] = most_negative
    image = weights.to_image()
    frames = stimulus.features("tones_a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 10 * FRAME_CYCLES)
    await env.set_scrub(False)
    await env.load(image, expect_ok=True)
    await run_frames(env, frames[:3], 0x2400)
    env.check()


# EVENT COUNTERS
@cocotb.test()
async def counter_past_low_bits(dut):
    """Twenty stray R beats carry the STRAY_R counter twice out of the bits that one cycle can add
    to; it reads 20, as the model counts."""
    env = await start_env(dut, bound_cycles=20_000)
    await stray_beats(env, 20)
    env.board.settle()
    seen, differences = await env.compare_counters(["EvStrayR"])
    assert not differences, f"event counters differ (seen, model): {differences}"
    assert seen["EvStrayR"] == 20, f"STRAY_R counter reads {seen['EvStrayR']} after 20 stray beats"
    env.check()
