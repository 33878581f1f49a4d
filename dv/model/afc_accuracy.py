import argparse
import math
import os
import pathlib
import resource
import sys
import time
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(1, str(HERE.parent / "tests" / "cases"))

import afc_cases                                   # noqa: E402
import afc_regs as regs                            # noqa: E402
import afc_rules as rules                          # noqa: E402
from afc_float_model import PROBE, RECEIVER, FloatCanceller  # noqa: E402

# requirement figures
LOSS_DB = 1.0
CONVERGED_DB = -15.0
BIAS_DB = 6.0
CONTRAST_DB = 20.0

SECONDS = 10
RATE = afc_cases.RATE
RECORD_TICKS = RATE // 10  # misalignment every 0.1 s, judged at whole seconds
FIRST_JUDGED_SECOND = 2
JOBS_MAX = 6
MODELS = ("fixed", "float", "contrast")
COUNTERS = (("DIVERGE0", regs.DIVERGE0), ("DIVERGE1", regs.DIVERGE1), ("SAT", regs.SAT),
            ("CLIP", regs.CLIP), ("UNDERRUN", regs.UNDERRUN))
COEF_SCALE = float(1 << rules.COEF_FRAC)
FULL_SCALE = float(1 << (rules.SAMPLE_W - 1))
KNOWN_ISSUES = HERE.parent / "known_issues.txt"


def misalignment_db(truth, estimate):
    """10 log10(|f - fhat|^2 / |f|^2) per channel."""
    return 10.0 * np.log10(np.sum((truth - estimate) ** 2, axis=1) / np.sum(truth ** 2, axis=1))


def tone_level_db(samples):
    """RMS level in dBFS of the 1 kHz component, by a single DFT bin over whole periods."""
    samples = np.asarray(samples, dtype=np.float64)
    phasor = np.exp(-2j * math.pi * afc_cases.TONE_HZ / RATE * np.arange(samples.size))
    amplitude = 2.0 * abs(samples @ phasor) / samples.size
    return 20.0 * math.log10(amplitude / math.sqrt(2.0))


def known_issues():
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                names.add(line.split()[0])
    return names


# ONE SET
def run_set(name, seconds):
    import afc_model

    started = time.process_time()
    ticks = seconds * RATE
    case = afc_cases.OpenLoop(name, ticks)
    fixed = afc_model.AfcModel()
    for address, value in case.settings.items():
        if fixed.write(address, value):
            raise ValueError(f"setting 0x{address:03X} = 0x{value:X} refused")
    floating = FloatCanceller(case.settings, PROBE)
    contrast = FloatCanceller(case.settings, RECEIVER)
    truth = case.true_coefficients()

    errors = np.zeros((len(MODELS), rules.CHANNELS, ticks))
    probe_power = 0.0
    forward_power = 0.0
    saturated = 0
    records = {model: [] for model in MODELS}
    u_history = []
    for n in range(ticks):
        y0, y1 = case.microphone(n, u_history)
        g = case.g[n]
        fixed.fwd_push(g)
        e0, e1, u = fixed.tick(y0, y1)
        u_history.append(u)
        errors[0, 0, n] = e0
        errors[0, 1, n] = e1

        # float models see the same microphone samples
        for index, model in ((1, floating), (2, contrast)):
            model.fwd_push(g)
            f0, f1, _ = model.tick(y0, y1)
            errors[index, 0, n] = f0 * FULL_SCALE
            errors[index, 1, n] = f1 * FULL_SCALE

        # w of the fixed-point run is u - g wherever u did not saturate, after the envelope settles
        if n >= RECORD_TICKS:
            if abs(u) < FULL_SCALE - 1:
                probe_power += float(u - g) ** 2
                forward_power += float(g) ** 2
            else:
                saturated += 1

        if (n + 1) % RECORD_TICKS == 0:
            live = np.array(fixed.live, dtype=np.float64) / COEF_SCALE
            records["fixed"].append(misalignment_db(truth, live))
            records["float"].append(misalignment_db(truth, floating.coefficients))
            records["contrast"].append(misalignment_db(truth, contrast.coefficients))

    last = slice(ticks - RATE, ticks)
    counters = {}
    for label, address in COUNTERS:
        value, error = fixed.read(address)
        if error:
            raise ValueError(f"counter {label} not readable")
        counters[label] = value
    return {
        "name": name,
        "seconds": seconds,
        "misalignment": {model: np.array(rows).T for model, rows in records.items()},
        "tone_x": tone_level_db(case.x[last]),
        "tone_e": {model: [tone_level_db(errors[index, channel, last] / FULL_SCALE)
                           for channel in range(rules.CHANNELS)]
                   for index, model in enumerate(MODELS)},
        "probe_db": 10.0 * math.log10(probe_power / forward_power),
        "saturated": saturated,
        "counters": counters,
        "cpu": time.process_time() - started,
    }


def guarded_run(name, seconds):
    try:
        return run_set(name, seconds)
    except Exception:
        return {"name": name, "error": traceback.format_exc()}


# JUDGEMENT
def crossing_seconds(series):
    below = np.nonzero(series <= CONVERGED_DB)[0]
    return (below[0] + 1) * RECORD_TICKS / RATE if below.size else None


def judge(result, channel, full):
    """Rows of the table for one set and channel, and the misses among them."""
    name = result["name"]
    tonal = afc_cases.SETS[name]["sound"] == "tone"
    per_second = RATE // RECORD_TICKS
    checkpoints = {model: result["misalignment"][model][channel][per_second - 1::per_second]
                   for model in MODELS}
    misses = []
    figures = [checkpoints[model] for model in MODELS] + [result["probe_db"]]
    if tonal:
        figures += [result["tone_x"]] + [result["tone_e"][model][channel] for model in MODELS]
    if not all(np.all(np.isfinite(figure)) for figure in figures):
        misses.append(("figures", "a figure could not be computed"))

    fixed = checkpoints["fixed"]
    loss = np.abs(fixed - checkpoints["float"])[FIRST_JUDGED_SECOND - 1:]
    worst_loss = float(np.max(loss)) if loss.size else float("nan")
    # the tonal sets are judged by the bias contrast alone, their misalignment is only reported
    if not tonal and (not loss.size or not worst_loss <= LOSS_DB):
        misses.append(("implementation_loss", f"implementation loss {worst_loss:.2f} dB"))
    crossing = crossing_seconds(result["misalignment"]["fixed"][channel])
    if not tonal and (not full or not fixed[-1] <= CONVERGED_DB):
        misses.append(("convergence", f"misalignment {fixed[-1]:.2f} dB at {len(fixed)} s"))
    bias = result["tone_e"]["fixed"][channel] - result["tone_x"]
    attenuation = result["tone_x"] - result["tone_e"]["contrast"][channel]
    if tonal:
        if not full or not abs(bias) <= BIAS_DB:
            misses.append(("no_bias", f"tone at e {bias:+.2f} dB from x"))
        if not full or not attenuation > CONTRAST_DB:
            misses.append(("contrast", f"contrast attenuation {attenuation:.2f} dB"))

    rows = []
    for model in MODELS:
        columns = [f"{name:8}", f"{channel:2d}", f"{model:8}"]
        columns += [f"{value:6.1f}" for value in checkpoints[model]]
        tone_e = result["tone_e"][model][channel]
        if model == "fixed":
            columns += [f"{crossing:5.1f}" if crossing else "    -", f"{worst_loss:5.2f}"]
        else:
            series = result["misalignment"][model][channel]
            other = crossing_seconds(series)
            columns += [f"{other:5.1f}" if other else "    -", "    -"]
        if tonal:
            columns += [f"{result['tone_x']:7.1f}", f"{tone_e:7.1f}", f"{result['tone_x'] - tone_e:6.1f}"]
        else:
            columns += ["      -", "      -", "     -"]
        if model == "fixed":
            columns += [f"{result['probe_db']:6.2f}", "fail" if misses else "pass"]
        rows.append(" ".join(columns))
    return rows, misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seconds", type=int, default=SECONDS,
                        help="shorter runs print the figures but do not pass")
    parser.add_argument("--sets", nargs="*", default=list(afc_cases.SETS))
    args = parser.parse_args()
    jobs_text = os.environ.get("AFC_ACCURACY_JOBS", "")
    try:
        jobs = int(jobs_text) if jobs_text else (os.cpu_count() or 1)
    except ValueError:
        print(f"FAIL: AFC_ACCURACY_JOBS={jobs_text} is not a number")
        return 1
    jobs = max(1, min(jobs, JOBS_MAX, len(args.sets)))
    full = args.seconds == SECONDS and args.sets == list(afc_cases.SETS)

    wall = time.monotonic()
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = {name: pool.submit(guarded_run, name, args.seconds) for name in args.sets}
        results = []
        for name, future in futures.items():
            try:
                results.append(future.result())
            except Exception:
                results.append({"name": name, "error": traceback.format_exc()})
    wall = time.monotonic() - wall
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(item.ru_utime + item.ru_stime for item in usage)

    header = ["set     ", "ch", "model   "] + [f"{second:>5}s" for second in range(1, args.seconds + 1)]
    header += ["-15dB", " loss", " x tone", " e tone", " atten", " w/g dB", "result"]
    print("misalignment in dB at each second, -15dB the first 0.1 s step at or below -15 dB (s),")
    print("loss the largest |fixed - float| from 2 s on (dB, judged in the white sets only),")
    print("tones at 1 kHz over the last second of the tonal sets (dBFS), atten x tone less e tone (dB)")
    print(" ".join(header))
    known = known_issues()
    failures = []
    known_misses = []
    for result in results:
        if "error" in result:
            failures.append(f"{result['name']}: run failed\n{result['error']}")
            continue
        for channel in range(rules.CHANNELS):
            rows, misses = judge(result, channel, full)
            print("\n".join(rows))
            for target, text in misses:
                issue = f"afc_accuracy.{result['name']}.ch{channel}.{target}"
                if full and issue in known:
                    known_misses.append(f"{issue}: {text}")
                    known.discard(issue)
                else:
                    failures.append(f"{issue}: {text}")
    for name in afc_cases.SETS:
        if name not in [result["name"] for result in results]:
            failures.append(f"{name}: not run")
    for result in results:
        if "error" not in result:
            counters = " ".join(f"{key} {value}" for key, value in result["counters"].items())
            print(f"{result['name']}: u saturated on {result['saturated']} ticks after the first 0.1 s, "
                  f"fixed-point counters: {counters}, cpu {result['cpu']:.1f} s")
    print(f"{len(results)} sets of {args.seconds} s on {jobs} processes: wall {wall:.1f} s, cpu {cpu:.1f} s")
    if not full:
        failures.append(f"partial run ({args.seconds} s, sets {' '.join(args.sets)}), targets not judged")
    for issue in known_misses:
        print(f"KNOWN ISSUE: {issue}")
    for issue in sorted(name for name in known if name.startswith("afc_accuracy.")):
        print(f"listed known issue met its target this run: {issue}")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
