import cocotb

from recovery import run_case

DEADLINE_SHORT = 64


@cocotb.test()
async def recovery_deadline(dut):
    """The deadline set short for one frame aborts it; it is restored and the host reloads on the interrupt."""
    restored = []

    async def inject(env):
        await env.set_deadline(DEADLINE_SHORT)
        # the passes run before the expiry depend on timing, so every count is a model branch
        return [{"abort": True, "passes": passes} for passes in range(5)]

    async def after_frame(env, index):
        if not restored:
            assert env.board.history[-1][0].fallback, "the frame with the short deadline was not aborted"
            await env.set_deadline(env.regs.get("LNTL_DEADLINE_RESET"))
            restored.append(index)

    figures = await run_case(dut, "deadline", inject, after_frame)
    assert figures["reloads"] == 1, f"{figures['reloads']} reloads on the bypass interrupt, expected 1"
