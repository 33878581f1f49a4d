import collections
import zlib

import cocotb
from cocotb.triggers import RisingEdge, Timer

import lntl_model
import stimulus
from axis import BEATS, Beat, feature_beat_data, frame_beats, padded_features
from ram_access import kv_line_of, word_bit
from top_env import LOAD_BASE, start_env

FRAME_CYCLES = 13_000
LOAD_CYCLES = 40_000
SHORT_BOUND = 60_000
BEAT = 4  # script cycle of the stray R beat in timing sweeps
SWEEP = 14
APB_WORDS = 1024
RESP_OKAY = 0

RO, RW, W1C, WC = "RO", "RW", "W1C", "WC"

# cycles a fallback frame may take from its last beat to its mask, a bound of this bench only
FALLBACK_CYCLES = 2_000
# pipeline hops allowed between the ports and the LAT_LAST counter, a bound of this bench only
LATENCY_SLACK = 64


# REGISTER TABLE
class Reg:
    def __init__(self, name, offset, access, reset, bits=0xFFFF_FFFF):
        self.name = name
        self.offset = offset
        self.access = access
        self.reset = reset
        self.bits = bits


def register_table(env):
    regs = env.regs
    get = regs.get
    irq_bits = 0
    for name in ("ERROR", "LOAD_DONE", "LOAD_FAIL", "BYPASS", "FRAME"):
        irq_bits |= get(f"LNTL_IRQ_{name}_MASK")
    table = [
        Reg("ID", get("LNTL_ID"), RO, get("LNTL_ID_VALUE")),
        Reg("CTRL", get("LNTL_CTRL"), RW, 0, get("LNTL_CTRL_SCRUB_EN_MASK")),
        Reg("STATUS", get("LNTL_STATUS"), RO, get("LNTL_STATUS_BYPASS_MASK")),
        Reg("DEADLINE", get("LNTL_DEADLINE"), RW, get("LNTL_DEADLINE_RESET"), get("LNTL_DEADLINE_CYCLES_MASK")),
        Reg("LOAD_ADDR", get("LNTL_LOAD_ADDR"), RW, 0, get("LNTL_LOAD_ADDR_ADDR_MASK")),
        Reg("CRC_EXPECT", get("LNTL_CRC_EXPECT"), RW, 0),
        Reg("CRC_VALUE", get("LNTL_CRC_VALUE"), RO, 0),
        Reg(
            "SCRUB_INTERVAL",
            get("LNTL_SCRUB_INTERVAL"),
            RW,
            get("LNTL_SCRUB_INTERVAL_RESET"),
            get("LNTL_SCRUB_INTERVAL_CYCLES_MASK"),
        ),
        Reg("IRQ_STATUS", get("LNTL_IRQ_STATUS"), W1C, 0, irq_bits),
        Reg("IRQ_ENABLE", get("LNTL_IRQ_ENABLE"), RW, 0, irq_bits),
        Reg("FRAME_SEQ", get("LNTL_FRAME_SEQ"), RO, 0),
    ]
    for k in range(16):
        table.append(Reg(f"COUNT{k}", get("LNTL_COUNT_BASE") + 4 * k, WC, 0))
    table += [
        Reg("LOG_COUNT", get("LNTL_LOG_COUNT"), RO, 0),
        Reg("LOG_DATA0", get("LNTL_LOG_DATA0"), RO, 0),
        Reg("LOG_DATA1", get("LNTL_LOG_DATA1"), RO, 0),
        Reg("LOG_LOST", get("LNTL_LOG_LOST"), WC, 0),
        Reg("LAT_LAST", get("LNTL_LAT_LAST"), RO, 0),
        Reg("LAT_WORST", get("LNTL_LAT_WORST"), RO, 0),
        Reg("MAC_BUSY", get("LNTL_MAC_BUSY"), RO, 0),
        Reg("PHASE_CYCLES", get("LNTL_PHASE_CYCLES"), RO, 0),
        Reg("FRAMES", get("LNTL_FRAMES"), RO, 0),
    ]
    return table


# CYCLE SCRIPTS
class Transfer:
    def __init__(self, setup, addr, write, data, strb, prot):
        self.setup = setup
        self.addr = addr
        self.write = write
        self.data = data
        self.strb = strb
        self.prot = prot
        self.rdata = None
        self.slverr = None
        self.ready = None

    @property
    def access(self):
        return self.setup + 1


class Script:
    """Drives chosen inputs in chosen cycles and samples the outputs of every cycle.

    Cycle 0 starts at the first rising edge after run() is called. An APB transfer set up in
    cycle s has its access phase in s + 1, which is where PREADY, PRDATA and PSLVERR are taken.
    """

    SAMPLED = (
        "s_apb_pready",
        "s_apb_pslverr",
        "irq_o",
        "m_axi_rready",
        "m_axi_arvalid",
        "s_axis_feat_tready",
        "m_axis_mask_tvalid",
    )

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.release = collections.defaultdict(dict)
        self.drive = collections.defaultdict(dict)
        self.transfers = []
        self.samples = []
        self.r_beats = []
        self.feature_beats = []

    def at(self, cycle, name, value):
        self.drive[cycle][name] = value

    def apb(self, setup, addr, write=False, data=0, strb=0xF, prot=0):
        values = {
            "s_apb_psel": 1,
            "s_apb_penable": 0,
            "s_apb_pwrite": int(write),
            "s_apb_paddr": addr,
            "s_apb_pwdata": data if write else 0,
            "s_apb_pstrb": strb if write else 0,
            "s_apb_pprot": prot,
        }
        self.drive[setup].update(values)
        self.drive[setup + 1]["s_apb_penable"] = 1
        self.release[setup + 2].update({"s_apb_psel": 0, "s_apb_penable": 0})
        transfer = Transfer(setup, addr, write, data, strb, prot)
        self.transfers.append(transfer)
        return transfer

    def read(self, setup, addr):
        return self.apb(setup, addr)

    def write(self, setup, addr, data, strb=0xF):
        return self.apb(setup, addr, True, data, strb)

    def r_beat(self, cycle, data=0x0123_4567_89AB_CDEF):
        """A stray R beat: the loader holds RREADY high while no load runs."""
        self.drive[cycle].update(
            {"m_axi_rvalid": 1, "m_axi_rdata": data, "m_axi_rlast": 1, "m_axi_rresp": RESP_OKAY, "m_axi_rid": 0}
        )
        self.release[cycle + 1].update({"m_axi_rvalid": 0, "m_axi_rlast": 0})
        self.r_beats.append(cycle)

    def short_frame(self, cycle, seq, data):
        """A one-beat feature frame (TLAST on its first beat), for a FRAME_BAD record."""
        self.drive[cycle].update(
            {"s_axis_feat_tvalid": 1, "s_axis_feat_tdata": data, "s_axis_feat_tuser": seq, "s_axis_feat_tlast": 1}
        )
        self.release[cycle + 1].update({"s_axis_feat_tvalid": 0, "s_axis_feat_tlast": 0})
        self.feature_beats.append(cycle)

    async def run(self, length):
        dut = self.dut
        clk = self.env.clock_reset.clk
        await RisingEdge(clk)
        for cycle in range(length):
            values = dict(self.release.get(cycle, {}))
            values.update(self.drive.get(cycle, {}))
            for name, value in values.items():
                getattr(dut, name).value = value
            await RisingEdge(clk)
            sample = {name: int(getattr(dut, name).value) for name in self.SAMPLED}
            sample["s_apb_prdata"] = dut.s_apb_prdata.value.to_unsigned()
            self.samples.append(sample)
        for name, value in self.release.get(length, {}).items():
            getattr(dut, name).value = value
        for transfer in self.transfers:
            if transfer.access < length:
                sample = self.samples[transfer.access]
                transfer.ready = sample["s_apb_pready"]
                transfer.rdata = sample["s_apb_prdata"]
                transfer.slverr = sample["s_apb_pslverr"]
        for cycle in self.r_beats:
            if cycle < length and not self.samples[cycle]["m_axi_rready"]:
                raise AssertionError(f"stray R beat in script cycle {cycle} met RREADY low")
        for cycle in self.feature_beats:
            if cycle < length and not self.samples[cycle]["s_axis_feat_tready"]:
                raise AssertionError(f"feature beat in script cycle {cycle} met TREADY low")
        return self

    def column(self, name):
        return [sample[name] for sample in self.samples]

    def first_high(self, name, start=0):
        for cycle in range(start, len(self.samples)):
            if self.samples[cycle][name]:
                return cycle
        return None


def no_wait(transfers):
    for transfer in transfers:
        assert transfer.ready == 1, f"PREADY low in the access phase of {transfer.addr:#05x} (no wait state expected)"


async def apb(env, addr, write=False, data=0, strb=0xF, prot=0):
    """One transfer through a script; returns (prdata, pslverr)."""
    script = Script(env)
    transfer = script.apb(0, addr, write, data, strb, prot)
    await script.run(3)
    no_wait([transfer])
    return transfer.rdata, transfer.slverr


async def read(env, name):
    data, error = await apb(env, env.reg(name))
    assert not error, f"PSLVERR on a read of {name}"
    return data


async def write(env, name, value, strb=0xF):
    _, error = await apb(env, env.reg(name), True, value, strb)
    assert not error, f"PSLVERR on a write of {name}"


async def read_offset(env, offset):
    data, error = await apb(env, offset)
    assert not error, f"PSLVERR on a read of {offset:#05x}"
    return data


async def burst(env, transfers, spacing=2):
    """Back-to-back transfers (setup right after the previous access); returns the Transfers."""
    script = Script(env)
    out = []
    for index, (addr, is_write, data, strb) in enumerate(transfers):
        out.append(script.apb(spacing * index, addr, is_write, data, strb))
    await script.run(spacing * len(transfers) + 2)
    no_wait(out)
    return out


async def snapshot(env, table):
    reads = await burst(env, [(reg.offset, False, 0, 0) for reg in table if reg.name != "LOG_DATA1"])
    names = [reg.name for reg in table if reg.name != "LOG_DATA1"]
    for name, transfer in zip(names, reads):
        assert not transfer.slverr, f"PSLVERR on a read of {name}"
    return {name: transfer.rdata for name, transfer in zip(names, reads)}


async def stray_beats(env, cycles, length=None):
    """Stray R beats in the given script cycles; the model counts them."""
    script = Script(env)
    for cycle in cycles:
        script.r_beat(cycle)
    await script.run(length or max(cycles) + 4)
    env.board.call("stray_r", len(cycles))
    return script


def count_offset(env, kind):
    return env.regs.get("LNTL_COUNT_BASE") + 4 * env.regs.get(f"LNTL_EV_{kind}")


def stray_at(env, script, cycle):
    script.r_beat(cycle)
    env.board.call("stray_r")


class ShortFrames:
    """One-beat frames with consecutive sequence numbers; the model sees each as a bad frame."""

    def __init__(self, env, first_seq, seed):
        self.env = env
        self.seq = first_seq
        self.frames = iter(noise(seed, 64))

    def at(self, script, cycle):
        feat = next(self.frames)
        self.env.board.frame(self.seq, padded_features(feat, "early", 1), bad=True)
        script.short_frame(cycle, self.seq, feature_beat_data(feat, 0))
        self.seq += 1


async def change_cycle(env, offset, restore, stimulus=stray_at):
    """Cycle at whose end an event caused in cycle BEAT changes a register, found by reads set up in later
    cycles (a read returns the setup-phase value). Returns the cycle and the values read."""
    values = []
    for setup in range(BEAT, BEAT + SWEEP):
        await restore()
        script = Script(env)
        stimulus(env, script, BEAT)
        transfer = script.read(setup, offset)
        await script.run(setup + 3)
        values.append(transfer.rdata)
    await restore()
    changed = [index for index, value in enumerate(values) if value != values[0]]
    assert changed and values[changed[0]:] == [values[-1]] * (SWEEP - changed[0]), f"no single change: {values}"
    return BEAT + changed[0] - 1, values


async def empty_log(env):
    records = []
    for _ in range(20):
        if not await read(env, "LOG_COUNT"):
            return records
        records.append(await pop_record(env))
    raise AssertionError("error log did not empty after 20 pops")


async def pop_record(env):
    word0 = await read(env, "LOG_DATA0")
    word1 = await read(env, "LOG_DATA1")
    return word0, word1


def record_fields(env, word0, word1):
    get = env.regs.get

    def field(word, register, name):
        mask = get(f"LNTL_{register}_{name}_MASK")
        return (word & mask) >> get(f"LNTL_{register}_{name}_SHIFT")

    return {
        "valid0": field(word0, "LOG_DATA0", "VALID"),
        "valid1": field(word1, "LOG_DATA1", "VALID"),
        "kind": field(word0, "LOG_DATA0", "KIND"),
        "layer": field(word0, "LOG_DATA0", "LAYER"),
        "word": field(word0, "LOG_DATA0", "WORD"),
        "where": field(word0, "LOG_DATA0", "WHERE"),
        "seq": field(word1, "LOG_DATA1", "SEQ"),
    }


def expected_record(env, kind, where, seq):
    return {
        "valid0": 1,
        "valid1": 1,
        "kind": env.regs.get(f"LNTL_EV_{kind}"),
        "layer": 0,
        "word": 0,
        "where": where,
        "seq": seq,
    }


async def expect_counters(env, names=None):
    env.board.settle()
    seen, differences = await env.compare_counters(names)
    assert not differences, f"event counters differ (seen, model): {differences}"
    return seen


async def clear_counter(env, kind, value=0):
    """Clear a counter by a write; the model's count follows."""
    await apb(env, count_offset(env, kind), True, value)
    env.board.settle()
    model_name = "Ev" + "".join(part.capitalize() for part in kind.split("_"))
    for candidate in env.board.candidates:
        candidate.counters[model_name] = 0


async def clear_irq(env):
    await write(env, "IRQ_STATUS", 0xFFFF_FFFF)


def noise(seed, count):
    return stimulus.noise_frames(seed, count)


# RESET VALUES AND ACCESS TYPES
@cocotb.test()
async def register_reset_values(dut):
    """Every register reads its reset value from a random start state, with no wait state."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    table = register_table(env)
    assert int(dut.irq_o.value) == 0, "irq_o high after reset"
    reads = await burst(env, [(reg.offset, False, 0, 0) for reg in table])
    wrong = []
    for reg, transfer in zip(table, reads):
        if transfer.slverr:
            wrong.append(f"{reg.name}: PSLVERR on read")
        elif transfer.rdata != reg.reset:
            wrong.append(f"{reg.name}: {transfer.rdata:#010x}, reset value {reg.reset:#010x}")
    assert not wrong, "reset values: " + "; ".join(wrong)

    # address bits 1:0 are ignored
    for low in range(1, 4):
        ident = await read_offset(env, env.reg("ID") + low)
        deadline = await read_offset(env, env.reg("DEADLINE") + low)
        assert ident == env.regs.get("LNTL_ID_VALUE"), f"ID at offset {low} read {ident:#x}"
        assert deadline == env.regs.get("LNTL_DEADLINE_RESET"), f"DEADLINE at offset {low} read {deadline}"

    # no source sets an interrupt on its own after reset
    await env.cycles(500)
    assert await read(env, "IRQ_STATUS") == 0, "IRQ_STATUS set with no event after reset"
    assert await read(env, "STATUS") == env.regs.get("LNTL_STATUS_BYPASS_MASK")
    env.check()


@cocotb.test()
async def register_access(dut):
    """Read-write fields, read-only writes with PSLVERR, unmapped addresses, PSTRB lanes and PPROT."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    table = register_table(env)
    errors = []

    # READ-WRITE FIELDS
    for reg in (r for r in table if r.access == RW):
        patterns = [0xFFFF_FFFF, 0x0000_0000, 0xA5A5_A5A5, 0x5A5A_5A5A]
        for pattern in patterns:
            value = pattern
            if reg.name == "CTRL":
                # LOAD would start a weight load and FLUSH would mark the next frame
                value &= ~(env.field("CTRL", "LOAD") | env.field("CTRL", "FLUSH"))
            _, error = await apb(env, reg.offset, True, value)
            got = await read_offset(env, reg.offset)
            if error:
                errors.append(f"{reg.name}: PSLVERR on write")
            if got != value & reg.bits:
                errors.append(f"{reg.name}: wrote {value:#010x}, read {got:#010x}, expected {value & reg.bits:#010x}")
        await apb(env, reg.offset, True, reg.reset)

    # pulse bits of CTRL read 0
    _, error = await apb(env, env.reg("CTRL"), True, env.field("CTRL", "FLUSH"))
    got = await read(env, "CTRL")
    if error or got != 0:
        errors.append(f"CTRL after a FLUSH write read {got:#x} (PSLVERR {error})")

    # READ-ONLY REGISTERS
    before = await snapshot(env, table)
    for reg in (r for r in table if r.access == RO):
        _, error = await apb(env, reg.offset, True, ~reg.reset & 0xFFFF_FFFF)
        if not error:
            errors.append(f"{reg.name}: no PSLVERR on a write to a read-only register")
        _, error = await apb(env, reg.offset, True, 0xFFFF_FFFF, strb=0)
        if not error:
            errors.append(f"{reg.name}: no PSLVERR on a write with no strobe to a read-only register")
    after = await snapshot(env, table)
    changed = {name: (before[name], after[name]) for name in before if before[name] != after[name]}
    if changed:
        errors.append(f"writes to read-only registers changed {changed}")

    # UNMAPPED ADDRESSES
    mapped = {reg.offset for reg in table}
    unmapped = [4 * word for word in range(APB_WORDS) if 4 * word not in mapped]
    chunk = 64
    missing = []
    for start in range(0, len(unmapped), chunk):
        part = unmapped[start:start + chunk]
        transfers = []
        for offset in part:
            transfers.append((offset, False, 0, 0))
            transfers.append((offset | 3, True, 0xFFFF_FFFF, 0xF))
        done = await burst(env, transfers)
        missing += [f"{t.addr:#05x} {'write' if t.write else 'read'}" for t in done if not t.slverr]
    if missing:
        errors.append(f"{len(missing)} unmapped transfers without PSLVERR, first {missing[:4]}")
    after_unmapped = await snapshot(env, table)
    changed = {name: (after[name], after_unmapped[name]) for name in after if after[name] != after_unmapped[name]}
    if changed:
        errors.append(f"writes to unmapped addresses changed {changed}")

    # PSTRB LANES
    crc = env.reg("CRC_EXPECT")
    for strb in range(16):
        base, data = 0x1122_3344, 0xAABB_CCDD
        await apb(env, crc, True, base)
        _, error = await apb(env, crc, True, data, strb)
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        expected = (base & ~lanes | data & lanes) & 0xFFFF_FFFF
        got = await read(env, "CRC_EXPECT")
        if error or got != expected:
            errors.append(f"CRC_EXPECT PSTRB {strb:04b}: read {got:#010x}, expected {expected:#010x}")
    for name, base, data, strb in (
        ("DEADLINE", 0x000F_1234, 0x0005_ABCD, 0b0100),
        ("DEADLINE", 0x000F_1234, 0x0005_ABCD, 0b0011),
        ("LOAD_ADDR", 0x1234_5660, 0xFEDC_BA80, 0b1010),
        ("SCRUB_INTERVAL", 0x0000_1234, 0x0000_ABCD, 0b0010),
        ("IRQ_ENABLE", 0x0000_0000, 0x0000_001F, 0b1110),
    ):
        bits = next(reg.bits for reg in table if reg.name == name)
        await write(env, name, base)
        await write(env, name, data, strb)
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        expected = (base & ~lanes | data & lanes) & bits
        got = await read(env, name)
        if got != expected:
            errors.append(f"{name} PSTRB {strb:04b}: read {got:#010x}, expected {expected:#010x}")
        await write(env, name, next(reg.reset for reg in table if reg.name == name))

    # CTRL lanes: byte 0 holds every field, so a write without lane 0 changes and pulses nothing
    await apb(env, env.reg("CTRL"), True, 0x7, strb=0b1110)
    got = await read(env, "CTRL")
    status = await read(env, "STATUS")
    pending = env.field("STATUS", "LOAD_PENDING") | env.field("STATUS", "LOAD_BUSY")
    if got != 0 or status & pending:
        errors.append(f"CTRL write without lane 0: CTRL {got:#x}, STATUS {status:#x}")
    await apb(env, env.reg("CTRL"), True, 0x7, strb=0)
    status = await read(env, "STATUS")
    if await read(env, "CTRL") != 0 or status & pending:
        errors.append(f"CTRL write with no strobe changed CTRL or started a load (STATUS {status:#x})")

    # PPROT is ignored
    data, error = await apb(env, env.reg("ID"), prot=0b111)
    if error or data != env.regs.get("LNTL_ID_VALUE"):
        errors.append(f"ID read with PPROT 7 gave {data:#x} (PSLVERR {error})")
    _, error = await apb(env, crc, True, 0x600D_F00D, prot=0b101)
    if error or await read(env, "CRC_EXPECT") != 0x600D_F00D:
        errors.append("CRC_EXPECT write with PPROT 5 did not take")

    assert not errors, f"{len(errors)} access faults: " + " | ".join(errors[:12])
    env.check()


# INTERRUPTS
@cocotb.test()
async def interrupts(dut):
    """IRQ_STATUS sources, W1C, the enable mask, irq_o as the OR, and W1C against a set in one cycle."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    error_bit = env.field("IRQ", "ERROR")
    frame_bit = env.field("IRQ", "FRAME")
    done_bit = env.field("IRQ", "LOAD_DONE")

    # ERROR from a stray R beat, FRAME from a fallback mask
    await stray_beats(env, [2])
    assert await read(env, "IRQ_STATUS") == error_bit
    assert int(dut.irq_o.value) == 0, "irq_o high with IRQ_ENABLE 0"
    env.send_frame(0x0040, noise(5, 1)[0])
    await env.wait_frame_quiet()
    assert await read(env, "IRQ_STATUS") == error_bit | frame_bit

    # enable mask and the OR
    for enable, high in ((0, 0), (done_bit, 0), (error_bit, 1), (frame_bit, 1), (0x1F, 1), (done_bit | 0x8, 0)):
        script = Script(env)
        script.write(0, env.reg("IRQ_ENABLE"), enable)
        await script.run(4)
        irq = script.column("irq_o")
        # driven from the flops, so it follows the enable from the cycle after the write
        assert irq[2] == high and irq[3] == high, f"IRQ_ENABLE {enable:#x}: irq_o {irq}, expected {high}"

    # W1C of one bit leaves the other; a write of zeros or with no strobe clears nothing
    await write(env, "IRQ_ENABLE", error_bit | frame_bit)
    await write(env, "IRQ_STATUS", 0)
    await write(env, "IRQ_STATUS", 0x1F, strb=0)
    await write(env, "IRQ_STATUS", 0x1F, strb=0b1110)
    assert await read(env, "IRQ_STATUS") == error_bit | frame_bit
    await write(env, "IRQ_STATUS", error_bit)
    assert await read(env, "IRQ_STATUS") == frame_bit
    assert int(dut.irq_o.value) == 1
    await write(env, "IRQ_STATUS", frame_bit)
    assert await read(env, "IRQ_STATUS") == 0
    assert int(dut.irq_o.value) == 0

    # when the ERROR bit is set: irq_o rises in cycle rise, so the bit was set at the end of rise - 1
    await write(env, "IRQ_ENABLE", error_bit)
    await clear_irq(env)
    script = await stray_beats(env, [BEAT], length=BEAT + SWEEP)
    rise = script.first_high("irq_o")
    assert rise is not None, "irq_o did not rise after a stray R beat with ERROR enabled"
    env.log.info("stray R beat in cycle %d sets IRQ_STATUS.ERROR at the end of cycle %d", BEAT, rise - 1)
    assert all(script.column("irq_o")[rise:]), "irq_o fell with the ERROR bit set"

    # a read returns the setup-phase value
    for setup, expected in ((rise - 2, 0), (rise - 1, 0), (rise, error_bit)):
        await clear_irq(env)
        script = Script(env)
        script.r_beat(BEAT)
        transfer = script.read(setup, env.reg("IRQ_STATUS"))
        await script.run(rise + 4)
        env.board.call("stray_r")
        assert script.first_high("irq_o") == rise, "ERROR set in another cycle on a repeat"
        assert transfer.rdata & error_bit == expected, (
            f"IRQ_STATUS read set up in cycle {setup} (bit set at the end of {rise - 1}) gave {transfer.rdata:#x}"
        )

    # W1C in the cycle of the set keeps the bit
    for access, stays in ((rise - 2, True), (rise - 1, True), (rise, False)):
        await clear_irq(env)
        script = Script(env)
        script.r_beat(BEAT)
        script.write(access - 1, env.reg("IRQ_STATUS"), error_bit)
        await script.run(rise + 6)
        env.board.call("stray_r")
        irq = script.column("irq_o")
        kept = bool(await read(env, "IRQ_STATUS") & error_bit)
        if stays:
            assert kept and irq[rise + 1], (
                f"W1C with its access phase in cycle {access}, the bit set at the end of {rise - 1}: "
                f"bit cleared (irq_o {irq[rise - 1:rise + 3]})"
            )
        else:
            assert not kept and not irq[rise + 1], f"W1C in cycle {access} after the set did not clear the bit"
    await expect_counters(env, ["EvStrayR"])
    env.check()


# EVENT COUNTERS
@cocotb.test()
async def event_counters(dut):
    """Counters of events caused at the ports, clear by any write, and a clear in the cycle of an increment."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    frames = noise(21, 16)
    source = iter(frames)
    seq = 0x0200
    env.send_frame(seq, next(source))
    for shape, args in (("early", {"count": 1}), ("cut", {"count": 3}), ("no_last", {}), ("late", {"extra": 2})):
        seq += 1
        env.send_frame(seq, next(source), shape=shape, **args)
        seq += 1
        env.send_frame(seq, next(source))
    for gap in (5, 127, 128, 40_000, 0):
        seq = (seq + 1 + gap) & 0xFFFF
        env.send_frame(seq, next(source))
    await env.wait_frame_quiet()
    await stray_beats(env, [1, 2, 3, 4, 5, 6, 20])
    seen = await expect_counters(env, ["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvStrayR"])
    env.log.info("counters after port events: %s", {k: v for k, v in seen.items() if v})
    assert seen["EvStrayR"] == 7 and seen["EvFrameBad"] == 4

    # any written value clears, a write with no strobe does not
    offset = count_offset(env, "STRAY_R")
    await apb(env, offset, True, 0, strb=0)
    assert await read_offset(env, offset) == 7, "COUNT write with no strobe changed the counter"
    for kind, value in (("FRAME_BAD", 0xFFFF_FFFF), ("SEQ_GAP", 0x1234_5678), ("STRAY_R", 0)):
        await clear_counter(env, kind, value)
        got = await read_offset(env, count_offset(env, kind))
        assert got == 0, f"COUNT {kind} after a write of {value:#x} read {got}"

    # a write in the cycle of the increment leaves that cycle's event
    async def clear():
        await clear_counter(env, "STRAY_R")

    increment, reads = await change_cycle(env, offset, clear)
    env.log.info("COUNT STRAY_R reads set up from cycle %d: %s, so the increment is at the end of cycle %d",
                 BEAT, reads, increment)
    for access, expected in ((increment - 1, 1), (increment, 1), (increment + 1, 0)):
        script = Script(env)
        script.r_beat(BEAT)
        script.write(access - 1, offset, 0xFFFF_FFFF)
        await script.run(access + 6)
        env.board.call("stray_r")
        got = await read_offset(env, offset)
        assert got == expected, (
            f"COUNT write with its access phase in cycle {access}, the increment at the end of {increment}: "
            f"read {got}, expected {expected}"
        )
        await clear()

    # two increments in consecutive cycles and a clear in the second
    script = Script(env)
    script.r_beat(BEAT)
    script.r_beat(BEAT + 1)
    script.write(increment, offset, 0)
    await script.run(increment + 6)
    env.board.call("stray_r", 2)
    got = await read_offset(env, offset)
    assert got == 1, f"clear in the cycle of the second of two increments left {got}, expected 1"
    await expect_counters(env, ["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.log.info("COUNT saturation at 0xFFFFFFFF is not reached from the ports and is not checked here")
    env.check()


# ERROR LOG
@cocotb.test()
async def error_log(dut):
    """Record fields for ingress and loader events, pop order, depth, LOG_LOST and the read collisions."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    frames = iter(noise(31, 24))
    expected = []

    # empty log
    assert await pop_record(env) == (0, 0)
    assert await read(env, "LOG_COUNT") == 0

    def send(seq, shape="good", **args):
        env.send_frame(seq, next(frames), shape=shape, **args)

    def send_beats(seq, beats):
        feat = next(frames)
        data = [feature_beat_data(feat, b) for b in range(BEATS)]
        out = [Beat(data[b], seq, False) for b in range(BEATS)] + [Beat(x, seq, False) for x in beats]
        env.board.frame(seq, padded_features(feat), bad=True)
        env.source.send(out, tag=seq)

    send(0x0100)
    send(0x0105)
    expected.append(("SEQ_GAP", 4, 0x0105))
    send(0x0106, "early", count=1)
    expected.append(("FRAME_BAD", 1, 0x0106))
    send(0x0107, "cut", count=2)
    expected.append(("FRAME_BAD", 0x12, 0x0107))
    send(0x0108)
    send(0x0109, "no_last")
    expected.append(("FRAME_BAD", 0x0C, 0x0109))
    send(0x010A)
    send(0x010B, "late", extra=2)
    expected.append(("FRAME_BAD", 0x0C, 0x010B))
    send(0x010C)
    # a fourth beat without TLAST, one dropped beat, then a new number ends the dropping
    send_beats(0x010D, [0x77])
    expected.append(("FRAME_BAD", 0x0C, 0x010D))
    send(0x010E)
    send(0x010F, "early", count=3)
    expected.append(("FRAME_BAD", 3, 0x010F))
    send(0x0110 + 200)
    expected.append(("SEQ_FLUSH", 200, 0x0110 + 200))
    send(0x0110 + 200)
    expected.append(("SEQ_BACK", 0xFFFF & 0x1FFF, 0x0110 + 200))
    send(0x0111 + 200 + 10_000)
    expected.append(("SEQ_FLUSH", 10_000 & 0x1FFF, 0x0111 + 200 + 10_000))
    back = 0x0050
    gap = (back - (0x0112 + 200 + 10_000)) % 0x10000
    send(back)
    expected.append(("SEQ_BACK", gap & 0x1FFF, back))
    await env.wait_frame_quiet()
    frame_seq = await read(env, "FRAME_SEQ")
    assert frame_seq == back, f"FRAME_SEQ {frame_seq:#x} after the last frame {back:#x}"
    await stray_beats(env, [2])
    # a stray beat concerns no frame, so its SEQ is read as the last frame's number (FRAME_SEQ)
    expected.append(("STRAY_R", 0, back))
    assert await read(env, "LOG_COUNT") == len(expected)

    env.board.settle()
    model_kinds = [entry[0] for entry in env.board.engine.log]
    names = {"SEQ_GAP": "EvSeqGap", "SEQ_FLUSH": "EvSeqFlush", "SEQ_BACK": "EvSeqBack", "FRAME_BAD": "EvFrameBad",
             "STRAY_R": "EvStrayR"}
    assert model_kinds == [names[kind] for kind, _, _ in expected], f"model log {model_kinds}"

    # LOG_DATA0 alone does not pop, and a write to either word is refused without a pop
    for name in ("LOG_DATA0", "LOG_DATA1"):
        _, error = await apb(env, env.reg(name), True, 0xFFFF_FFFF)
        assert error, f"no PSLVERR on a write to {name}"
    oldest = await read(env, "LOG_DATA0")
    assert await read(env, "LOG_DATA0") == oldest
    assert await read(env, "LOG_COUNT") == len(expected)
    wrong = []
    for index, (kind, where, seq) in enumerate(expected):
        count = await read(env, "LOG_COUNT")
        got = record_fields(env, *await pop_record(env))
        want = expected_record(env, kind, where, seq)
        if count != len(expected) - index:
            wrong.append(f"LOG_COUNT {count} before pop {index}")
        if got != want:
            wrong.append(f"record {index}: {got}, expected {want}")
    assert not wrong, "; ".join(wrong[:6])
    assert await pop_record(env) == (0, 0)
    assert await read(env, "LOG_LOST") == 0

    # depth 16, the rest lost
    await stray_beats(env, [8 * k for k in range(20)])
    assert await read(env, "LOG_COUNT") == 16
    assert await read(env, "LOG_LOST") == 4
    await apb(env, env.reg("LOG_LOST"), True, 0, strb=0)
    assert await read(env, "LOG_LOST") == 4, "LOG_LOST write with no strobe cleared it"
    records = await empty_log(env)
    assert len(records) == 16 and all(
        record_fields(env, *r) == expected_record(env, "STRAY_R", 0, back) for r in records
    ), "records after an overflow"
    await write(env, "LOG_LOST", 0x55)
    assert await read(env, "LOG_LOST") == 0

    # every record is kept or counted lost, also for events in consecutive cycles
    await clear_counter(env, "STRAY_R")
    await stray_beats(env, list(range(1, 25)), length=60)
    kept = await read(env, "LOG_COUNT")
    lost = await read(env, "LOG_LOST")
    counted = await read_offset(env, count_offset(env, "STRAY_R"))
    env.log.info("24 stray beats in consecutive cycles: %d counted, %d records kept, %d lost", counted, kept, lost)
    assert counted == 24 and kept + lost == 24 and kept == 16, f"counted {counted}, kept {kept}, lost {lost}"
    await empty_log(env)
    await write(env, "LOG_LOST", 0)

    # the cycle a record arrives: it enters the log at its end
    async def drain():
        await empty_log(env)

    arrival, counts = await change_cycle(env, env.reg("LOG_COUNT"), drain)
    env.log.info("LOG_COUNT reads set up from cycle %d: %s, so the record arrives in cycle %d", BEAT, counts, arrival)

    # a record arriving after the setup phase of a LOG_DATA1 read of an empty log stays
    script = Script(env)
    script.r_beat(BEAT)
    late = script.read(arrival, env.reg("LOG_DATA1"))
    await script.run(arrival + 4)
    env.board.call("stray_r")
    count = await read(env, "LOG_COUNT")
    assert late.rdata == 0 and count == 1, f"LOG_DATA1 read of an empty log: {late.rdata:#x}, LOG_COUNT {count}"
    await empty_log(env)

    # pop of a full log in the arrival cycle: the new record is taken
    outcomes = []
    for access in (arrival - 1, arrival, arrival + 1):
        await stray_beats(env, [8 * k for k in range(16)])
        await write(env, "LOG_LOST", 0)
        script = Script(env)
        script.r_beat(BEAT)
        script.read(access - 3, env.reg("LOG_DATA0"))
        script.read(access - 1, env.reg("LOG_DATA1"))
        await script.run(access + 6)
        env.board.call("stray_r")
        outcomes.append((access, await read(env, "LOG_COUNT"), await read(env, "LOG_LOST")))
        await empty_log(env)
    env.log.info("pop with its access phase in cycle, then LOG_COUNT and LOG_LOST: %s", outcomes)
    assert outcomes[0][1:] == (16, 0) and outcomes[1][1:] == (16, 0), (
        f"pop of a full log in or before the arrival cycle {arrival}: {outcomes}"
    )
    assert outcomes[2][1:] == (15, 1), f"pop after the arrival cycle {arrival}: {outcomes}"

    # LOG_LOST write in the cycle of a loss
    await stray_beats(env, [8 * k for k in range(16)])
    async def clear_lost():
        await write(env, "LOG_LOST", 0)

    loss, losts = await change_cycle(env, env.reg("LOG_LOST"), clear_lost)
    env.log.info("LOG_LOST reads set up from cycle %d: %s, so the loss is at the end of cycle %d", BEAT, losts, loss)
    for access, expected_lost in ((loss - 1, 1), (loss, 1), (loss + 1, 0)):
        await write(env, "LOG_LOST", 0)
        script = Script(env)
        script.r_beat(BEAT)
        script.write(access - 1, env.reg("LOG_LOST"), 0xFFFF_FFFF)
        await script.run(access + 6)
        env.board.call("stray_r")
        got = await read(env, "LOG_LOST")
        assert got == expected_lost, (
            f"LOG_LOST write with its access phase in cycle {access}, the loss at the end of {loss}: {got}"
        )
    assert await read(env, "LOG_COUNT") == 16
    await expect_counters(env, ["EvStrayR", "EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.check()


@cocotb.test()
async def error_log_ecc_records(dut):
    """Records of a corrected KV word in a ping and of a corrected weight word in one frame: layer, word,
    location and sequence number against the model."""
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 8 * FRAME_CYCLES)
    image = stimulus.weights_image("a")
    features = stimulus.features("tones_a")
    await env.load(image, expect_ok=True)
    for index in range(3):
        env.send_frame(0x0400 + index, features[index])
    await env.wait_frame_quiet()
    await empty_log(env)
    env.board.settle()
    engine = env.board.engine
    logged = len(engine.log)

    # K word 3 (slot 1) of head 3 in the ping of layer 2
    layer, head, slot, word = 2, 3, 1, 3
    ping = engine.kv.tables[layer].ping
    assert ping is not None and ping.mask >> slot & 1, "layer 2 has no ping holding slot 1"
    line = kv_line_of(head, slot)
    env.ram.flip_kv("k", ping.page, line, [word_bit(word, 17)])
    for candidate in env.board.candidates:
        candidate.inject_kv("k", ping.page, line, [word_bit(word, 17)], [])

    # weight word 2 of a Wq row of layer 2
    weight_line = lntl_model.LAYER_BASE + layer * lntl_model.LAYER_LINES + lntl_model.OFF_WQ + 40
    env.ram.flip_weight(weight_line, [word_bit(2, 9)])
    for candidate in env.board.candidates:
        candidate.inject_weight(weight_line, [word_bit(2, 9)], [])

    env.send_frame(0x0403, features[3])
    await env.wait_frame_quiet()
    env.board.settle()
    model_records = engine.log[logged:]
    env.log.info("model records: %s", model_records)
    records = [record_fields(env, *r) for r in await empty_log(env)]
    env.log.info("log records: %s", records)
    await expect_counters(env)

    expected = []
    for kind, model_layer, page, _half, model_line, model_word, seq in model_records:
        if kind == "EvKvCe":
            record = expected_record(env, "KV_CE", page << 5 | model_line, seq)
            record["layer"] = model_layer
        elif kind == "EvWCe":
            record = expected_record(env, "W_CE", model_line, seq)
        else:
            raise AssertionError(f"unexpected model record {kind}")
        record["word"] = model_word
        expected.append(record)
    assert sorted(r["kind"] for r in expected) == [env.regs.get("LNTL_EV_KV_CE"), env.regs.get("LNTL_EV_W_CE")]
    # LAYER is 0 in a weight record, which is located by its line alone
    key = lambda record: (record["kind"], record["where"])  # noqa: E731
    assert sorted(records, key=key) == sorted(expected, key=key), (
        f"records {records}, expected {expected} (model records {model_records})"
    )
    env.check()


@cocotb.test()
async def error_log_arbitration(dut):
    """Records of the loader and of ingress reaching the log in one cycle: the unit not served last goes first."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    frames = ShortFrames(env, 0x0600, seed=71)

    async def drain():
        await empty_log(env)

    stray_arrival, _ = await change_cycle(env, env.reg("LOG_COUNT"), drain)
    frame_arrival, values = await change_cycle(
        env, env.reg("LOG_COUNT"), drain, stimulus=lambda env_, script, cycle: frames.at(script, cycle)
    )
    env.log.info("records enter the log at the end of cycle %d (stray R beat) and %d (one-beat frame) "
                 "after a beat in cycle %d", stray_arrival, frame_arrival, BEAT)
    stray_delay = stray_arrival - BEAT
    frame_delay = frame_arrival - BEAT
    meet = BEAT + max(stray_delay, frame_delay)
    stray_kind = env.regs.get("LNTL_EV_STRAY_R")
    frame_kind = env.regs.get("LNTL_EV_FRAME_BAD")
    names = {stray_kind: "STRAY_R", frame_kind: "FRAME_BAD"}

    outcomes = []
    for last_served in ("loader", "ingress"):
        for shift in (-1, 0, 1):
            # a lone record sets the unit served last
            script = Script(env)
            if last_served == "loader":
                stray_at(env, script, BEAT)
            else:
                frames.at(script, BEAT)
            await script.run(BEAT + SWEEP)
            await empty_log(env)

            # shift < 0 lets the frame's record arrive first, shift > 0 the loader's
            script = Script(env)
            stray_at(env, script, meet - stray_delay)
            frames.at(script, meet - frame_delay + shift)
            await script.run(meet + SWEEP)
            order = [names.get(record_fields(env, *r)["kind"]) for r in await empty_log(env)]
            if shift < 0 or shift == 0 and last_served == "loader":
                expected = ["FRAME_BAD", "STRAY_R"]
            else:
                expected = ["STRAY_R", "FRAME_BAD"]
            outcomes.append((last_served, shift, order, expected))
    env.log.info("log order (unit served last, frame arrival shift, order, expected): %s", outcomes)
    assert await read(env, "LOG_LOST") == 0, "a record was lost with one arriving per unit"
    await env.wait_frame_quiet()
    await expect_counters(env, ["EvStrayR", "EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.check()
    wrong = [entry for entry in outcomes if entry[2] != entry[3]]
    assert not wrong, f"log order differs (unit served last, shift, order, expected): {wrong}"


# WEIGHT LOAD, STATUS AND PERFORMANCE
class MaskWatch:
    """First TVALID cycle of every mask."""

    def __init__(self, env):
        self.env = env
        self.starts = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        inside = False
        beats = 0
        while True:
            await RisingEdge(self.env.clock_reset.clk)
            valid = int(dut.m_axis_mask_tvalid.value)
            if valid and not inside:
                self.starts.append(self.env.clock_reset.cycle() - 1)
                inside = True
            if valid and int(dut.m_axis_mask_tready.value):
                beats += 1
                if beats == BEATS:
                    beats = 0
                    inside = False


async def start_load(env, image, crc, error_addresses=()):
    env.memory.load_image(LOAD_BASE, image)
    env.memory.error_addresses = set(error_addresses)
    await write(env, "LOAD_ADDR", LOAD_BASE)
    await write(env, "CRC_EXPECT", crc)
    env.board.call("start_load")
    busy = env.field("STATUS", "LOAD_PENDING") | env.field("STATUS", "LOAD_BUSY")
    script = Script(env)
    script.write(0, env.reg("CTRL"), env.field("CTRL", "LOAD"))
    status = script.read(2, env.reg("STATUS"))
    # LOAD again while the first is pending: ignored
    script.write(4, env.reg("CTRL"), env.field("CTRL", "LOAD"))
    await script.run(7)
    no_wait(script.transfers)
    assert status.rdata & busy, f"STATUS {status.rdata:#x} in the cycle after the LOAD write"


async def finish_load(env, image, crc, bound=LOAD_CYCLES):
    busy = env.field("STATUS", "LOAD_PENDING") | env.field("STATUS", "LOAD_BUSY")
    for _ in range(bound // 256):
        status = await read(env, "STATUS")
        if not status & busy:
            break
        await env.cycles(256)
    else:
        raise AssertionError(f"load still busy after {bound} cycles")
    env.board.call("finish_load", image, crc, env.memory.error_beats_sent > 0)
    ok = env.board.settle()[0]
    return status, ok


@cocotb.test()
async def load_status_and_performance(dut):
    """Failed and good loads through STATUS, CRC_VALUE and IRQ_STATUS, then frame and latency counters."""
    env = await start_env(dut, bound_cycles=5 * LOAD_CYCLES + 8 * FRAME_CYCLES)
    watch = MaskWatch(env)
    image = stimulus.weights_image("a")
    crc = zlib.crc32(image) & 0xFFFF_FFFF
    features = stimulus.features("tones_a")
    st = {name: env.field("STATUS", name) for name in ("WEIGHTS_VALID", "LOAD_BUSY", "LOAD_FAILED", "BYPASS",
                                                       "FRAME_BUSY", "LOAD_PENDING")}
    irq = {name: env.field("IRQ", name) for name in ("ERROR", "LOAD_DONE", "LOAD_FAIL", "BYPASS", "FRAME")}
    problems = []

    def expect(condition, text):
        if not condition:
            problems.append(text)
            env.log.error(text)

    # fallback frames from reset
    for index in range(3):
        env.send_frame(0x0700 + index, features[index])
    await env.wait_frame_quiet()
    fallback_latency = await read(env, "LAT_LAST")
    expect(await read(env, "FRAMES") == 3, "FRAMES after three fallback frames")
    expect(await read(env, "MAC_BUSY") == 0, "MAC_BUSY counted in fallback frames")
    expect(await read(env, "PHASE_CYCLES") == 0, "PHASE_CYCLES counted in fallback frames")
    expect(0 < fallback_latency <= FALLBACK_CYCLES, f"LAT_LAST {fallback_latency} after a fallback frame")
    expect(await read(env, "LAT_WORST") >= fallback_latency, "LAT_WORST below LAT_LAST")
    expect(await read(env, "FRAME_SEQ") == 0x0702, "FRAME_SEQ after the fallback frames")
    await clear_irq(env)

    # read error on the tenth beat: the load fails once issued bursts drain
    await start_load(env, image, crc, error_addresses={LOAD_BASE + 8 * 10})
    status, ok = await finish_load(env, image, crc)
    expect(not ok, "model accepted a load with a read error")
    expect(status == st["LOAD_FAILED"] | st["BYPASS"], f"STATUS {status:#x} after a load with a read error")
    got = await read(env, "IRQ_STATUS")
    expect(got == irq["LOAD_FAIL"] | irq["ERROR"], f"IRQ_STATUS {got:#x} after a load with a read error")
    await clear_irq(env)

    # CRC mismatch: CRC_VALUE shows the computed value
    await start_load(env, image, crc ^ 0x0000_0100)
    status, ok = await finish_load(env, image, crc ^ 0x0000_0100)
    expect(status == st["LOAD_FAILED"] | st["BYPASS"], f"STATUS {status:#x} after a CRC mismatch")
    got = await read(env, "CRC_VALUE")
    expect(got == crc, f"CRC_VALUE {got:#010x}, image CRC {crc:#010x}")
    got = await read(env, "IRQ_STATUS")
    expect(got == irq["LOAD_FAIL"] | irq["ERROR"], f"IRQ_STATUS {got:#x} after a CRC mismatch")
    await expect_counters(env, ["EvCrcFail", "EvAxiErr", "EvStrayR"])
    await clear_irq(env)

    # good load
    env.memory.fetched.clear()
    await start_load(env, image, crc)
    status, ok = await finish_load(env, image, crc)
    expect(ok and status == st["WEIGHTS_VALID"], f"STATUS {status:#x} after a good load")
    expect(env.memory.image_fetched_once(), "image not fetched exactly once (a second LOAD write was not ignored)")
    expect(await read(env, "CRC_VALUE") == crc, "CRC_VALUE after a good load")
    got = await read(env, "IRQ_STATUS")
    expect(got == irq["LOAD_DONE"], f"IRQ_STATUS {got:#x} after a good load (no BYPASS: it did not rise)")
    await clear_irq(env)

    # one network frame on an idle engine
    frames = 3
    item = env.send_frame(0x0703, features[3])
    await item.done.wait()
    await env.cycles(200)
    status = await read(env, "STATUS")
    expect(status & st["FRAME_BUSY"], f"STATUS {status:#x} 200 cycles into a network frame")
    expect(await read(env, "FRAME_SEQ") == 0x0703, "FRAME_SEQ of the frame in flight")
    await env.wait_frame_quiet()
    frames += 1
    # last_cycle is the edge that took the beat, one after the beat's own cycle
    port_latency = watch.starts[-1] - (item.last_cycle - 1)
    lat_last = await read(env, "LAT_LAST")
    mac = await read(env, "MAC_BUSY")
    phase = await read(env, "PHASE_CYCLES")
    env.log.info("network frame: last beat to first mask beat %d, LAT_LAST %d, MAC_BUSY %d, PHASE_CYCLES %d",
                 port_latency, lat_last, mac, phase)
    expect(port_latency - LATENCY_SLACK <= lat_last <= port_latency,
           f"LAT_LAST {lat_last} against {port_latency} cycles from the last beat to the first mask beat")
    expect(0 < mac <= phase < lat_last, f"MAC_BUSY {mac}, PHASE_CYCLES {phase}, LAT_LAST {lat_last}")
    expect(await read(env, "FRAMES") == frames, "FRAMES after the first network frame")
    expect(await read(env, "LAT_WORST") == lat_last, "LAT_WORST after a network frame")
    expect(not await read(env, "STATUS") & st["FRAME_BUSY"], "FRAME_BUSY after the mask")

    # the second frame waits in the buffer while the first runs; LAT_LAST counts from dispatch
    env.send_frame(0x0704, features[4])
    second = env.send_frame(0x0705, features[5])
    await env.wait_masks(count=env.board.masks_seen + 1)
    latencies = [await read(env, "LAT_LAST")]
    await env.wait_frame_quiet()
    frames += 2
    latencies.append(await read(env, "LAT_LAST"))
    waited = watch.starts[-1] - (second.last_cycle - 1)
    env.log.info("two queued frames: LAT_LAST %s, the second %d cycles from its last beat to its mask",
                 latencies, waited)
    expect(all(abs(value - lat_last) < lat_last // 8 for value in latencies), f"LAT_LAST of queued frames {latencies}")
    expect(waited > latencies[-1] + lat_last // 2, "LAT_LAST of the queued frame counts its wait in the buffer")
    expect(await read(env, "LAT_WORST") == max(latencies + [lat_last]), "LAT_WORST is not the largest LAT_LAST")
    expect(await read(env, "FRAMES") == frames, "FRAMES after three network frames")
    mac_after = await read(env, "MAC_BUSY")
    phase_after = await read(env, "PHASE_CYCLES")
    expect(mac < mac_after <= mac + phase_after - phase, f"MAC_BUSY {mac_after}, PHASE_CYCLES {phase_after}")
    got = await read(env, "IRQ_STATUS")
    expect(got == irq["FRAME"], f"IRQ_STATUS {got:#x} after network frames")

    # LOAD during a frame waits for its mask; the load start enters bypass, so BYPASS rises
    item = env.send_frame(0x0706, features[6])
    await item.done.wait()
    await env.cycles(200)
    await start_load(env, image, crc)
    seen = collections.Counter()
    while True:
        status = await read(env, "STATUS")
        frame_busy = bool(status & st["FRAME_BUSY"])
        seen[(frame_busy, status & (st["LOAD_PENDING"] | st["LOAD_BUSY"] | st["BYPASS"]))] += 1
        if not frame_busy:
            break
        await env.cycles(64)
    env.log.info("STATUS while a frame ran after LOAD (FRAME_BUSY, other bits): %s", dict(seen))
    expect(all(bits == st["LOAD_PENDING"] for (busy, bits) in seen if busy),
           f"STATUS while the frame ran: only LOAD_PENDING expected among load and bypass bits, {dict(seen)}")
    status, ok = await finish_load(env, image, crc)
    got = await read(env, "IRQ_STATUS")
    expect(got & irq["BYPASS"], f"IRQ_STATUS {got:#x} after bypass was entered by a load start")
    expect(ok and status == st["WEIGHTS_VALID"], f"STATUS {status:#x} after the reload")
    await expect_counters(env)
    env.check()
    assert not problems, f"{len(problems)} faults: " + " | ".join(problems)


# RESET
def block_reset(env, script):
    """Stop the agents for a reset driven by the script.

    The source keeps TVALID until the script drops it in the cycle rst_ni goes low, because AXI-Stream
    does not allow TVALID to fall before its handshake outside reset."""
    env.source.queue.clear()
    env.source.task.cancel()
    low = min(cycle for cycle, values in script.drive.items() if values.get("rst_ni") == 0)
    script.drive[low].setdefault("s_axis_feat_tvalid", 0)
    env.sink.stop()
    for listener in env.clock_reset.reset_listeners:
        listener()
    env.board.reset()


@cocotb.test()
async def reset_and_apb(dut):
    """Reset in the access phase of a write, PREADY low in reset, every register back to its reset value,
    a transfer set up in the last reset cycle and one in the first cycle after reset."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    table = register_table(env)

    # leave state everywhere
    for index, shape in enumerate(("good", "early", "good")):
        env.send_frame(0x0900 + 3 * index, noise(41, 3)[index], shape=shape, **({"count": 2} if shape != "good" else {}))
    await env.wait_frame_quiet()
    await stray_beats(env, [1, 5])
    values = {"DEADLINE": 0x1234, "LOAD_ADDR": 0x8000_0020, "CRC_EXPECT": 0xDEAD_BEEF, "SCRUB_INTERVAL": 0x40,
              "IRQ_ENABLE": 0x1F, "CTRL": env.field("CTRL", "SCRUB_EN")}
    for name, value in values.items():
        await write(env, name, value)
    before = await snapshot(env, table)
    changed = [reg.name for reg in table if reg.name in before and before[reg.name] != reg.reset]
    env.log.info("registers away from their reset value before the reset: %s", changed)
    assert int(dut.irq_o.value) == 1

    # reset in the access phase of a write to DEADLINE, with the transfer held through reset
    script = Script(env)
    script.write(0, env.reg("DEADLINE"), 0x777)
    script.at(1, "rst_ni", 0)
    for cycle in range(2, 9):
        script.at(cycle, "s_apb_psel", 1)
        script.at(cycle, "s_apb_penable", 1)
    script.at(9, "rst_ni", 1)
    script.at(9, "s_apb_psel", 0)
    script.at(9, "s_apb_penable", 0)
    script.at(1, "s_axis_feat_tvalid", 1)
    script.at(1, "s_axis_feat_tuser", 0x0ABC)
    script.at(1, "s_axis_feat_tlast", 0)
    script.at(10, "s_axis_feat_tvalid", 0)
    block_reset(env, script)
    await script.run(12)
    env.source.flush()
    env.sink.restart()
    ports = ("s_apb_pready", "s_axis_feat_tready", "m_axis_mask_tvalid", "m_axi_arvalid", "m_axi_rready")
    for cycle in range(1, 9):
        high = [name for name in ports if script.samples[cycle][name]]
        assert not high, f"{high} high in reset (script cycle {cycle})"
    assert not any(script.column("irq_o")[2:9]), "irq_o high after a clock edge in reset"
    assert script.samples[9]["s_axis_feat_tready"], "TREADY low in the first cycle after reset"
    # the beat held high through reset is taken in the first cycle after it; end it as a short frame
    env.board.frame(0x0ABC, bytes([0x40] * 64), bad=True)
    env.source.send([Beat(0, 0x0ABC, True)])
    env.source.send(frame_beats(0x0ABD, noise(42, 1)[0]))
    env.board.frame(0x0ABD, noise(42, 1)[0])
    await env.wait_frame_quiet()
    await expect_counters(env, ["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvStrayR"])
    await empty_log(env)

    script = Script(env)
    reset_script_low = 6
    script.at(0, "rst_ni", 0)
    script.at(reset_script_low, "rst_ni", 1)
    block_reset(env, script)
    await script.run(reset_script_low + 2)
    env.source.flush()
    env.sink.restart()
    after = await snapshot(env, table)
    wrong = {reg.name: after[reg.name] for reg in table if reg.name in after and after[reg.name] != reg.reset}
    assert not wrong, f"registers not at their reset value after a reset: {wrong}"

    # a transfer set up in the last reset cycle waits one cycle
    script = Script(env)
    script.at(0, "rst_ni", 0)
    script.at(6, "rst_ni", 1)
    script.apb(5, env.reg("CRC_EXPECT"), True, 0x0BAD_CAFE)
    script.at(7, "s_apb_psel", 1)
    script.at(7, "s_apb_penable", 1)
    script.at(8, "s_apb_psel", 0)
    script.at(8, "s_apb_penable", 0)
    block_reset(env, script)
    await script.run(10)
    env.source.flush()
    env.sink.restart()
    ready = script.column("s_apb_pready")
    assert ready[6:8] == [0, 1], f"PREADY {ready[5:9]} for a write set up in the last reset cycle (cycles 5..8)"
    assert await read(env, "CRC_EXPECT") == 0x0BAD_CAFE, "write set up in the last reset cycle was lost"

    # a transfer set up in the first cycle after reset completes with no wait state
    script = Script(env)
    script.at(0, "rst_ni", 0)
    script.at(6, "rst_ni", 1)
    ident = script.read(6, env.reg("ID"))
    deadline = script.write(8, env.reg("DEADLINE"), 0x4321)
    again = script.read(10, env.reg("DEADLINE"))
    block_reset(env, script)
    await script.run(13)
    env.source.flush()
    env.sink.restart()
    no_wait([ident, deadline, again])
    assert ident.rdata == env.regs.get("LNTL_ID_VALUE") and not ident.slverr
    assert again.rdata == 0x4321, f"DEADLINE read {again.rdata:#x} after a write right after reset"
    await write(env, "DEADLINE", env.regs.get("LNTL_DEADLINE_RESET"))

    # reset with frames buffered and a mask stalled: none of them leaves, and the next frame checks no gap
    env.sink.stop()
    for index, feat in enumerate(noise(43, 6)):
        env.send_frame(0x0E00 + index, feat)
    await env.cycles(300)
    assert int(dut.m_axis_mask_tvalid.value) and not int(dut.s_axis_feat_tready.value), "intake not backed up"
    script = Script(env)
    script.at(0, "rst_ni", 0)
    script.at(6, "rst_ni", 1)
    block_reset(env, script)
    await script.run(8)
    env.source.flush()
    for cycle in range(6):
        high = [name for name in ("s_axis_feat_tready", "m_axis_mask_tvalid") if script.samples[cycle][name]]
        assert not high, f"{high} high in reset (script cycle {cycle})"
    env.sink.restart()
    env.send_frame(0x0100, noise(44, 1)[0])
    await env.wait_frame_quiet(extra=1000)
    await expect_counters(env, ["EvSeqGap", "EvSeqFlush", "EvSeqBack", "EvFrameBad"])
    assert env.sink.masks[-1].seq == 0x0100
    env.check()


# STREAM INTAKE
async def tready_low_cycles(env, items):
    """Cycles with TVALID high and TREADY low until every item is sent."""
    dut = env.dut
    low = 0
    while not all(item.done.is_set() for item in items):
        await RisingEdge(env.clock_reset.clk)
        if int(dut.s_axis_feat_tvalid.value) and not int(dut.s_axis_feat_tready.value):
            low += 1
    return low


@cocotb.test()
async def intake_framing(dut):
    """Early, missing and late TLAST and TUSER changes in and after a frame, each followed by a good frame."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    frames = iter(noise(51, 32))
    seq = 0x0C00
    costs = []

    def good():
        nonlocal seq
        item = env.send_frame(seq, next(frames))
        seq += 1
        return item

    def shaped(shape, **args):
        nonlocal seq
        item = env.send_frame(seq, next(frames), shape=shape, **args)
        seq += 1
        return item

    def dropped_then_new():
        # a fourth beat without TLAST, two dropped beats, then a new number
        nonlocal seq
        feat = next(frames)
        data = [feature_beat_data(feat, b) for b in range(BEATS)]
        beats = [Beat(data[b], seq, False) for b in range(BEATS)] + [Beat(0x99, seq, False), Beat(0x98, seq, False)]
        env.board.frame(seq, padded_features(feat), bad=True)
        item = env.source.send(beats, tag=seq)
        seq += 1
        return item

    # each fault with the good frame after it, sent back to back from empty buffers
    cases = [
        ("good", lambda: good(), 0),
        ("early TLAST on beat 1", lambda: shaped("early", count=1), 0),
        ("early TLAST on beat 3", lambda: shaped("early", count=3), 0),
        ("TUSER change after beat 2", lambda: shaped("cut", count=2), 1),
        ("no TLAST, then a new number", lambda: shaped("no_last"), 1),
        ("late TLAST after 3 extra beats", lambda: shaped("late", extra=3), 0),
        ("new number while dropping", dropped_then_new, 1),
    ]
    for name, make, cost in cases:
        await env.wait_frame_quiet(extra=16)
        items = [make(), good()]
        low = await tready_low_cycles(env, items)
        costs.append((name, low, cost))
    await env.wait_frame_quiet()
    env.log.info("TREADY-low cycles (seen, expected): %s", costs)
    await expect_counters(env, ["EvFrameBad", "EvSeqGap", "EvSeqFlush", "EvSeqBack"])
    env.check()
    wrong = [(name, low, cost) for name, low, cost in costs if low != cost]
    assert not wrong, f"TREADY-low cycles differ (case, seen, expected): {wrong}"


async def intake_trace(env, cycles):
    """Beats taken and TREADY changes over the first cycles, for the log."""
    dut = env.dut
    taken = []
    edges = []
    ready = None
    for cycle in range(cycles):
        await RisingEdge(env.clock_reset.clk)
        now = int(dut.s_axis_feat_tready.value)
        if now != ready:
            edges.append(f"{cycle}:{'up' if now else 'down'}")
            ready = now
        if now and int(dut.s_axis_feat_tvalid.value):
            taken.append(f"{cycle}:{dut.s_axis_feat_tuser.value.to_unsigned():x}")
    return {"taken": taken, "tready": edges}


async def probe_tready(env, cycles):
    """TREADY must not move when TVALID, TUSER, TLAST or TDATA change inside a cycle."""
    dut = env.dut
    moved = 0
    for _ in range(cycles):
        await RisingEdge(env.clock_reset.clk)
        await Timer(300, "ps")
        saved = [(s, s.value) for s in (dut.s_axis_feat_tvalid, dut.s_axis_feat_tuser, dut.s_axis_feat_tlast,
                                         dut.s_axis_feat_tdata)]
        ready = int(dut.s_axis_feat_tready.value)
        dut.s_axis_feat_tvalid.value = 1 - int(saved[0][1])
        dut.s_axis_feat_tuser.value = int(saved[1][1]) ^ 0xFFFF
        dut.s_axis_feat_tlast.value = 1 - int(saved[2][1])
        dut.s_axis_feat_tdata.value = saved[3][1].to_unsigned() ^ ((1 << 128) - 1)
        await Timer(300, "ps")
        if int(dut.s_axis_feat_tready.value) != ready:
            moved += 1
        for signal, value in saved:
            signal.value = value
        await Timer(300, "ps")
    return moved


@cocotb.test()
async def intake_buffer(dut):
    """With the mask output stalled, TREADY drops once two frames wait and the intake stage holds one more
    beat; each released mask lets one more frame in."""
    env = await start_env(dut, bound_cycles=SHORT_BOUND)
    tready = dut.s_axis_feat_tready
    moved = await probe_tready(env, 20)
    env.sink.stop()
    frames = noise(61, 12)
    trace = cocotb.start_soon(intake_trace(env, 600))
    items = [env.send_frame(0x0E00 + index, feat) for index, feat in enumerate(frames)]

    async def settle_low(limit=4000, quiet=400):
        low = 0
        for _ in range(limit):
            await RisingEdge(env.clock_reset.clk)
            low = low + 1 if not int(tready.value) else 0
            if low >= quiet:
                return True
        return False

    problems = []
    assert await settle_low(), "TREADY did not stay low with the mask output stalled"
    taken = env.source.beats_sent
    env.log.info("intake with the output stalled (taken beats as cycle:seq, TREADY edges): %s", await trace)
    # both buffers full: the intake stage takes the first beat of the next frame and holds it
    if taken % BEATS != 1:
        problems.append(f"{taken} beats taken when TREADY stayed low, four per frame plus the held beat expected")
    slots = taken // BEATS - 2
    env.log.info("stalled output: %d beats taken, so %d mask slots ahead of the two frame buffers", taken, slots)
    if slots < 1:
        problems.append(f"only {taken} beats taken before TREADY dropped")
    moved += await probe_tready(env, 20)

    for _ in range(3):
        before = env.source.beats_sent
        target = env.sink.beat_count + BEATS
        env.sink.hold_after_beats(target, 10**9)
        env.sink.start()
        while env.sink.beat_count < target:
            await RisingEdge(env.clock_reset.clk)
        assert await settle_low(quiet=1000), "TREADY did not drop again after one mask left"
        env.sink.stop()
        if env.source.beats_sent - before != BEATS:
            problems.append(f"{env.source.beats_sent - before} beats taken after one mask left, one frame expected")
    env.sink.hold_after = None
    env.sink.hold_cycles = 0
    env.sink.start()
    await env.wait_frame_quiet()
    assert all(item.done.is_set() for item in items)
    moved += await probe_tready(env, 20)
    env.check()
    if moved:
        problems.append(f"TREADY changed within a cycle with TVALID, TUSER, TLAST or TDATA in {moved} probes")
    assert not problems, " | ".join(problems)

@cocotb.test()
async def intake_buffer_network(dut):
    """Network frames sent back to back into a stalled output: every mask bit-exact once it is released."""
    env = await start_env(dut, bound_cycles=LOAD_CYCLES + 10 * FRAME_CYCLES)
    await env.load(stimulus.weights_image("b"), expect_ok=True)
    env.sink.stop()
    trace = cocotb.start_soon(intake_trace(env, 200))
    frames = stimulus.features("tones_b")[:6]
    for index, feat in enumerate(frames):
        env.send_frame(0x0F00 + index, feat)
    early = await trace
    await env.cycles(3 * FRAME_CYCLES)
    env.log.info("network frames into a stalled output: %d beats taken, first cycles %s",
                 env.source.beats_sent, early)
    env.sink.start()
    await env.wait_frame_quiet()
    env.check()
    # the first frame runs for thousands of cycles, the next two fill both buffers and the intake stage
    # holds the first beat of the fourth
    assert len(early["taken"]) == 3 * BEATS + 1, (
        f"{len(early['taken'])} beats taken in the first 200 cycles while one frame ran and two waited, "
        f"{3 * BEATS + 1} expected: {early}"
    )
