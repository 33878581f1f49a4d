import cocotb

import stimulus
from ram_access import word_bit
from top_env import start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
FIRST_SEQ = 0x5000
WB_FIRST_LINE = 20  # W_in rows, streamed back to back by the embedding
WB_LINES = 10
STRAY_BEATS = 16_000  # back-to-back stray R beats, longer than the frame
WEIGHT_KINDS = ("EvWCe", "EvWUe", "EvWScrubUe", "EvWWbDrop", "EvCrcFail", "EvAxiErr", "EvStrayR")


# HELPERS
def single(word):
    return [word_bit(word, 9)]


# LOST RECORDS
@cocotb.test()
async def weight_records_three_in_one_cycle(dut):
    """Every counted event leaves one record, which the log holds or LOG_LOST counts.

    Stray R beats arrive in every cycle of a frame whose stream corrects ten back-to-back W_in lines
    and overflows the write-back queue. A dropped line then raises three weight records in one
    cycle (W_CE, W_WB_DROP and STRAY_R), and two of them are lost in the unit."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 8 * FRAME_CYCLES + 2 * STRAY_BEATS)
    await env.load(image, expect_ok=True)
    seq = FIRST_SEQ
    for feat in frames[:2]:
        env.send_frame(seq, feat)
        seq += 1
    await env.wait_frame_quiet()
    await env.clear_errors(records_allowed=True)

    for index, line in enumerate(range(WB_FIRST_LINE, WB_FIRST_LINE + WB_LINES)):
        env.inject_weight(line, single(index % 4))
    env.memory.send_stray(STRAY_BEATS)
    env.board.call("stray_r", STRAY_BEATS)
    env.send_frame(seq, frames[2])
    await env.wait_frame_quiet()
    for _ in range(STRAY_BEATS // 256 + 1):
        if env.memory.stray_accepted == STRAY_BEATS:
            break
        await env.cycles(256)
    await env.cycles(16)
    assert env.memory.stray_accepted == STRAY_BEATS, f"{env.memory.stray_accepted} stray beats sent"

    counts = await env.counters()
    records = await env.drain_log()
    lost = await env.read("LOG_LOST")
    events = sum(counts.values())
    env.log.info("counters %s, %d records kept, LOG_LOST %d, events %d",
                 {name: counts[name] for name in WEIGHT_KINDS}, len(records), lost, events)
    assert counts["EvStrayR"] == STRAY_BEATS, f"STRAY_R {counts['EvStrayR']}"
    assert counts["EvWWbDrop"] > 0, "no write-back was dropped, so no cycle had three records"
    assert len(records) + lost == events, (
        f"{len(records)} records kept and {lost} lost, but {events} events counted: "
        f"{events - len(records) - lost} records missing from LOG_LOST")
    env.check()
