"""Measures what each coverage run adds and picks the cheapest set of top-level runs that keeps a block's
figures and cover points.

Every run folder must hold the coverage.dat, time.txt and status of a finished run. The runs given with
--always (unit benches) are taken in every set. Top-level runs are then added greedily by the points they add
per CPU second until every cover point that the given runs reach is reached and the line and branch figures are
within --slack percentage points of the figures of all runs together (and at or above the target)."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

import report


def cpu_seconds(run):
    found = re.search(r"(\d+) s CPU", (run / "time.txt").read_text())
    if not found:
        raise report.CoverageError(f"{run}: no CPU time in time.txt")
    return int(found.group(1))


def reached(run, rtl, excluded, root, scope, work):
    """Sets of the lines, branches and cover points that one run reached, with the totals of the block."""
    info = Path(work) / f"{run.name}.info"
    command = ["verilator_coverage", "--write-info", str(info), str(run / "coverage.dat")]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise report.CoverageError(f"{run}: {result.stderr.strip()}")
    data = report.parse_info(info)
    files = {path for path, _has_module in report.rtl_files(rtl)}
    lines, branches, all_lines, all_branches = set(), set(), set(), set()
    for path in files & set(data):
        skip = excluded.get(path, set())
        for number, count in data[path]["lines"].items():
            if number not in skip:
                all_lines.add((path, number))
                if count > 0:
                    lines.add((path, number))
        for key, count in data[path]["branches"].items():
            if key[0] not in skip:
                all_branches.add((path, key))
                if count > 0:
                    branches.add((path, key))
    points = {name for name, count in report.user_points(run / "coverage.dat", scope).items() if count > 0}
    return {"lines": lines, "branches": branches, "points": points, "all_lines": all_lines,
            "all_branches": all_branches}


def figures(chosen, measured, totals):
    lines = set().union(*(measured[run]["lines"] for run in chosen))
    branches = set().union(*(measured[run]["branches"] for run in chosen))
    points = set().union(*(measured[run]["points"] for run in chosen))
    return (report.percent(len(lines), len(totals["lines"])), report.percent(len(branches), len(totals["branches"])),
            points, lines, branches)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, required=True)
    parser.add_argument("--scope", required=True, help="instance name of the block's cover module")
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--slack", type=float, default=0.5, help="percentage points below the figures of all runs")
    parser.add_argument("--always", type=Path, nargs="*", default=[])
    parser.add_argument("runs", type=Path, nargs="+")
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    excluded = report.exclusions(args.exclude, root)

    everything = args.always + args.runs
    failed = report.check_runs(everything)
    if failed:
        for problem in failed:
            print(f"FAIL: {problem}")
        return 1
    with tempfile.TemporaryDirectory() as work:
        measured = {run: reached(run, args.rtl, excluded, root, args.scope, work) for run in everything}
    totals = {"lines": set().union(*(m["all_lines"] for m in measured.values())),
              "branches": set().union(*(m["all_branches"] for m in measured.values()))}
    cost = {run: cpu_seconds(run) for run in everything}
    line_all, branch_all, points_all, lines_all, branches_all = figures(everything, measured, totals)

    print(f"{'run':<34} {'CPU s':>7} {'lines':>6} {'branch':>6} {'points':>6} {'own l':>6} {'own b':>6} own points")
    for run in everything:
        others = [other for other in everything if other != run]
        _l, _b, points_others, lines_others, branches_others = figures(others, measured, totals)
        own_points = sorted(measured[run]["points"] - points_others)
        print(f"{run.name:<34} {cost[run]:>7} {len(measured[run]['lines']):>6} {len(measured[run]['branches']):>6} "
              f"{len(measured[run]['points']):>6} {len(measured[run]['lines'] - lines_others):>6} "
              f"{len(measured[run]['branches'] - branches_others):>6} {' '.join(own_points)}")
    print(f"all runs: line {line_all:.2f}%, branch {branch_all:.2f}%, {len(points_all)} cover points, "
          f"{sum(cost.values())} CPU s")

    # GREEDY CHOICE
    line_goal = max(report.TARGET, line_all - args.slack)
    branch_goal = max(report.TARGET, branch_all - args.slack)
    chosen = list(args.always)
    remaining = list(args.runs)

    def short(chosen):
        line, branch, points, _lines, _branches = figures(chosen, measured, totals)
        return points_all - points, line < line_goal, branch < branch_goal

    while any(short(chosen)) and remaining:
        _l, _b, points, lines, branches = figures(chosen, measured, totals)

        def gain(run):
            new_points = len(measured[run]["points"] - points)
            new_items = len(measured[run]["lines"] - lines) + len(measured[run]["branches"] - branches)
            return (1000 * new_points + new_items) / max(cost[run], 1)

        best = max(remaining, key=gain)
        chosen.append(best)
        remaining.remove(best)
    # drop a run that the others make up for, dearest first
    for run in sorted([run for run in chosen if run not in args.always], key=lambda run: -cost[run]):
        trial = [other for other in chosen if other != run]
        if not any(short(trial)):
            chosen = trial
    line, branch, points, _lines, _branches = figures(chosen, measured, totals)
    print(f"chosen: {' '.join(run.name for run in chosen if run not in args.always)}")
    print(f"chosen runs: line {line:.2f}%, branch {branch:.2f}%, {len(points)} of {len(points_all)} cover points, "
          f"{sum(cost[run] for run in chosen)} CPU s of {sum(cost.values())}")
    missing = sorted(points_all - points)
    if missing or line < line_goal or branch < branch_goal:
        print("FAIL: no set of the given runs meets the goals: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
