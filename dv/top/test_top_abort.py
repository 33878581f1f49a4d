import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, ValueChange

import stimulus
from lntl_model import FFN_LINES, LAYER_BASE, LAYER_LINES, OFF_W1
from ram_access import kv_line_of, slot_words, word_bit
from top_env import start_env, write_figures

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000

# Drain bounds of the specification, in cycles after the abort pulse. The KV cache bound covers the
# frame-end work of the previous frame with a full write-back queue and every page a frame reads
# retired and copied; the other units drain in the next cycle.
UNIT_DRAIN = {"mac": 1, "smax": 1, "post": 1, "wmem": 1}
WRITEBACK_DEPTH = 8
READ_PAGES = 32
BEGIN_BOUND = 46
FRAME_END_BASE = 10
WRITEBACK_CYCLES = 5
RETIRE_CYCLES = 72
KV_DRAIN = FRAME_END_BASE + WRITEBACK_CYCLES * WRITEBACK_DEPTH + RETIRE_CYCLES * READ_PAGES
DRAIN_BOUND = max(KV_DRAIN, *UNIT_DRAIN.values())
FALLBACK_BOUND = BEGIN_BOUND + 1  # late begin, fallback mask and handoff after the drain
LATE_HANDOFF = 5  # an expiry that meets neither a begin nor frame-end work

# state encodings of the units, read through the probe
SEQ_DRAIN = 3
REPAIR_WRITEBACK = (1, 2, 3)  # pop, read, wait
REPAIR_COPY = 4

# deadlines, in cycles after dispatch
DEADLINE_IN_WRITEBACKS = 20
DEADLINE_IN_COPIES = 200
DEADLINE_FIRST = 2


# HELPERS
def single(word):
    return [word_bit(word, 9)]


def double(word):
    return [word_bit(word, 9), word_bit(word, 40)]


def valid_slots(mask):
    return [slot for slot in range(16) if mask >> slot & 1]


async def run_frames(env, frames, first_seq):
    seq = first_seq
    parallel = len(frames) >= 8
    if parallel:
        env.board.detach()
    for feat in frames:
        env.send_frame(seq & 0xFFFF, feat)
        seq += 1
    await env.wait_frame_quiet()
    if parallel:
        env.board.attach()
    return seq


async def expect_counters(env, names):
    env.board.settle()
    seen, differences = await env.compare_counters(names)
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


def check_one_mask_per_frame(env):
    assert env.board.masks_seen == env.board.frames_queued == len(env.sink.masks), (
        f"{len(env.sink.masks)} masks for {env.board.frames_queued} frames"
    )


class AbortProbe:
    """Cycles from every abort pulse until all units are idle, the fallback mask is written and the
    frame is handed over. `snapshot` returns what the units were doing in the abort cycle."""

    def __init__(self, env, snapshot=None):
        block = env.block
        self.env = env
        self.abort = block.u_post.u_norm.abort_i
        self.all_idle = block.u_seq.all_idle
        self.state = block.u_seq.state_q
        self.mask_start = block.u_post.u_mask.start_i
        self.fallback = block.u_post.u_mask.fallback_i
        self.handoff = block.u_post.u_mask.handoff_i
        self.tvalid = env.dut.m_axis_mask_tvalid
        self.tready = env.dut.m_axis_mask_tready
        self.snapshot = snapshot
        self.records = []
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    async def _run(self):
        clk = self.env.clock_reset.clk
        while True:
            await RisingEdge(self.abort)
            await ReadOnly()
            if int(self.abort.value) != 1:
                continue
            record = {"cycle": self.env.clock_reset.cycle(), "drain": None, "mask": None, "handoff": None}
            record["at_abort"] = self.snapshot() if self.snapshot else {}
            record["stalled_at_abort"] = int(self.tvalid.value) == 1 and int(self.tready.value) == 0
            count = 0
            while record["handoff"] is None and count <= DRAIN_BOUND + FALLBACK_BOUND + 64:
                await RisingEdge(clk)
                await ReadOnly()
                count += 1
                if record["drain"] is None and int(self.state.value) == SEQ_DRAIN and int(self.all_idle.value):
                    record["drain"] = count
                if record["mask"] is None and int(self.mask_start.value) and int(self.fallback.value):
                    record["mask"] = count
                    record["stalled_at_mask"] = int(self.tvalid.value) == 1 and int(self.tready.value) == 0
                if int(self.handoff.value):
                    record["handoff"] = count
            self.records.append(record)
            self.env.log.info("abort at cycle %d: %s", record["cycle"], record)

    def check(self, expected):
        """Exactly `expected` aborts, each drained and handed over within the stated bounds."""
        assert len(self.records) == expected, f"{len(self.records)} aborts seen, {expected} expected"
        for record in self.records:
            assert record["drain"] is not None and record["drain"] <= DRAIN_BOUND, (
                f"drain of {record['drain']} cycles, bound {DRAIN_BOUND}: {record}"
            )
            assert record["mask"] is not None and record["handoff"] is not None, f"no fallback mask: {record}"
            assert record["handoff"] <= DRAIN_BOUND + FALLBACK_BOUND, (
                f"handoff {record['handoff']} cycles after the abort, bound {DRAIN_BOUND + FALLBACK_BOUND}"
            )


async def timeline(env, seq, feat, watch, read):
    """Run one network frame on an idle engine and record each edge of `watch` as
    (cycles after dispatch, new value, read())."""
    dispatch = env.block.u_post.u_mask.reserve_i
    marks = []

    async def recorder():
        await RisingEdge(dispatch)
        start = env.clock_reset.cycle()
        while True:
            await ValueChange(watch)
            await ReadOnly()
            marks.append((env.clock_reset.cycle() - start, int(watch.value), read()))

    task = cocotb.start_soon(recorder())
    env.send_frame(seq, feat)
    await env.wait_frame_quiet()
    task.cancel()
    return marks


async def aborted_frame(env, seq, feat, deadline, passes):
    """Send a frame whose deadline is `deadline`; the frame ahead of it must already be dispatched."""
    await env.set_deadline(deadline)
    item = env.send_frame(seq & 0xFFFF, feat, abort=True, passes=passes)
    await item.done.wait()
    return item


async def restore(env, image, reset_deadline):
    await env.set_deadline(reset_deadline)
    await env.load(image, expect_ok=True)


def frame_figures(env, probe, deadline, item, lat_last=None):
    """Figures of the last abort. The frame is handed over `handoff` cycles after the abort pulse,
    which comes in cycle deadline + 1 after dispatch, so LAT_LAST must read deadline + 1 + handoff."""
    record = probe.records[-1]
    mask = next(m for m, _ in env.board.history if m.seq == item.tag & 0xFFFF)
    frame_time = deadline + 1 + record["handoff"]
    if lat_last is not None:
        assert lat_last == frame_time, f"LAT_LAST {lat_last}, probe gives {frame_time}"
    return {
        "deadline": deadline,
        "drain_cycles": record["drain"],
        "abort_to_fallback_mask": record["mask"],
        "abort_to_handoff": record["handoff"],
        "dispatch_to_handoff": frame_time,
        "last_input_to_last_mask": mask.cycle - item.last_cycle,
    }


def kv_phase(env):
    repair = env.block.u_kvpage.u_repair
    return {
        "repair_state": int(repair.state_q.value),
        "writeback_queue": int(repair.queue_count_q.value),
        "table_state": int(env.block.u_kvpage.u_table.state_q.value),
        "pass_active": int(env.block.u_kvpage.pass_active_q.value),
        "pass_layer": int(env.block.u_kvpage.pass_layer_q.value),
    }


def inject_ce_lines(env, entries, count):
    """Single-bit errors in `count` lines of valid slots of the given closed pages, one K line each."""
    done = 0
    for entry in entries:
        for slot in valid_slots(entry.mask)[::2]:
            for head in range(4):
                if done == count:
                    return done
                env.inject_kv("k", entry.page, kv_line_of(head, slot), single(slot_words(slot)[0]))
                done += 1
    return done


def inject_ue_pages(env, entries):
    """A double-bit error in one valid slot of each page; returns the pages."""
    pages = []
    for index, entry in enumerate(entries):
        slot = valid_slots(entry.mask)[index % len(valid_slots(entry.mask))]
        env.inject_kv("v", entry.page, kv_line_of(index % 4, slot), double(slot_words(slot)[1]))
        pages.append(entry.page)
    return pages


def frame_end_bound(queued, retired):
    return FRAME_END_BASE + WRITEBACK_CYCLES * queued + RETIRE_CYCLES * retired


def check_late_abort(record):
    assert record["drain"] <= UNIT_DRAIN["mac"] and record["handoff"] <= LATE_HANDOFF, (
        f"a late abort took {record['drain']} cycles to drain and {record['handoff']} to the handoff"
    )


async def frame_end_abort(env, probe, frames, seq, deadline, inject, phase, figures, name, bound):
    """Frame F finds the injected errors; F + 1 expires `deadline` cycles after dispatch, while the
    cache still runs F's frame-end work, and is checked to have aborted in `phase` and drained
    within `bound`."""
    inject()
    env.send_frame(seq, frames[0])
    item_f = seq
    seq += 1
    await env.source.idle.wait()
    await env.cycles(8)
    item = await aborted_frame(env, seq, frames[1], deadline, passes=0)
    seq += 1
    await env.wait_frame_quiet()
    lat_last = await env.read("LAT_LAST")
    mask, _ = env.board.history[-1]
    assert mask.seq == item.tag & 0xFFFF and mask.fallback, f"mask {mask.seq:#06x} of the aborted frame"
    assert not env.board.history[-2][0].fallback and env.board.history[-2][0].seq == item_f & 0xFFFF
    record = probe.records[-1]
    assert phase(record["at_abort"]), f"abort did not land in the {name}: {record['at_abort']}"
    assert record["drain"] <= bound, f"{name}: drain of {record['drain']} cycles, frame-end bound {bound}"
    figures[name] = frame_figures(env, probe, deadline, item, lat_last)
    env.log.info("%s: %s", name, figures[name])
    return seq


# FRAME-END WORK
@cocotb.test()
async def abort_in_writebacks(dut):
    """Frame F queues eight corrected lines of closed pages; the next frame's deadline expires while
    the cache writes them back, before it has taken the frame's begin. On a second run F also retires
    sixteen closed pages, which the pool can just copy, and the deadline expires two cycles after
    dispatch: about the longest drain the top level can reach."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=3 * LOAD_CYCLES + 100 * FRAME_CYCLES)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.load(image, expect_ok=True)
    probe = AbortProbe(env, snapshot=lambda: kv_phase(env))
    figures = {}

    # five closed pages per layer and a ping in the sixth logical page, so that after a commit the
    # pool holds sixteen free pages
    seq = await run_frames(env, frames[:82], 0x6000)
    engine = env.board.engine

    def writebacks():
        entries = [engine.kv.tables[layer].closed[4] for layer in range(4)]
        assert inject_ce_lines(env, entries, WRITEBACK_DEPTH) == WRITEBACK_DEPTH

    seq = await frame_end_abort(
        env, probe, frames[82:84], seq, DEADLINE_IN_WRITEBACKS, writebacks,
        lambda facts: facts["repair_state"] in REPAIR_WRITEBACK and facts["writeback_queue"] > 0,
        figures, "writebacks", frame_end_bound(WRITEBACK_DEPTH, 0),
    )
    await restore(env, image, reset_deadline)
    seq = await run_frames(env, frames[84:86], seq)

    def everything():
        engine = env.board.engine
        bad = [engine.kv.tables[layer].closed[index] for layer in range(4) for index in range(4)]
        inject_ue_pages(env, bad)
        good = [engine.kv.tables[layer].closed[4] for layer in range(4)]
        assert inject_ce_lines(env, good, WRITEBACK_DEPTH) == WRITEBACK_DEPTH

    retired_before = set(env.board.engine.kv.retired)
    seq = await frame_end_abort(
        env, probe, frames[86:88], seq, DEADLINE_FIRST, everything,
        lambda facts: facts["repair_state"] != 0 or facts["table_state"] != 0,
        figures, "longest_drain", frame_end_bound(WRITEBACK_DEPTH, 16),
    )
    assert len(env.board.engine.kv.retired - retired_before) == 16, "the model did not retire sixteen pages"
    await restore(env, image, reset_deadline)
    seq = await run_frames(env, frames[88:92], seq)

    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire", "EvKvWbDrop", "EvDeadline"])
    probe.check(2)
    check_one_mask_per_frame(env)
    figures["drain_bound"] = DRAIN_BOUND
    figures["fallback_bound"] = FALLBACK_BOUND
    write_figures("abort_frame_end", figures)
    env.check()


@cocotb.test()
async def abort_in_retirement_copy(dut):
    """Frame F finds uncorrectable words in eight closed pages; the next frame's deadline expires while
    the cache copies them into spare pages."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 50 * FRAME_CYCLES)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.load(image, expect_ok=True)
    probe = AbortProbe(env, snapshot=lambda: kv_phase(env))
    figures = {}

    # two closed pages per layer
    seq = await run_frames(env, frames[:34], 0x7000)
    engine = env.board.engine
    retired_before = set(engine.kv.retired)

    def copies():
        bad = [engine.kv.tables[layer].closed[index] for layer in range(4) for index in (0, 1)]
        inject_ue_pages(env, bad)

    seq = await frame_end_abort(
        env, probe, frames[34:36], seq, DEADLINE_IN_COPIES, copies,
        lambda facts: facts["repair_state"] == REPAIR_COPY,
        figures, "retirement_copy", frame_end_bound(0, 8),
    )
    assert len(env.board.engine.kv.retired - retired_before) == 8, "the model did not retire eight pages"
    await restore(env, image, reset_deadline)
    seq = await run_frames(env, frames[36:40], seq)

    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvKvRetire", "EvDeadline"])
    probe.check(1)
    check_one_mask_per_frame(env)
    write_figures("abort_retirement_copy", figures)
    env.check()


# MASK OUTPUT STALLED
@cocotb.test()
async def abort_last_attention_mask_stalled(dut):
    """The deadline expires inside the last layer's attention while the previous mask waits at a
    stalled output: the drain and the fallback mask do not wait for the output, and the masks leave
    in order once it resumes."""
    frames = stimulus.features("tones_a")
    image = stimulus.weights_image("a")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 40 * FRAME_CYCLES + 40_000, stall_cycles=80_000)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:20], 0x7800)

    # where the last layer's pass runs, counted from dispatch
    kvpage = env.block.u_kvpage
    marks = await timeline(env, seq, frames[20], kvpage.pass_active_q, lambda: int(kvpage.pass_layer_q.value))
    seq += 1
    starts = [cycle for cycle, value, layer in marks if value == 1 and layer == 3]
    ends = [cycle for cycle, value, layer in marks if value == 0 and layer == 3]
    assert starts and ends, f"no pass of the last layer seen: {marks}"
    middle = (starts[0] + ends[0]) // 2
    deadline = middle - 1
    env.log.info("last layer's pass from %d to %d cycles after dispatch, deadline %d", starts[0], ends[0], deadline)

    post = env.block.u_post.u_mask
    probe = AbortProbe(env, snapshot=lambda: kv_phase(env) | {"slot_free": int(post.slot_free_o.value)})

    # F runs to its end and its mask stalls at the port; F + 1 is dispatched behind it and aborts
    env.sink.hold(FRAME_CYCLES + middle + 6_000)
    env.send_frame(seq, frames[21])
    item_f = seq
    seq += 1
    await env.source.idle.wait()
    await env.cycles(8)
    item = await aborted_frame(env, seq, frames[22], deadline, passes=3)
    seq += 1
    env.send_frame(seq, frames[23])  # waits for a free mask slot, then falls back in bypass
    seq += 1
    await env.wait_frame_quiet()
    last_three = [m for m, _ in env.board.history[-3:]]
    assert [m.seq for m in last_three] == [(item_f + k) & 0xFFFF for k in range(3)]
    assert [m.fallback for m in last_three] == [0, 1, 1]

    record = probe.records[-1]
    facts = record["at_abort"]
    assert facts["pass_active"] and facts["pass_layer"] == 3, f"abort outside the last layer's pass: {facts}"
    assert record["stalled_at_abort"], "the mask output was not stalled at the abort"
    assert record.get("stalled_at_mask"), "the mask output was not stalled when the fallback mask was written"
    check_late_abort(record)
    figures = {"last_attention": frame_figures(env, probe, deadline, item)}
    await restore(env, image, reset_deadline)
    seq = await run_frames(env, frames[24:27], seq)

    await expect_counters(env, ["EvKvCe", "EvKvUe", "EvDeadline"])
    probe.check(1)
    check_one_mask_per_frame(env)
    write_figures("abort_mask_stalled", figures)
    env.check()


# CORRECTED WEIGHT STREAM
@cocotb.test()
async def abort_in_corrected_weight_command(dut):
    """Every line of layer 1's W1 holds a corrected word, and the deadline expires halfway through
    that command: the stream and the queued write-backs do not hold the drain."""
    frames = stimulus.features("tones_b")
    image = stimulus.weights_image("b")
    env = await start_env(dut, bound_cycles=2 * LOAD_CYCLES + 20 * FRAME_CYCLES)
    reset_deadline = env.regs.get("LNTL_DEADLINE_RESET")
    await env.set_scrub(False)
    await env.load(image, expect_ok=True)
    seq = await run_frames(env, frames[:4], 0x7C00)

    first_line = LAYER_BASE + LAYER_LINES + OFF_W1
    stream = env.block.u_wmem.u_stream
    marks = await timeline(env, seq, frames[4], stream.cmd_pop, lambda: int(stream.read_line_o.value))
    seq += 1
    starts = [cycle for cycle, value, line in marks if value == 1 and line == first_line]
    assert starts, f"no read of W1 line {first_line} seen"
    deadline = starts[0] + FFN_LINES - 1  # halfway, at one line every second cycle
    env.log.info("W1 of layer 1 starts %d cycles after dispatch, deadline %d", starts[0], deadline)

    def stream_phase():
        return {
            "active": int(stream.active.value),
            "line": int(stream.line.value),
            "write_backs": int(env.block.u_wmem.u_scrub.wb_count.value),
        }

    probe = AbortProbe(env, snapshot=stream_phase)
    for line in range(first_line, first_line + FFN_LINES):
        env.inject_weight(line, single(line % 4))
    before = (await env.counters())["EvWCe"]
    item = await aborted_frame(env, seq, frames[5], deadline, passes=2)
    seq += 1
    await env.wait_frame_quiet()
    lat_last = await env.read("LAT_LAST")
    corrected = (await env.counters())["EvWCe"] - before
    mask, _ = env.board.history[-1]
    assert mask.seq == item.tag & 0xFFFF and mask.fallback, f"mask {mask.seq:#06x} of the aborted frame"

    record = probe.records[-1]
    facts = record["at_abort"]
    assert facts["active"] and first_line < facts["line"] < first_line + FFN_LINES, (
        f"abort outside the W1 command: {facts}"
    )
    assert corrected > 0, "no corrected weight word counted before the abort"
    check_late_abort(record)
    figures = {"corrected_weight_command": frame_figures(env, probe, deadline, item, lat_last)}
    figures["corrected_weight_command"]["corrected_words"] = corrected
    env.log.info("corrected weight command: %s", figures)

    # the reload rewrites every line, so the later frames read clean weights again
    await restore(env, image, reset_deadline)
    seq = await run_frames(env, frames[6:9], seq)

    await expect_counters(env, ["EvDeadline", "EvWUe"])
    probe.check(1)
    check_one_mask_per_frame(env)
    write_figures("abort_weight_command", figures)
    env.check()
