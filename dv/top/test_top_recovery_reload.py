import cocotb
from lntl_model import LAYER_BASE, LAYER_LINES, OFF_W1

import stimulus
from recovery import run_case, weight_injector
from top_env import image_crc

WEIGHT_LINE = LAYER_BASE + LAYER_LINES + OFF_W1 + 9  # a W1 row of layer 1


@cocotb.test()
async def recovery_weight(dut):
    """A double-bit error in a weight line aborts a frame; the host reloads on the interrupt."""
    figures = await run_case(dut, "weight", weight_injector(WEIGHT_LINE, 2))
    assert figures["reloads"] == 1, f"{figures['reloads']} reloads on the bypass interrupt, expected 1"
    assert figures["events"]["EvWUe"] == 1, "the injected weight word was not reported once"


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
