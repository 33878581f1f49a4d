import afc_regs as regs
import cocotb

from afc_env import AfcEnv
from afc_stimulus import white_forward, white_samples

FILTER_CARRY = 0x7FFFE000  # the smallest Q2.30 coefficient that rounds to +2.0 in Q2.16


async def start(dut, bound_cycles):
    env = AfcEnv(dut)
    env.start(bound_cycles)
    await env.reset()
    return env


# FILTER COEFFICIENT CLAMP
@cocotb.test()
async def filter_carry(dut):
    """Coefficients at 0x7FFFE000 and around it in the live bank, held by EN alone, then moved by small
    updates with the probe on."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 240
    mic = white_samples(rng, ticks, scale=1000)
    env.feed_forward(white_forward(rng, ticks + 64, scale=2000))
    await env.apply({regs.DELAY: 2, regs.PREFILL: 4, regs.MU_SHIFT: 24})

    # both signs of the rounding bit beside the carry, on both channels
    values = [0] * 64
    for tap, value in ((0, FILTER_CARRY), (3, FILTER_CARRY - 1), (9, FILTER_CARRY + 1), (17, FILTER_CARRY),
                       (40, -FILTER_CARRY)):
        values[tap] = value & 0xFFFFFFFF
    await env.write_coefficients(0, 0, values)
    await env.write_coefficients(0, 1, values[::-1])

    await env.write(regs.CTRL, regs.CTRL_EN)
    env.set_streams("random", "ahead", 0.1, 0.1)
    env.send(lambda n: mic[n], ticks)
    await env.wait_ticks(ticks // 2)
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT)
    await env.wait_ticks()
    await env.check_final()
    env.finish()
