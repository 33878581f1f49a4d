import json
import logging
import zlib
from pathlib import Path

from cocotb.triggers import Event, First, ReadOnly, RisingEdge
from lntl_model import EVENTS as MODEL_EVENTS
from lntl_model import Engine

from apb import ApbDriver
from axi_mem import AxiReadMemory
from axis import AxisSink, AxisSource, frame_beats, padded_features
from clock_reset import ClockReset
from ram_access import RamAccess
from regs import RegisterMap
from scoreboard import MaskScoreboard
from watchdog import Watchdog

LOAD_BASE = 0x4000_0000
LOAD_POLL = 256
LOAD_BOUND = 120_000
RESET_QUIET = ("s_axis_feat_tready", "m_axis_mask_tvalid", "m_axi_arvalid", "m_axi_rready", "s_apb_pready", "irq_o")
# KV frame-end work after the commit or skip handshake, in cycles: 10 + 5 Q + 72 B with a full
# write-back queue (Q = 8) and every page a frame reads retired (B = 32)
KV_FRAME_END_BOUND = 10 + 5 * 8 + 72 * 32


class TopEnv:
    """dut is the testbench shell (lntl_attn_tb, with the block as u_dut) or the block itself."""

    def __init__(self, dut, engine, seed=1, registers=None):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{dut._name}.env")
        shell = dut._name != "lntl_attn"
        self.block = dut.u_dut if shell else dut
        self.clock_reset = ClockReset(dut, own_clock=shell)
        self.source = AxisSource(dut, self.clock_reset, seed=seed)
        self.sink = AxisSink(dut, self.clock_reset, seed=seed + 1)
        self.memory = AxiReadMemory(dut, self.clock_reset, seed=seed + 2)
        self.apb = ApbDriver(dut, self.clock_reset)
        self.ram = RamAccess(self.block)
        self.regs = registers if registers is not None else RegisterMap()
        self.board = MaskScoreboard(engine, self.log)
        self.sink.listeners.append(self.board.on_mask)
        self.sink.listeners.append(self._progress)
        self.watchdog = None
        self.mask_event = Event()

    def _progress(self, _mask):
        if self.watchdog is not None:
            self.watchdog.progress()
        self.mask_event.set()

    async def start(self, bound_cycles, stall_cycles=60_000):
        self.clock_reset.start()
        await self.clock_reset.reset()
        self.sink.start()
        self.memory.start()
        self.watchdog = Watchdog(
            self.clock_reset, bound_cycles, stall=stall_cycles, busy=lambda: self.board.outstanding() > 0
        ).start()

    # REGISTERS
    def reg(self, name):
        return self.regs.get(f"LNTL_{name}")

    def field(self, register, name):
        return self.regs.get(f"LNTL_{register}_{name}_MASK")

    async def read(self, name):
        return await self.apb.read(self.reg(name))

    async def write(self, name, value):
        await self.apb.write(self.reg(name), value)

    async def status(self):
        return await self.read("STATUS")

    async def counters(self):
        """Event counters by the model's event names."""
        out = {}
        for index, name in enumerate(MODEL_EVENTS):
            out[name] = await self.apb.read(self.regs.get("LNTL_COUNT_BASE") + 4 * index)
        return out

    async def clear_counters(self):
        for index in range(len(MODEL_EVENTS)):
            await self.apb.write(self.regs.get("LNTL_COUNT_BASE") + 4 * index, 0)

    async def clear_errors(self, records_allowed=False):
        """Empty the log, clear counters, IRQ_STATUS and LOG_LOST, and start the model's counts and log afresh."""
        records = await self.drain_log()
        assert records_allowed or not records, f"records before the injection: {records}"
        await self.clear_counters()
        await self.write("IRQ_STATUS", 0xFFFF_FFFF)
        await self.write("LOG_LOST", 0)
        self.board.settle()
        for candidate in self.board.candidates:
            for name in candidate.counters:
                candidate.counters[name] = 0
            candidate.log.clear()

    async def compare_counters(self, names=None, engine=None):
        """Counters in the registers against the model's; returns the differences."""
        engine = engine or self.board.engine
        seen = await self.counters()
        differences = {}
        for name in names or MODEL_EVENTS:
            if seen[name] != engine.counters[name]:
                differences[name] = (seen[name], engine.counters[name])
        return seen, differences

    async def set_deadline(self, cycles):
        await self.write("DEADLINE", cycles)

    async def host_flush(self):
        await self.write("CTRL", self.field("CTRL", "FLUSH"))

    async def set_scrub(self, enable, interval=None):
        if interval is not None:
            await self.write("SCRUB_INTERVAL", interval)
        await self.write("CTRL", self.field("CTRL", "SCRUB_EN") if enable else 0)

    # ERROR LOG
    async def pop_record(self):
        """Oldest log record by the model's event names, or None when the log is empty."""
        word0 = await self.read("LOG_DATA0")
        word1 = await self.read("LOG_DATA1")

        def take(word, register, name):
            return (word & self.field(register, name)) >> self.regs.get(f"LNTL_{register}_{name}_SHIFT")

        if not take(word0, "LOG_DATA0", "VALID"):
            return None
        return {
            "kind": MODEL_EVENTS[take(word0, "LOG_DATA0", "KIND")],
            "layer": take(word0, "LOG_DATA0", "LAYER"),
            "where": take(word0, "LOG_DATA0", "WHERE"),
            "word": take(word0, "LOG_DATA0", "WORD"),
            "seq": take(word1, "LOG_DATA1", "SEQ"),
            "valid1": take(word1, "LOG_DATA1", "VALID"),
        }

    async def drain_log(self, limit=16):
        """Pop every record; returns them oldest first."""
        records = []
        while await self.read("LOG_COUNT"):
            record = await self.pop_record()
            assert record is not None, "LOG_COUNT is not zero but LOG_DATA0 has no VALID"
            records.append(record)
            assert len(records) <= limit, f"log still not empty after {limit} pops"
        return records

    async def wait_interrupt(self, bound, step=8):
        """Cycles until irq_o is high, polled every `step` cycles; fails after `bound` cycles."""
        start = self.clock_reset.cycle()
        while not int(self.dut.irq_o.value):
            waited = self.clock_reset.cycle() - start
            assert waited < bound, f"irq_o stayed low for {waited} cycles"
            await self.clock_reset.cycles(step)
        return self.clock_reset.cycle() - start

    # WEIGHT LOAD
    async def start_load(self, image, crc=None, base=LOAD_BASE, error_addresses=(), scrub=False):
        """Program and start a load through AXI; the model sees the load start here.

        The CTRL write that starts the load also writes SCRUB_EN, set only when `scrub` is."""
        crc = image_crc(image) if crc is None else crc
        self.memory.load_image(base, image)
        self.memory.error_addresses = set(error_addresses)
        done = self.field("IRQ", "LOAD_DONE") | self.field("IRQ", "LOAD_FAIL")
        await self.write("IRQ_STATUS", done)
        await self.write("LOAD_ADDR", base)
        await self.write("CRC_EXPECT", crc)
        self.board.call("start_load")
        await self.write("CTRL", self.field("CTRL", "LOAD") | (self.field("CTRL", "SCRUB_EN") if scrub else 0))
        self.load_started = self.clock_reset.cycle()
        return crc

    async def wait_load(self, bound=LOAD_BOUND):
        """Poll STATUS until the load has been seen busy and is no longer; returns (ok, cycles).

        ok is WEIGHTS_VALID without LOAD_FAILED. The interrupt status must agree with it.
        """
        done = self.field("IRQ", "LOAD_DONE")
        fail = self.field("IRQ", "LOAD_FAIL")
        busy = self.field("STATUS", "LOAD_BUSY") | self.field("STATUS", "LOAD_PENDING")
        seen_busy = False
        waited = 0
        while waited < bound:
            status = await self.status()
            if status & busy:
                seen_busy = True
            elif seen_busy:
                break
            await self.clock_reset.wait(LOAD_POLL)
            waited += LOAD_POLL
        else:
            raise AssertionError(f"weight load did not end within {bound} cycles (busy seen: {seen_busy})")
        cycles = self.clock_reset.cycle() - self.load_started
        ok = bool(status & self.field("STATUS", "WEIGHTS_VALID")) and not status & self.field("STATUS", "LOAD_FAILED")
        irq = await self.read("IRQ_STATUS")
        expected_bit = done if ok else fail
        if not irq & expected_bit or irq & (done | fail) == done | fail:
            self.board.error(f"IRQ_STATUS {irq:#x} after a load that {'passed' if ok else 'failed'}")
        await self.write("IRQ_STATUS", done | fail)
        return ok, cycles

    async def load(self, image, crc=None, base=LOAD_BASE, error_addresses=(), expect_ok=None, scrub=False):
        """Load weights through AXI while no frame is in flight and check the outcome with the model."""
        assert self.board.outstanding() == 0, "load while frames are in flight"
        crc = await self.start_load(image, crc, base, error_addresses, scrub)
        ok, cycles = await self.wait_load()
        axi_error = self.memory.error_beats_sent > 0
        self.board.call("finish_load", image, crc, axi_error)
        model_ok = self.board.settle()[0]
        self.log.info("load of %d bytes took %d cycles, ok %s (model %s)", len(image), cycles, ok, model_ok)
        assert ok == model_ok, f"load outcome {ok}, model {model_ok}"
        if expect_ok is not None:
            assert ok == expect_ok, f"load outcome {ok}, expected {expect_ok}"
        if not error_addresses:
            assert self.memory.image_fetched_once(), "loader did not read every image beat exactly once"
        return ok

    # ERROR INJECTION
    def inject_kv(self, half, page, line, positions):
        """Flip bits (0..287 of the ECC line) in the KV RAM model and in every model branch."""
        data_bits = [p for p in positions if p < 256]
        check_bits = [p - 256 for p in positions if p >= 256]
        self.board.settle()
        ram = self.board.engine.kv.k_ram if half == "k" else self.board.engine.kv.v_ram
        if self.ram.read_kv(half, page, line) != ram.get((page, line), (0, 0)):
            self.log.warning("KV %s page %d line %d differs from the model before injection", half, page, line)
        self.ram.flip_kv(half, page, line, positions)
        for candidate in self.board.candidates:
            candidate.inject_kv(half, page, line, data_bits, check_bits)
        self.log.info("flipped %s in KV %s page %d line %d", positions, half, page, line)

    def inject_weight(self, line, positions):
        """Flip bits (0..287 of the ECC line) in a weight RAM line and in every model branch."""
        data_bits = [p for p in positions if p < 256]
        check_bits = [p - 256 for p in positions if p >= 256]
        self.board.settle()
        if self.ram.read_weight(line) != self.board.engine.wgt_ram.get(line):
            self.log.warning("weight line %d differs from the model before injection", line)
        self.ram.flip_weight(line, positions)
        for candidate in self.board.candidates:
            candidate.inject_weight(line, data_bits, check_bits)
        self.log.info("flipped %s in weight line %d", positions, line)

    # RESET
    async def reset_block(self, cycles=None):
        """Reset in mid-traffic: check that no port takes a transfer while rst_ni is low.

        TVALID falls in the same cycle as rst_ni, because AXI4-Stream lets a source withdraw a beat
        only in reset."""
        dut = self.dut
        clk = self.clock_reset.clk
        cycles = self.clock_reset.reset_length() if cycles is None else cycles
        self.sink.stop()
        await RisingEdge(clk)
        self.source.flush()
        self.clock_reset.rst_n.value = 0
        for listener in self.clock_reset.reset_listeners:
            listener()
        self.board.reset()
        await RisingEdge(clk)
        for cycle in range(cycles):
            await RisingEdge(clk)
            await ReadOnly()
            for name in RESET_QUIET:
                if int(getattr(dut, name).value):
                    self.board.error(f"{name} high in reset cycle {cycle}")
        await RisingEdge(clk)
        self.clock_reset.rst_n.value = 1
        self.sink.restart()

    async def wait_frame_quiet(self, extra=256):
        """Wait for every mask, then for STATUS.FRAME_BUSY low, then for the KV cache's frame-end work.

        FRAME_BUSY falls at the handoff, which is also the commit or skip handshake, and no register
        shows the write-backs and retirement copies that follow it. The wait after FRAME_BUSY is
        therefore at least the specification's frame-end bound."""
        await self.wait_idle()
        busy = self.field("STATUS", "FRAME_BUSY")
        for _ in range(200):
            if not (await self.status()) & busy:
                break
            await self.clock_reset.wait(64)
        else:
            raise AssertionError("STATUS.FRAME_BUSY stuck after the last mask")
        await self.clock_reset.wait(max(extra, KV_FRAME_END_BOUND))
        self.board.settle()

    # FRAMES
    def send_frame(self, seq, features, shape="good", count=4, extra=0, variants=None, **model_args):
        beats = frame_beats(seq, features, shape, count, extra)
        if shape != "good":
            model_args.setdefault("bad", True)
        self.board.frame(seq, padded_features(features, shape, count), variants=variants, **model_args)
        return self.source.send(beats, tag=seq)

    async def wait_masks(self, count=None):
        """Wait until every queued frame has its mask (or `count` masks have been seen)."""
        while True:
            if count is None and self.board.outstanding() == 0 and self.source.idle.is_set():
                break
            if count is not None and self.board.masks_seen >= count:
                break
            self.mask_event.clear()
            if count is None and not self.source.idle.is_set():
                await First(self.mask_event.wait(), self.source.idle.wait())
            else:
                await self.mask_event.wait()
        await RisingEdge(self.clock_reset.clk)

    async def wait_idle(self):
        await self.source.idle.wait()
        await self.wait_masks()

    # CHECKS
    def check(self):
        """Fail on every recorded protocol or scoreboard error."""
        problems = self.sink.errors + self.memory.errors
        if self.board.remote is not None and self.board.outstanding() == 0:
            self.board.attach()
        for text in problems[:10]:
            self.log.error(text)
        self.board.check_done()
        assert not problems, f"{len(problems)} protocol errors, first: {problems[0]}"
        if self.watchdog is not None:
            self.watchdog.stop()

    async def cycles(self, count):
        await self.clock_reset.wait(count)


def weight_record(entry):
    """A weight record of the model's log in the form of TopEnv.pop_record."""
    kind, layer, _page, _half, line, word, seq = entry
    return {"kind": kind, "layer": layer, "where": line or 0, "word": word or 0, "seq": (seq or 0) & 0xFFFF,
            "valid1": 1}


def image_crc(image):
    return zlib.crc32(bytes(image)) & 0xFFFF_FFFF


async def start_env(dut, bound_cycles, seed=1, stall_cycles=60_000):
    """Environment with a fresh model after a reset of the block."""
    env = TopEnv(dut, Engine(), seed=seed)
    await env.start(bound_cycles, stall_cycles)
    return env


def write_figures(name, figures, path="top_figures.json"):
    """Merge a test's figures into the results file of the build folder."""
    target = Path(path)
    data = json.loads(target.read_text()) if target.exists() else {}
    data[name] = figures
    target.write_text(json.dumps(data, indent=2, sort_keys=True) + "\n")
