import afc_regs as regs
import cocotb

from afc_env import AfcEnv
from afc_stimulus import UNMAPPED, white_forward, white_samples

FILTER_CARRY = 0x7FFFE000  # the smallest Q2.30 coefficient that rounds to +2.0 in Q2.16
ONE = 0x40000000  # 1.0 in Q2.30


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


# REGISTER ERRORS
@cocotb.test()
async def register_errors(dut):
    """Unmapped addresses, writes to read-only registers and DELAY and PREFILL out of range, between and
    during ticks, each of which must end with PSLVERR and change nothing. Then a reseed and interrupt
    clears while the ticks run."""
    env = await start(dut, bound_cycles=200_000)
    rng = env.rng
    ticks = 90
    mic = white_samples(rng, ticks, scale=2000)
    env.feed_forward(white_forward(rng, ticks + 64, scale=2000))
    await env.apply({regs.PREFILL: 4, regs.MU_SHIFT: 8})
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT)
    env.set_streams("random", "ahead", 0.2, 0.2)
    env.send(lambda n: mic[n], ticks)

    refused = [(addr, rng.randrange(1 << 32)) for addr in UNMAPPED]
    refused += [(addr, rng.randrange(1 << 32)) for addr in regs.READ_ONLY]
    refused += [(regs.DELAY, 0), (regs.DELAY, 65), (regs.PREFILL, 65), (regs.PREFILL, 0x7F)]
    rng.shuffle(refused)
    for addr, value in refused:
        assert await env.write(addr, value), f"no PSLVERR on a write of {value:#x} to {addr:#05x}"
    for addr in UNMAPPED:
        _data, err = await env.apb.transfer(addr, False)
        assert err, f"no PSLVERR on a read of {addr:#05x}"
    assert await env.read(regs.DELAY) == 8 and await env.read(regs.PREFILL) == 4, "a refused write took effect"

    # a reseed and interrupt clears in mid-stream, which the model follows
    await env.write(regs.PROBE_SEED, rng.randrange(1 << 32))
    await env.write(regs.IRQ_ENABLE, regs.IRQ_UNDERRUN | regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1)
    for _clear in range(3):
        await env.wait_ticks(env.ticks + 8)
        await env.write(regs.IRQ_STATUS, await env.read(regs.IRQ_STATUS))

    await env.wait_ticks()
    await env.check_final()
    env.finish()


# DIVERGENCE HOLD AND SHIFT CLAMP
@cocotb.test()
async def hold_zero_and_shift_clamp(dut):
    """DIV_HOLD = 0, taken as 1, so a channel restores after one tick of divergence; then MU_SHIFT = 31 with
    DELTA at its largest, so the update shift would pass 32 and is clamped."""
    env = await start(dut, bound_cycles=300_000)
    rng = env.rng
    ticks = 120
    mic = [(y0, y0) for y0, _y1 in white_samples(rng, ticks, scale=2000)]
    # no forward samples, so u is the probe alone and the large live banks make e grow at once
    await env.apply({regs.PROBE_MIN: 0x1000, regs.PROBE_MAX: 0x1000, regs.MU_SHIFT: 20, regs.DELAY: 1,
                     regs.POW_SHIFT: 3, regs.DIV_SHIFT: 1, regs.DIV_HOLD: 0})
    large = [ONE if tap < 8 else 0 for tap in range(64)]
    for channel in (0, 1):
        await env.write_coefficients(0, channel, large)
        await env.write_coefficients(1, channel, [rng.randrange(-(1 << 22), 1 << 22) for _ in range(64)])
    await env.write(regs.CTRL, regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT)
    env.set_streams("random", None, 0.2, 0.2)
    env.send(lambda n: mic[n], ticks)
    await env.wait_ticks(ticks // 2)
    await env.apply({regs.MU_SHIFT: 31, regs.DELTA: 0xFFFFFFFF})
    await env.wait_ticks()
    await env.check_final()
    diverged = [record.n for record in env.board.records if any(record.diverge)]
    env.log.info("divergences at ticks %s", diverged[:8])
    assert diverged, "model: no divergence with DIV_HOLD = 0"
    env.finish()
