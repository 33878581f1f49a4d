import argparse
import heapq
import math
import os
import pathlib
import resource
import sys
import time
import traceback
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(1, str(HERE.parent / "tests" / "cases"))

import bf_link                                       # noqa: E402
import bf_regs as regs                               # noqa: E402
import bf_rules as rules                             # noqa: E402
import bf_scene                                      # noqa: E402
from bf_float_model import FloatBeamformer, fixed_beam  # noqa: E402

# requirement figures
NEAR_DB = 10.0
FAR_DB = 6.0
MATCH_DB = 0.5
LOCK_FRAMES = 256
ALIGN_RMS = 0.1
ALIGN_PEAK = 0.5

# RUN SETUP
RATE = bf_scene.RATE
TICK_CYCLES = 33312            # 533 MHz over 16 kHz, TICK_RECIP 504 at reset
TICK_RECIP = regs.SETTINGS_REGS[regs.TICK_RECIP][1]
DELAY = regs.SETTINGS_REGS[regs.DELAY][1]
MU_SHIFT = (regs.SETTINGS_REGS[regs.SETTINGS][1] >> regs.SET_MU_SHIFT_SHIFT) & 0xF
DELTA = regs.SETTINGS_REGS[regs.DELTA][1]
FRAME = rules.FRAME_TICKS
FIRST_TICK_CYCLE = 1000        # setup writes go before it
TX_OFFER_CYCLES = 120          # from the transfer of a frame's last tick to TVALID of its packet
PROPOSE_CYCLES = 300           # from a transfer to the PROPOSE write, after the pass
SCENE_LATENCY_TICKS = 32       # 2 ms
JITTER_TICKS = 1.0
RIGHT_TICK_START = 291         # the right ear's TICK_COUNT at its first tick
LINK_SEED = 0x11B0
BINAURAL = (regs.MODE_BINAURAL | regs.SET_ADAPT | (MU_SHIFT << regs.SET_MU_SHIFT_SHIFT))

SCENE_SECONDS = 4
SCENE_TICKS = SCENE_SECONDS * RATE
LAST_SECOND = slice(SCENE_TICKS - RATE, SCENE_TICKS)

# loss runs: one packet of the right ear lost on its way to the near (left) ear
LOSS_FRAME = 1400              # the right ear's sequence number of the lost packet
LOSS_SPAN = 4096
LOSS_TICKS = LOSS_FRAME * FRAME + RIGHT_TICK_START + 2 * LOSS_SPAN

# synchronization runs: rate offset of the right crystal (ppm), one-way latency (ms), the right ear's first
# transfer after the left's (ticks), link seed (None takes one from the rate and latency)
# The corners, two draws of a pair-bench report and two draws uniform over the ranges, then four draws of a
# pair-model report, each with its own phase and seed.
SYNC_RIGHT_PHASE = 0.37
SYNC_CASES = [(ppm, latency, SYNC_RIGHT_PHASE, None)
              for ppm, latency in ((250, 0.5), (250, 4.0), (-250, 0.5), (-250, 4.0), (-116, 2.36), (-197, 1.56),
                                   (-190, 2.26), (6, 3.51))]
SYNC_CASES += [(-198, 2.34, 0.93, 454883), (247, 1.43, 0.51, 199072), (-113, 0.88, 0.62, 361154),
               (-250, 4.0, 0.37, 12)]
SYNC_FRAMES = 800              # from the first tick, lock within 256 frames, the rest measured
SYNC_SPANS = (100, 300)        # frames from LOCKED, each RMS held to the target, as is the whole locked part
SYNC_SPAN_MIN = 100            # the worst RMS over every span from LOCKED at least this long
SYNC_RIGHT_START = 5000
JOBS_MAX = 6

EARS = bf_scene.EARS
OTHER = {"left": "right", "right": "left"}
THETA_SCALE = float(1 << rules.THETA_FRAC)
FULL_SCALE = float(1 << (rules.SAMPLE_W - 1))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# TWO-EAR RUN
@dataclass
class Ear:
    name: str
    model: object
    scale: float                 # physical time of one own cycle, in left cycles
    offset: float                # physical time of own cycle 0
    tick_start: int
    front: list
    rear: list
    record_shadow: bool
    rx_busy: int = -1
    tick: int = 0
    records: dict = field(default_factory=dict)

    def phys(self, cycle):
        return self.offset + cycle * self.scale

    def cycle_at(self, time):
        return math.ceil((time - self.offset) / self.scale - 1e-9)


def tick_record(model):
    """What the shadow filters and the judgement need from one pass."""
    last = model.last
    read = None if last.read_int is None else (last.read_int, rules.rs_phase(last.read_frac))
    return {"theta": model.theta, "state": model.link_state, "mode": last.mode, "v_valid": last.v_valid,
            "read": read}


class PairRun:
    """Two fixed-point models joined by the link model, one per direction.

    Physical time is counted in cycles of the left clock. Each ear has its own
    clock, scale times as fast, and takes one tick every TICK_CYCLES of its own
    cycles. A packet leaves when TVALID rises, TX_OFFER_CYCLES after the
    transfer of its frame's last tick, takes one word per cycle, and reaches
    the other ear's RX stream at the link model's due time.
    """

    def __init__(self, ticks, latency_ticks, jitter_ticks, seed, ppm=0.0, right_phase=0.0,
                 right_start=RIGHT_TICK_START, redundant=False, scene=None, shadow=False, propose=True,
                 drops=()):
        import bf_model

        self.ticks = ticks
        self.propose = propose
        self.proposed = False
        right_scale = 1.0 / (1.0 + ppm * 1e-6)
        if scene is None:
            silent = [0] * ticks
            samples = {ear: (silent, silent) for ear in EARS}
        else:
            samples = {ear: (scene.mic[ear]["front"][:ticks].tolist(), scene.mic[ear]["rear"][:ticks].tolist())
                       for ear in EARS}
        self.ears = {
            "left": Ear("left", bf_model.BfModel(), 1.0, 0.0, 0, *samples["left"], shadow),
            "right": Ear("right", bf_model.BfModel(), right_scale, right_phase * TICK_CYCLES, right_start,
                         *samples["right"], shadow),
        }
        left_link, right_link = bf_link.link_pair(seed, latency_ticks * TICK_CYCLES, jitter_ticks * TICK_CYCLES,
                                                  integer=False)
        self.links = {"left": left_link, "right": right_link}
        for direction, frame in drops:
            self.links[direction].drop(frame)
        self.events = []
        self.order = 0
        self.sent_at = {}

        for ear in self.ears.values():
            for key in ("theta", "state", "mode", "v_valid", "read", "weights", "cycle"):
                ear.records[key] = []
            ear.records["first_rx"] = None
            ctrl = regs.CTRL_LINK_EN | (regs.CTRL_SIDE if ear.name == "left" else 0)
            ctrl |= regs.CTRL_REDUNDANT if redundant else 0
            writes = [(regs.TICK_COUNT, ear.tick_start), (regs.COEF_ADDR, regs.COEF_FRONT)]
            h_front, h_rear = bf_scene.H_FRONT, bf_scene.H_REAR
            writes += [(regs.COEF_DATA, value & 0xFFFF) for value in list(h_front) + list(h_rear)]
            writes += [(regs.CTRL, ctrl)]
            for index, (address, value) in enumerate(writes):
                self.push(ear, 10 + index, 3, ("write", address, value))
            self.push(ear, FIRST_TICK_CYCLE, 0, ("mic",))

    def push(self, ear, cycle, priority, action):
        self.order += 1
        heapq.heappush(self.events, (ear.phys(cycle), priority, self.order, ear.name, cycle, action))

    def write(self, ear, cycle, address, value):
        if ear.model.apb_write(cycle, address, value):
            raise RuntimeError(f"{ear.name}: write 0x{value:X} to 0x{address:03X} refused")

    def send(self, ear, cycle):
        words = ear.model.tx_offer(cycle)
        ear.model.tx_first(cycle)
        self.push(ear, cycle + len(words) - 1, 1, ("tx_last",))
        link = self.links[ear.name]
        link.send(words, ear.phys(cycle), frame=words[0] >> 16)
        self.sent_at[ear.name, words[0] >> 16] = ear.phys(cycle)
        receiver = self.ears[OTHER[ear.name]]
        for delivery in link.due(math.inf):
            first = max(receiver.cycle_at(delivery.due), receiver.rx_busy + 1)
            last = first + len(delivery.words) - 1
            receiver.rx_busy = last
            self.push(receiver, last, 2, ("rx", first, delivery.words))

    def tick(self, ear, cycle):
        index = ear.tick
        ear.model.mic(cycle, int(ear.front[index]), int(ear.rear[index]))
        record = tick_record(ear.model)
        for key in ("theta", "state", "mode", "v_valid", "read"):
            ear.records[key].append(record[key])
        ear.records["cycle"].append(cycle)
        if ear.record_shadow:
            ear.records["weights"].append(list(ear.model.wq))
        n = ear.tick_start + index
        if n % FRAME == FRAME - 1:
            self.push(ear, cycle + TX_OFFER_CYCLES, 1, ("tx",))
        if (self.propose and not self.proposed and ear.name == "left"
                and all(other.model.link_state == rules.LINK_LOCKED for other in self.ears.values())):
            self.proposed = True
            self.push(ear, cycle + PROPOSE_CYCLES, 3, ("write", regs.SETTINGS, BINAURAL))
            self.push(ear, cycle + PROPOSE_CYCLES + 1, 3, ("write", regs.PROPOSE, 1))
        ear.tick += 1
        if ear.tick < self.ticks:
            self.push(ear, cycle + TICK_CYCLES, 0, ("mic",))

    def run(self):
        while self.events:
            _, _, _, name, cycle, action = heapq.heappop(self.events)
            ear = self.ears[name]
            kind = action[0]
            if kind == "mic":
                self.tick(ear, cycle)
            elif kind == "tx":
                self.send(ear, cycle)
            elif kind == "tx_last":
                ear.model.tx_last(cycle)
            elif kind == "rx":
                if ear.records["first_rx"] is None:
                    ear.records["first_rx"] = ear.tick
                ear.model.rx_packet(action[1], cycle, action[2])
            elif kind == "write":
                self.write(ear, cycle, action[1], action[2])
        return self

    def outputs(self, name):
        return np.array(self.ears[name].model.outputs, dtype=np.int64)

    def loss_span(self):
        """The left ear's LOSS_SPAN ticks from its first tick after the lost packet was due."""
        due = self.sent_at["right", LOSS_FRAME] + self.links["right"].latency
        cycles = self.ears["left"].records["cycle"]
        start = next(index for index, cycle in enumerate(cycles) if self.ears["left"].phys(cycle) >= due)
        return slice(start, start + LOSS_SPAN)


# SHADOW FILTERING
def component_beams(scene):
    """Fixed beams of the talker and of the noise at each ear, in LSB of Q1.15."""
    beams = {}
    for ear in EARS:
        for part, source in (("talker", scene.talker), ("noise", scene.noise)):
            beams[ear, part] = fixed_beam(bf_scene.H_FRONT, bf_scene.H_REAR, source[ear]["front"] * FULL_SCALE,
                                          source[ear]["rear"] * FULL_SCALE)
    return beams


def shadow_outputs(run, scene, name, ticks):
    """Talker and noise through the fixed-point run's own read positions and coefficients."""
    ear = run.ears[name]
    remote = run.ears[OTHER[name]]
    beams = component_beams(scene)
    rs_table = np.array(rules.RS_TABLE, dtype=np.float64) / float(1 << rules.RS_SHIFT)
    reads = ear.records["read"][:ticks]
    valid = np.array(ear.records["v_valid"][:ticks], dtype=bool)
    weights = np.array(ear.records["weights"][:ticks], dtype=np.float64) / float(1 << 16)
    outputs = {}
    for part in ("talker", "noise"):
        local = beams[name, part]
        y_delayed = np.zeros(ticks)
        y_delayed[DELAY:] = local[:ticks - DELAY]
        remote_beam = beams[OTHER[name], part]
        v = np.zeros(ticks)
        for index in np.nonzero(valid)[0]:
            integer, phase = reads[index]
            base = integer - 3 - remote.tick_start
            window = remote_beam[base:base + rules.RS_TAPS] if base >= 0 else None
            if window is None or window.size < rules.RS_TAPS:
                raise RuntimeError(f"{name}: read position {integer} outside the scene at tick {index}")
            v[index] = rs_table[phase] @ window
        b = np.where(valid, y_delayed - v, 0.0)
        padded = np.concatenate([np.zeros(rules.TAPS), b])
        history = np.lib.stride_tricks.sliding_window_view(padded, rules.TAPS)[1:, ::-1]
        z = y_delayed - np.einsum("nk,nk->n", weights, history[:ticks])
        outputs[part] = z / FULL_SCALE
    return outputs


def snr_db(talker, noise):
    return 10.0 * math.log10(np.mean(talker ** 2) / np.mean(noise ** 2))


def improvement(scene, ear, talker, noise, span):
    """SNR of the output over span less that of the ear's front microphone over the same content."""
    source = slice(span.start - DELAY, span.stop - DELAY)
    return snr_db(talker[span], noise[span]) - scene.snr_db(ear, "front", source)


# RUNS
def scene_run():
    started = time.process_time()
    scene = bf_scene.Scene(SCENE_SECONDS)
    run = PairRun(SCENE_TICKS, SCENE_LATENCY_TICKS, JITTER_TICKS, LINK_SEED, scene=scene, shadow=True).run()
    result = {"name": "scene", "fixed": {}, "float": {}, "check": {}, "starts": {}}
    for name in EARS:
        shadow = shadow_outputs(run, scene, name, SCENE_TICKS)
        result["fixed"][name] = improvement(scene, name, shadow["talker"], shadow["noise"], LAST_SECOND)
        result.setdefault("loss_baseline", {})[name] = improvement(scene, name, shadow["talker"], shadow["noise"],
                                                                   run.loss_span())
        output = run.outputs(name)[LAST_SECOND] / FULL_SCALE
        residual = output - shadow["talker"][LAST_SECOND] - shadow["noise"][LAST_SECOND]
        result["check"][name] = 10.0 * math.log10(np.mean(residual ** 2) / np.mean(output ** 2))
        records = run.ears[name].records
        valid_from = records["v_valid"].index(True)
        binaural_from = next(index for index, mode in enumerate(records["mode"]) if mode == regs.MODE_BINAURAL)
        steady = all(mode == regs.MODE_BINAURAL for mode in records["mode"][LAST_SECOND.start - FRAME:])
        result["starts"][name] = (valid_from, binaural_from, steady)
    for name in EARS:
        valid_from, binaural_from, _ = result["starts"][name]
        model = FloatBeamformer(bf_scene.H_FRONT, bf_scene.H_REAR, DELAY, MU_SHIFT, DELTA)
        parts = {part: {ear: (source[ear]["front"], source[ear]["rear"]) for ear in EARS}
                 for part, source in (("talker", scene.talker), ("noise", scene.noise))}
        outputs = model.run({part: parts[part][name] for part in parts},
                            {part: parts[part][OTHER[name]] for part in parts}, valid_from, binaural_from)
        result["float"][name] = improvement(scene, name, outputs["talker"], outputs["noise"], LAST_SECOND)
    result["outputs"] = {name: run.outputs(name) for name in EARS}
    result["cpu"] = time.process_time() - started
    return result


def loss_run(redundant, drop):
    started = time.process_time()
    scene = bf_scene.Scene(SCENE_SECONDS)
    drops = [("right", LOSS_FRAME)] if drop else []
    run = PairRun(LOSS_TICKS, SCENE_LATENCY_TICKS, JITTER_TICKS, LINK_SEED, redundant=redundant, scene=scene,
                  shadow=not redundant and drop, drops=drops).run()
    span = run.loss_span()
    result = {"name": f"loss_{'redundant' if redundant else 'plain'}_{'drop' if drop else 'clean'}",
              "span": (span.start, span.stop),
              "outputs": {name: run.outputs(name) for name in EARS},
              "theta": {name: run.ears[name].records["theta"] for name in EARS},
              "counters": {name: dict(run.ears[name].model.counters) for name in EARS}}
    if drop and not redundant:
        shadow = {name: shadow_outputs(run, scene, name, LOSS_TICKS) for name in EARS}
        result["loss"] = {name: improvement(scene, name, shadow[name]["talker"], shadow[name]["noise"], span)
                          for name in EARS}
    result["cpu"] = time.process_time() - started
    return result


def sync_case(ppm, latency_ms, phase=SYNC_RIGHT_PHASE, seed=None):
    case = f"{ppm:+g} ppm {latency_ms} ms"
    return case if seed is None else f"{case} {phase} tick seed {seed}"


def sync_key(*case):
    return f"sync {sync_case(*case)}"


def sync_run(ppm, latency_ms, phase=SYNC_RIGHT_PHASE, seed=None, jitter=JITTER_TICKS):
    started = time.process_time()
    ticks = SYNC_FRAMES * FRAME
    latency_ticks = latency_ms * RATE / 1000.0
    link_seed = LINK_SEED + int(ppm) * 7 + int(latency_ms * 10) if seed is None else seed
    run = PairRun(ticks, latency_ticks, jitter, link_seed, ppm=ppm, right_phase=phase,
                  right_start=SYNC_RIGHT_START, propose=False).run()
    result = {"name": sync_key(ppm, latency_ms, phase, seed), "ppm": ppm, "latency": latency_ms, "phase": phase,
              "seed": seed, "ears": {}}
    for name in EARS:
        ear = run.ears[name]
        remote = run.ears[OTHER[name]]
        states = ear.records["state"]
        locked = next((index for index, state in enumerate(states) if state == rules.LINK_LOCKED), None)
        first_rx = ear.records["first_rx"]
        figures = {"lock_frames": None, "rms": None, "rms_span": None, "peak": None, "measured_ticks": 0,
                   "unlocked_after": 0}
        figures.update({f"rms{span}": None for span in SYNC_SPANS})
        if locked is not None and first_rx is not None:
            figures["lock_frames"] = (locked - first_rx) / FRAME
            errors = []
            remote_first = remote.phys(FIRST_TICK_CYCLE)
            remote_tick = TICK_CYCLES * remote.scale
            for index in range(locked, ticks):
                if states[index] != rules.LINK_LOCKED:
                    figures["unlocked_after"] += 1
                    continue
                now = ear.phys(ear.records["cycle"][index])
                remote_time = remote.tick_start + (now - remote_first) / remote_tick
                truth = ear.tick_start + index - remote_time
                theta = signed(ear.records["theta"][index], rules.THETA_W) / THETA_SCALE
                errors.append(theta - truth)
            errors = np.array(errors)
            figures["measured_ticks"] = errors.size
            if errors.size:
                figures["rms"] = float(np.sqrt(np.mean(errors ** 2)))
                figures["peak"] = float(np.max(np.abs(errors)))
                figures["mean"] = float(np.mean(errors))
            # a span the run does not cover stays missing, which fails
            for span in SYNC_SPANS:
                if errors.size >= span * FRAME and figures["unlocked_after"] == 0:
                    figures[f"rms{span}"] = float(np.sqrt(np.mean(errors[:span * FRAME] ** 2)))
            shortest = SYNC_SPAN_MIN * FRAME
            if errors.size >= shortest and figures["unlocked_after"] == 0:
                prefix = np.sqrt(np.cumsum(errors ** 2) / np.arange(1, errors.size + 1))
                figures["rms_span"] = float(np.max(prefix[shortest - 1:]))
                windows = errors[:errors.size // shortest * shortest].reshape(-1, shortest).mean(axis=1)
                figures["window_means"] = (float(np.min(windows)), float(np.max(windows)))
        result["ears"][name] = figures
    result["cpu"] = time.process_time() - started
    return result


def guarded(function, *arguments):
    try:
        return function(*arguments)
    except Exception:
        return {"name": f"{function.__name__}{arguments}", "error": traceback.format_exc()}


# JUDGEMENT
KNOWN_ISSUES = HERE.parent / "known_issues.txt"


def known_issues():
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                names.add(line.split()[0])
    return names


class Table:
    def __init__(self):
        self.rows = []

    def add(self, issue, label, value, target, passed, unit=""):
        """One figure. target None is a reported figure, passed is then ignored."""
        finite = value is not None and not (isinstance(value, float) and not math.isfinite(value))
        if target is None:
            verdict = "report" if finite else "fail"
        else:
            verdict = "pass" if finite and passed else "fail"
        text = "missing" if value is None else (f"{value:.3f}" if isinstance(value, float) else str(value))
        self.rows.append((issue, label, text + unit, target or "-", verdict))

    def print(self):
        width = max(len(row[1]) for row in self.rows)
        print(f"{'figure':{width}}  {'measured':>12}  {'target':18}  result")
        for _, label, value, target, verdict in self.rows:
            print(f"{label:{width}}  {value:>12}  {target:18}  {verdict}")


def judge_scene(table, result):
    for name, target in (("left", NEAR_DB), ("right", FAR_DB)):
        fixed = result["fixed"].get(name)
        floating = result["float"].get(name)
        table.add(f"bf_accuracy.snr_{name}", f"SNR improvement {name} fixed (dB)", fixed, f">= {target}",
                  fixed is not None and fixed >= target)
        table.add(None, f"SNR improvement {name} float64 (dB)", floating, None, True)
        gap = None if fixed is None or floating is None else abs(fixed - floating)
        table.add(f"bf_accuracy.match_{name}", f"|fixed - float64| {name} (dB)", gap, f"<= {MATCH_DB}",
                  gap is not None and gap <= MATCH_DB)
        check = result["check"].get(name)
        table.add(f"bf_accuracy.shadow_{name}", f"output less shadow sum {name} (dB)", check, "<= -30 (check)",
                  check is not None and check <= -30.0)
        valid_from, binaural_from, steady = result["starts"][name]
        table.add(None, f"v valid from tick {name}", valid_from, None, True)
        table.add(None, f"binaural from tick {name}", binaural_from, None, True)
        table.add(f"bf_accuracy.steady_{name}", f"binaural over last second {name}", "yes" if steady else "no",
                  "yes (check)", steady)


def sync_tag(ppm, latency_ms, seed=None):
    tag = f"{'m' if ppm < 0 else 'p'}{abs(ppm)}_{latency_ms}ms"
    return tag if seed is None else f"{tag}_seed{seed}"


def judge_sync(table, result):
    case = sync_case(result["ppm"], result["latency"], result["phase"], result["seed"])
    tag = sync_tag(result["ppm"], result["latency"], result["seed"])
    for name in EARS:
        figures = result["ears"][name]
        lock = figures["lock_frames"]
        table.add(f"bf_accuracy.sync_{tag}_{name}.lock", f"sync {case} {name} lock (frames)", lock,
                  f"<= {LOCK_FRAMES}", lock is not None and lock <= LOCK_FRAMES)
        for span in SYNC_SPANS:
            rms = figures[f"rms{span}"]
            table.add(f"bf_accuracy.sync_{tag}_{name}.rms{span}",
                      f"sync {case} {name} error RMS, first {span} frames locked (tick)", rms,
                      f"<= {ALIGN_RMS}", rms is not None and rms <= ALIGN_RMS)
        table.add(f"bf_accuracy.sync_{tag}_{name}.rms", f"sync {case} {name} error RMS, all locked (tick)",
                  figures["rms"], f"<= {ALIGN_RMS}", figures["rms"] is not None and figures["rms"] <= ALIGN_RMS)
        table.add(f"bf_accuracy.sync_{tag}_{name}.span",
                  f"sync {case} {name} error RMS, worst span of {SYNC_SPAN_MIN}+ frames from LOCKED (tick)",
                  figures["rms_span"], f"<= {ALIGN_RMS}",
                  figures["rms_span"] is not None and figures["rms_span"] <= ALIGN_RMS)
        table.add(f"bf_accuracy.sync_{tag}_{name}.peak", f"sync {case} {name} error peak (tick)", figures["peak"],
                  f"<= {ALIGN_PEAK}", figures["peak"] is not None and figures["peak"] <= ALIGN_PEAK)
        table.add(None, f"sync {case} {name} error mean (tick)", figures.get("mean"), None, True)
        window_means = figures.get("window_means")
        table.add(None, f"sync {case} {name} error mean per {SYNC_SPAN_MIN} frames locked (tick)",
                  window_means and f"{window_means[0]:+.3f} to {window_means[1]:+.3f}", None, True)
        table.add(f"bf_accuracy.sync_{tag}_{name}.held", f"sync {case} {name} ticks out of LOCKED",
                  figures["unlocked_after"], "0", figures["unlocked_after"] == 0)
        table.add(f"bf_accuracy.sync_{tag}_{name}.measured", f"sync {case} {name} measured ticks",
                  figures["measured_ticks"], "> 0 (check)", figures["measured_ticks"] > 0)


def first_difference(first, second):
    for index, (a, b) in enumerate(zip(first, second)):
        if a != b:
            return index
    return None


def judge_loss(table, results):
    clean = results.get("loss_redundant_clean")
    dropped = results.get("loss_redundant_drop")
    if clean and dropped:
        due = dropped["span"][0]
        for name in EARS:
            a, b = clean["outputs"][name], dropped["outputs"][name]
            same_length = a.size == b.size
            differing = int(np.count_nonzero(a != b)) if same_length else None
            table.add(f"bf_accuracy.loss_redundant_{name}", f"loss, redundant: samples changed {name}",
                      differing, "0", same_length and differing == 0)
            output = first_difference(a.tolist(), b.tolist())
            theta = first_difference(clean["theta"][name], dropped["theta"][name])
            table.add(None, f"loss, redundant: first changed sample {name} (ticks after due)",
                      None if output is None else output - due, None, True)
            table.add(None, f"loss, redundant: theta changed first {name} (ticks after due)",
                      None if theta is None else theta - due, None, True)
            table.add(None, f"loss, redundant: CONCEALED {name}", dropped["counters"][name]["CONCEALED"], None, True)
        lost = dropped["counters"]["left"].get("RX_LOST_FRAMES")
        refilled = (dropped["counters"]["left"]["RX_REFILLED"], clean["counters"]["left"]["RX_REFILLED"])
        table.add("bf_accuracy.loss_redundant_gap", "loss, redundant: left RX_LOST_FRAMES", lost, "1 (check)",
                  lost == 1)
        table.add("bf_accuracy.loss_redundant_refill", "loss, redundant: left RX_REFILLED over clean run",
                  refilled[0] - refilled[1], "1 (check)", refilled[0] - refilled[1] == 1)
    else:
        table.add("bf_accuracy.loss_redundant_left", "loss, redundant: samples changed", None, "0", False)
    plain = results.get("loss_plain_drop")
    scene = results.get("scene")
    if plain and scene:
        for name in EARS:
            table.add(None, f"loss, plain: SNR improvement {name} over {LOSS_SPAN} ticks (dB)",
                      plain["loss"][name], None, True)
            table.add(None, f"same ticks without the loss {name} (dB)", scene["loss_baseline"][name], None, True)
        lost = plain["counters"]["left"].get("RX_LOST_FRAMES")
        table.add("bf_accuracy.loss_plain_gap", "loss, plain: left RX_LOST_FRAMES", lost, "1 (check)", lost == 1)
        table.add(None, "loss, plain: left CONCEALED", plain["counters"]["left"]["CONCEALED"], None, True)
    else:
        table.add("bf_accuracy.loss_plain", "loss, plain: SNR improvement", None, None, False)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", choices=("scene", "loss", "sync"), default=["scene", "loss", "sync"],
                        help="a partial run prints its figures but does not pass")
    args = parser.parse_args()
    jobs_text = os.environ.get("BF_ACCURACY_JOBS", "")
    try:
        jobs = int(jobs_text) if jobs_text else (os.cpu_count() or 1)
    except ValueError:
        print(f"FAIL: BF_ACCURACY_JOBS={jobs_text} is not a number")
        return 1
    jobs = max(1, min(jobs, JOBS_MAX))
    full = sorted(args.only) == ["loss", "scene", "sync"]

    work = {}
    if "scene" in args.only or "loss" in args.only:
        work["scene"] = (scene_run,)
    if "loss" in args.only:
        work["loss_redundant_clean"] = (loss_run, True, False)
        work["loss_redundant_drop"] = (loss_run, True, True)
        work["loss_plain_drop"] = (loss_run, False, True)
    if "sync" in args.only:
        for case in SYNC_CASES:
            work[sync_key(*case)] = (sync_run, *case)

    wall = time.monotonic()
    results = {}
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = {key: pool.submit(guarded, *call) for key, call in work.items()}
        for key, future in futures.items():
            try:
                results[key] = future.result()
            except Exception:
                results[key] = {"name": key, "error": traceback.format_exc()}
    wall = time.monotonic() - wall
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(item.ru_utime + item.ru_stime for item in usage)

    failures = []
    for key, result in results.items():
        if "error" in result:
            failures.append(f"{key}: run failed\n{result['error']}")
    good = {key: result for key, result in results.items() if "error" not in result}

    table = Table()
    if "scene" in args.only:
        if "scene" in good:
            judge_scene(table, good["scene"])
        else:
            table.add("bf_accuracy.snr_left", "SNR improvement (dB)", None, f">= {NEAR_DB}", False)
    if "loss" in args.only:
        judge_loss(table, good)
    if "sync" in args.only:
        for ppm, latency, phase, seed in SYNC_CASES:
            key = sync_key(ppm, latency, phase, seed)
            if key in good:
                judge_sync(table, good[key])
            else:
                table.add(f"bf_accuracy.sync_{sync_tag(ppm, latency, seed)}", key, None, f"<= {ALIGN_RMS}", False)
    table.print()
    for key, result in results.items():
        if "cpu" in result:
            print(f"{key}: cpu {result['cpu']:.1f} s")
    print(f"{len(results)} runs on {jobs} processes: wall {wall:.1f} s, cpu {cpu:.1f} s")

    known = known_issues()
    known_misses = []
    for issue, label, value, target, verdict in table.rows:
        if verdict != "fail":
            continue
        if full and issue in known:
            known_misses.append(f"{issue}: {label} {value} against {target}")
            known.discard(issue)
        else:
            failures.append(f"{issue or label}: {label} {value} against {target}")
    if not full:
        failures.append(f"partial run ({' '.join(args.only)}), targets not judged")
    for issue in known_misses:
        print(f"KNOWN ISSUE: {issue}")
    measured = {row[0] for row in table.rows}
    for issue in sorted(name for name in known if name.startswith("bf_accuracy.")):
        if issue in measured:
            print(f"listed known issue met its target this run: {issue}")
        else:
            print(f"listed known issue not measured by this run: {issue}")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
