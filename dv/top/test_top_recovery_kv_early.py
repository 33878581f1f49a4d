import cocotb

from recovery import kv_injector, run_case


@cocotb.test()
async def recovery_kv_layer0(dut):
    """Double-bit error in a K word of a closed page of the first layer (head 1)."""
    figures = await run_case(dut, "kv_layer0", kv_injector(0, "k", 1, 2, 0, bits=(3, 30)))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"


@cocotb.test()
async def recovery_kv_layer1(dut):
    """Double-bit error in a V word of a closed page of layer 1 (head 0)."""
    figures = await run_case(dut, "kv_layer1", kv_injector(1, "v", 0, 4, 0))
    assert figures["reloads"] == 0, f"{figures['reloads']} reloads after a KV error, expected none"
    assert figures["events"]["EvKvUe"] > 0, "the injected KV word was never read"
