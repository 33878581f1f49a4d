import cocotb

from recovery import kv_injector, run_case


@cocotb.test()
async def recovery_kv_layer2(dut):
    """Double-bit error in a V word of a closed page of layer 2 (head 2)."""
    figures = await run_case(dut, "kv_layer2", kv_injector(2, "v", 2, 1, 1))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"


@cocotb.test()
async def recovery_kv_layer3(dut):
    """Double-bit error in a K word of a closed page of the last layer (head 3)."""
    figures = await run_case(dut, "kv_layer3", kv_injector(3, "k", 3, 3, 0))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"
