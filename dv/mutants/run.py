"""Applies each mutant of the table to a copy of the project and runs its test.

A mutant is killed when its test reports a failure (a cycle watchdog counts). A
copy that does not build, or a run that ends by wall-clock time-out, is no kill.
The test column is a make target, optionally followed by a colon and a cocotb
test filter. Usage: run.py [--units PREFIX,...] [--ids N,...] [--jobs N]
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
COPY_PARTS = ["rtl", "dv", "tools", "Makefile"]
TIME_LIMIT = 1200
MAX_WAIVED = 2


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for part in COPY_PARTS:
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, target / part, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target / part)


def apply(target, row):
    """Mutates the drawn line; a line that moved is found by its text, nearest first."""
    path = target / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    drawn = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda i: abs(i - drawn))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    lines = [line.strip() for line in path.read_text().splitlines()]
    return {line.split()[0] for line in lines if line and not line.startswith("#")}


def outcome(build):
    """A failure of a test that already fails unmutated (a known issue) is no kill."""
    results = list(build.rglob("results.xml"))
    if not results:
        return "no-build"
    known = known_issues()
    for result in results:
        root = ET.parse(result).getroot()
        for case in root.iter("testcase"):
            name = f"{case.get('classname')}.{case.get('name')}"
            failed = case.find("failure") is not None or case.find("error") is not None
            if failed and name not in known:
                return "killed"
    return "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        prefixes = tuple(args.units.split(","))
        rows = [r for r in rows if Path(r["file"]).stem.startswith(prefixes)]
    if args.ids:
        ids = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in ids]
    if not rows:
        print("FAIL: no mutant selected")
        return 1
    waived = waivers()
    if len(waived) > MAX_WAIVED:
        print(f"FAIL: {len(waived)} mutants waived, at most {MAX_WAIVED} allowed")
        return 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, rows))
    survivors = 0
    for row, result in zip(rows, results):
        if result == "killed":
            continue
        if result == "survived" and row["id"] in waived:
            print(f"mutant {row['id']} survives and is waived: {waived[row['id']]}")
            continue
        survivors += 1
    print(f"{len(rows) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def waivers():
    """Survivors shown to be equivalent by reasoning, each with its reason."""
    path = ROOT / "dv" / "mutants" / "waivers.txt"
    waived = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            number, _, reason = line.partition(" ")
            waived[number] = reason.strip()
    return waived


def run_one(row):
    target = ROOT / "build" / "mutants" / f"m{row['id']}"
    copy_tree(target)
    if not apply(target, row):
        result = "line gone"
    else:
        make_target, _, test_filter = row["test"].partition(":")
        env = dict(os.environ)
        if test_filter:
            env["COCOTB_TEST_FILTER"] = test_filter
        try:
            subprocess.run(["make", "-C", str(target), make_target, f"BUILD={target}/build"],
                           capture_output=True, text=True, timeout=TIME_LIMIT, env=env)
            result = outcome(target / "build")
        except subprocess.TimeoutExpired:
            result = "timeout"
    print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {result}", flush=True)
    return result


if __name__ == "__main__":
    sys.exit(main())
