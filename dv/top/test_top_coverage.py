import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import stimulus
from lntl_model import EVENTS as MODEL_EVENTS
from top_env import start_env

SHORT_BOUND = 80_000
ALL_ONES = 0xFFFF_FFFF
LOG_DEPTH = 16
QUIET = 24  # cycles for the last record to reach the log and its loss the count
# The 32-bit counts are preset through the simulator, close below the top, because
# 2^32 events would take days of simulation. Every step from there comes from the ports.
NEAR_TOP = 0xFFFF_FFF0
# steps of consecutive events from NEAR_TOP: below the top part, into it, within it,
# exactly to all ones, the carry that saturates, and more events at all ones
STEPS = (7, 1, 5, 2, 1, 6)


# HELPERS
async def stray_burst(env, count):
    """Stray R beats in `count` consecutive cycles; RREADY is high while no load runs."""
    dut = env.dut
    clk = env.clock_reset.clk
    await RisingEdge(clk)
    dut.m_axi_rdata.value = 0x0123_4567_89AB_CDEF
    dut.m_axi_rresp.value = 0
    dut.m_axi_rid.value = 0
    dut.m_axi_rlast.value = 1
    dut.m_axi_rvalid.value = 1
    missed = 0
    for _ in range(count):
        await RisingEdge(clk)
        missed += 1 - int(dut.m_axi_rready.value)
    dut.m_axi_rvalid.value = 0
    dut.m_axi_rlast.value = 0
    assert missed == 0, f"{missed} of {count} stray R beats met RREADY low"
    env.board.call("stray_r", count)
    await env.cycles(QUIET)


async def preset(env, handle, value):
    """Deposit a count between two clock edges, in a cycle with no event."""
    await FallingEdge(env.clock_reset.clk)
    handle.value = value
    await RisingEdge(env.clock_reset.clk)


def model_count(env, name):
    env.board.settle()
    return env.board.engine.counters[name]


def model_records(env):
    env.board.settle()
    return len(env.board.engine.log)


def count_offset(env, name):
    return env.regs.get("LNTL_COUNT_BASE") + 4 * MODEL_EVENTS.index(name)


async def read_count(env, name):
    return await env.apb.read(count_offset(env, name))


def saturated(value):
    return min(value, ALL_ONES)


# LOST RECORDS
@cocotb.test()
async def lost_count_saturation(dut):
    """LOG_LOST from a preset near the top: carry into its upper bits, adds in the low bits there,
    saturation at all ones and a clear that leaves the upper part."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    lost = env.block.u_csr.u_log.lost_q

    # a full log, never read, so that every further record is lost
    await stray_burst(env, LOG_DEPTH + 4)
    assert await env.read("LOG_COUNT") == LOG_DEPTH, "log not full after 20 stray beats"
    first = await env.read("LOG_LOST")
    assert first == model_records(env) - LOG_DEPTH, f"LOG_LOST {first}, model {model_records(env) - LOG_DEPTH}"
    await env.write("LOG_LOST", 0)
    assert await env.read("LOG_LOST") == 0

    await preset(env, lost, NEAR_TOP)
    base = model_records(env)
    got = await env.read("LOG_LOST")
    assert got == NEAR_TOP, f"LOG_LOST {got:#x} after the preset to {NEAR_TOP:#x}"
    seen = []
    for step in STEPS:
        await stray_burst(env, step)
        expected = saturated(NEAR_TOP + model_records(env) - base)
        got = await env.read("LOG_LOST")
        seen.append(got)
        assert got == expected, f"LOG_LOST {got:#x}, expected {expected:#x} (saturating), after {seen}"
    env.log.info("LOG_LOST from %#x: %s", NEAR_TOP, [hex(value) for value in seen])

    # any write clears, and the count then carries out of its low bits again
    await env.write("LOG_LOST", 0x1234_5678)
    assert await env.read("LOG_LOST") == 0, "LOG_LOST not cleared at all ones"
    base = model_records(env)
    await stray_burst(env, 9)
    got = await env.read("LOG_LOST")
    assert got == model_records(env) - base == 9, f"LOG_LOST {got:#x} after a clear at all ones and 9 losses"
    assert await env.read("LOG_COUNT") == LOG_DEPTH
    seen_counts, differences = await env.compare_counters()
    assert not differences, f"event counters differ (seen, model): {differences}"
    env.check()


# EVENT COUNTERS
@cocotb.test()
async def event_count_saturation(dut):
    """COUNT of STRAY_R (weight store), FRAME_BAD and SEQ_GAP (ingress) from presets: a carry through
    every upper bit, the step into the top part, saturation at all ones, and a clear there."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    counts = env.block.u_csr.count_q
    presets = {"EvStrayR": NEAR_TOP, "EvFrameBad": 0xFFFF_FFF3, "EvSeqGap": 0x7FFF_FFFC}
    for name, value in presets.items():
        await preset(env, counts[MODEL_EVENTS.index(name)], value)
    base = {name: model_count(env, name) for name in MODEL_EVENTS}

    async def check(where):
        wrong = []
        for name in MODEL_EVENTS:
            got = await read_count(env, name)
            expected = saturated(presets.get(name, 0) + model_count(env, name) - base[name])
            if got != expected:
                wrong.append(f"{name} {got:#x}, expected {expected:#x}")
        assert not wrong, f"after {where}: " + "; ".join(wrong)

    await check("the presets")
    for step in STEPS:
        await stray_burst(env, step)
        await check(f"{step} stray beats")
    env.log.info("COUNT STRAY_R at %#x", await read_count(env, "EvStrayR"))

    # one-beat frames, each one short and one frame past the expected number
    frames = iter(stimulus.noise_frames(41, 16))
    seq = 0x0300
    env.send_frame(seq, next(frames))
    await env.wait_frame_quiet()
    for _ in range(14):
        seq += 2
        env.send_frame(seq, next(frames), shape="early", count=1)
        await env.wait_frame_quiet(extra=QUIET)
        await check(f"frame {seq:#06x}")
    env.log.info("COUNT FRAME_BAD at %#x, SEQ_GAP at %#x", await read_count(env, "EvFrameBad"),
                 await read_count(env, "EvSeqGap"))

    # a clear at all ones, then a carry out of the low bits
    await env.apb.write(count_offset(env, "EvStrayR"), ALL_ONES)
    presets["EvStrayR"] = 0
    base["EvStrayR"] = model_count(env, "EvStrayR")
    await check("a clear of STRAY_R")
    await stray_burst(env, 9)
    await check("9 stray beats after the clear")
    assert await read_count(env, "EvStrayR") == 9
    env.check()
