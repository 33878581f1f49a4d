import argparse
import os
import resource
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import bf_accuracy as accuracy

HELP = """Synchronization runs of make bf-accuracy over a fixed-seed draw of cases uniform over the
specification's conditions: rate offset -250 to +250 ppm, one-way latency 0.5 to 4 ms, right-ear phase 0 to 1
tick and a random link seed. The targets are the specification's (LOCKED within 256 frames, 0.1 tick RMS over
the first 100 frames after LOCKED and over every longer span from LOCKED, 0.5 tick peak). The sweep reports
how often each is missed and the worst figure, and exits 1 only when a run fails or a figure cannot be
computed."""

FIGURES = [("rms100", "RMS, first 100 frames after LOCKED (tick)", accuracy.ALIGN_RMS),
           ("rms300", "RMS, first 300 frames after LOCKED (tick)", accuracy.ALIGN_RMS),
           ("rms_span", f"RMS, worst span of {accuracy.SYNC_SPAN_MIN}+ frames from LOCKED (tick)",
            accuracy.ALIGN_RMS),
           ("peak", "peak from LOCKED (tick)", accuracy.ALIGN_PEAK),
           ("lock_frames", "LOCKED after the first packet (frames)", accuracy.LOCK_FRAMES)]


def draw(count, seed):
    rng = np.random.default_rng(seed)
    return [(round(float(rng.uniform(-250.0, 250.0)), 1), round(float(rng.uniform(0.5, 4.0)), 3),
             round(float(rng.uniform(0.0, 1.0)), 3), int(rng.integers(1 << 31))) for _ in range(count)]


def main():
    parser = argparse.ArgumentParser(description=HELP)
    parser.add_argument("--cases", type=int, default=288)
    parser.add_argument("--seed", type=int, default=1, help="seed of the draw of cases")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    if args.cases < 1 or args.jobs < 1:
        parser.error("--cases and --jobs must be at least 1")
    cases = draw(args.cases, args.seed)

    wall = time.monotonic()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(accuracy.guarded, [accuracy.sync_run] * len(cases), *zip(*cases)))
    wall = time.monotonic() - wall
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(item.ru_utime + item.ru_stime for item in usage)

    failures = []
    values = {key: [] for key, _, _ in FIGURES}
    for case, result in zip(cases, results):
        if "error" in result:
            failures.append(f"{accuracy.sync_case(*case)}: run failed\n{result['error']}")
            continue
        for ear, figures in result["ears"].items():
            for key, label, _ in FIGURES:
                value = figures.get(key)
                if value is None or not np.isfinite(value):
                    failures.append(f"{accuracy.sync_case(*case)} {ear}: {label} missing")
                else:
                    values[key].append((value, f"{accuracy.sync_case(*case)} {ear}"))

    print(f"{len(cases)} cases, draw seed {args.seed}, {2 * len(cases)} ear figures each, "
          f"{args.jobs} processes, wall {wall:.0f} s, cpu {cpu:.0f} s")
    width = max(len(label) for _, label, _ in FIGURES)
    print(f"{'figure':{width}}  {'target':>8}  {'missed':>20}  {'worst':>7}  worst case")
    for key, label, target in FIGURES:
        if not values[key]:
            continue
        missed = sum(value > target for value, _ in values[key])
        share = f"{missed} of {len(values[key])} ({100.0 * missed / len(values[key]):.1f}%)"
        worst, where = max(values[key])
        print(f"{label:{width}}  {'<= ' + format(target, 'g'):>8}  {share:>20}  {worst:7.3f}  {where}")

    # Without jitter the error left is the loop's steady offset, which follows the rate and the latency.
    corners = [(ppm, latency) for ppm in (250.0, -250.0) for latency in (0.5, 4.0)]
    with ProcessPoolExecutor(max_workers=min(args.jobs, len(corners))) as pool:
        steady = list(pool.map(accuracy.guarded, [accuracy.sync_run] * len(corners), *zip(*corners),
                               [accuracy.SYNC_RIGHT_PHASE] * len(corners), [None] * len(corners),
                               [0.0] * len(corners)))
    print("mean error over the locked run without jitter (tick):")
    for (ppm, latency), result in zip(corners, steady):
        case = accuracy.sync_case(ppm, latency)
        if "error" in result:
            failures.append(f"{case} without jitter: run failed\n{result['error']}")
            continue
        means = {ear: figures.get("mean") for ear, figures in result["ears"].items()}
        if any(mean is None or not np.isfinite(mean) for mean in means.values()):
            failures.append(f"{case} without jitter: mean missing")
            continue
        print(f"  {case}: " + ", ".join(f"{ear} {mean:+.4f}" for ear, mean in means.items()))
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
