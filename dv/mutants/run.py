"""Applies each mutant of the table to a copy of the project and runs its test.

A mutant is killed when its test reports a failure that is not a known issue (a
cycle watchdog counts), or when a bound checker's assertion fails in the run. A
copy that does not build, a run that ends by wall-clock time-out, a line that is
gone, a filter that selects no test and a non-zero exit with neither a failed test
nor a failed assertion all fail the run, as does a survivor that is not waived.
The test column is a make target, optionally followed by a colon and a cocotb
test filter, or eqy:NAME for a mutant
proved equivalent by eqy with dv/mutants/NAME.eqy, which reads the unmutated
sources from gold/ and the mutated ones from gate/ and passes only on PASS. A row
sby:NAME is a miter proof by SymbiYosys with dv/mutants/NAME.sby, in which the gold
copy of the mutated file names its module with a _gold suffix so that one miter
holds both designs, and which passes only on PASS. A row dsec:NAME runs the Yosys
script dv/mutants/NAME.ys in the mutated copy, and once a run on the unmutated
sources for all rows of that script, each writing design.aig, and has ABC's
sequential equivalence check (dsec) compare the two; it passes only when ABC
reports the networks equivalent. Each process of a proof may use 1,200 CPU
seconds, so that the outcome does not depend on the load of the machine, and a
proof still running after an hour is stopped. A proof past either limit is a
time-out, never a pass. A row that is neither
killed, equivalent nor waived fails the run, unless dv/known_issues.txt lists it as
mutant.ID with its reason: it is still run, printed as a known issue and counted
apart.

A proof that passed is recorded in dv/mutants/proofs.txt with one SHA-256 over its
script and the files the script reads, unmutated and mutated. A later run reuses the
proof only when that hash is the same, and reruns it when the record is missing or
the hash differs; --rerun-proofs reruns every proof.
Usage: run.py [--units PREFIX,...] [--ids N,...] [--proofs] [--rerun-proofs] [--baseline] [--jobs N]
              [--build DIR] [--table CSV]
"""

import argparse
import csv
import hashlib
import io
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
TABLE_PATH = "dv/mutants/table.csv"
SKIP_PARTS = {".git", "build"}
TIME_LIMIT = 1200
PROOF_CPU_LIMIT = 1200  # CPU seconds of each process of a proof
PROOF_WALL_LIMIT = 3600  # backstop, far above the CPU limit on a loaded machine
MAX_WAIVED = 2
PROOFS = ("eqy:", "sby:", "dsec:")
PROOF_RECORD = ROOT / "dv" / "mutants" / "proofs.txt"
RECORD_HEADER = ("# Written by dv/mutants/run.py: the equivalence proofs of table.csv that passed, as row,\n"
                 "# SHA-256 of the proof script and the files it reads (unmutated and mutated), result.\n")


def copy_tree(target):
    """Copies the whole project, so a test never fails for a file left behind."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for source in ROOT.iterdir():
        if source.name in SKIP_PARTS or source.name.startswith("build-"):
            continue
        if target.resolve().is_relative_to(source.resolve()):
            continue
        if source.is_dir():
            shutil.copytree(source, target / source.name, symlinks=True,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, target / source.name)


# LINE TRACKING
def git(*args):
    result = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def row_key(row):
    """A row as drawn: its id, file and old text. A row put back on the line that took over its job
    is a new key, so its line is followed from the commit that put it back."""
    return row["id"], row["file"], row["old"]


def draw_commits():
    """The commit in which each row, as it stands, first entered the table."""
    log = git("log", "--reverse", "--format=%H", "--", TABLE_PATH)
    first = {}
    for commit in (log or "").split():
        text = git("show", f"{commit}:{TABLE_PATH}")
        if text is None:
            continue
        for row in csv.DictReader(io.StringIO(text)):
            first.setdefault(row_key(row), commit)
    return first


def track(commit, path, number):
    """Maps a line of path at commit to the working tree, or None if it was changed."""
    diff = git("diff", "-U0", commit, "--", path)
    if diff is None:
        return None
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        old_start, old_count = int(match[1]), int(match[2] or 1)
        new_start, new_count = int(match[3]), int(match[4] or 1)
        if old_count == 0:
            old_start += 1
        if new_count == 0:
            new_start += 1
        if number < old_start:
            break
        if number < old_start + old_count:
            return None
        shift = (new_start + new_count) - (old_start + old_count)
    return number + shift


def locate(row, lines, commit):
    """The drawn line, followed through later commits; a line that moved is found by its text, nearest first."""
    drawn = int(row["line"])
    if commit:
        tracked = track(commit, row["file"], drawn)
        if tracked is not None and 0 < tracked <= len(lines) and lines[tracked - 1].strip() == row["old"]:
            return tracked - 1
        if tracked is not None:
            drawn = tracked
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - (drawn - 1)))


def apply(target, row, commit):
    path = target / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = locate(row, lines, commit)
    if number is None:
        return None
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number + 1


# RESULTS
def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    lines = [line.strip() for line in path.read_text().splitlines()]
    return {line.split()[0] for line in lines if line and not line.startswith("#")}


def checker_names():
    """The labels and messages of the bound checkers' assertions, as one pattern for a log line's end.

    The simulator ends a report of a failed assertion with its message, or with its hierarchical
    name, whose last part is the label."""
    labels, messages = set(), set()
    for path in (ROOT / "dv" / "checkers").glob("*.sv"):
        text = path.read_text()
        labels.update(re.findall(r"\b(\w+)\s*:\s*assert\s+property\b", text))
        for message in re.findall(r'\$error\(\s*"((?:[^"\\]|\\.)*)"', text):
            parts = re.split(r"%\d*[a-zA-Z]", message)
            messages.add(".*?".join(re.escape(part) for part in parts))
    if not labels:
        raise SystemExit("FAIL: no labelled assertion found in dv/checkers")
    names = [rf"\.(?:{'|'.join(sorted(labels))})"] + sorted(messages)
    return re.compile(rf"(?:{'|'.join(names)})\s*$")


CHECKER_NAMES = checker_names()


def assertion_fired(build):
    """True when a log of the run reports a failed assertion of a bound checker."""
    for log in build.rglob("*.log"):
        with log.open(errors="replace") as handle:
            if any(CHECKER_NAMES.search(line) for line in handle):
                return True
    return False


def outcome(build, status):
    """The row's result and, for a kill, what caught it (test, assertion or both).

    A failure of a test that already fails unmutated (a known issue) is no kill. A failed assertion
    makes the simulator exit non-zero and is a kill whether the results file is whole, partial or
    missing. A run that exits non-zero with neither is an error, never a kill or a pass."""
    results = list(build.rglob("results.xml"))
    known = known_issues()
    cases = 0
    failed = broken = False
    for result in results:
        try:
            root = ET.parse(result).getroot()
        except ET.ParseError:
            broken = True
            continue
        for case in root.iter("testcase"):
            cases += 1
            name = f"{case.get('classname')}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            failed = failed or (bad and name not in known)
    fired = status != 0 and assertion_fired(build)
    if failed or fired:
        return "killed", " and ".join(how for how, seen in (("test", failed), ("assertion", fired)) if seen)
    if not results:
        return "no-build", ""
    if broken:
        return "error: a results file does not parse", ""
    if not cases:
        return "no test", ""
    if status != 0:
        return f"error: exit status {status} with every test passed and no failed assertion", ""
    return "survived", ""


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


def stop_session(session):
    """Kills every process of a session, whose make and solvers run in process groups of their own."""
    for _ in range(3):
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                fields = (entry / "stat").read_text().rpartition(")")[2].split()
                if int(fields[3]) == session:
                    os.kill(int(entry.name), signal.SIGKILL)
            except (OSError, ValueError, IndexError):
                continue
        time.sleep(1)


def cpu_limit():
    """Run in a proof's process before it starts; the kernel stops the process at the limit."""
    resource.setrlimit(resource.RLIMIT_CPU, (PROOF_CPU_LIMIT, PROOF_CPU_LIMIT + 10))


TIMEOUT = f"proof timeout after {PROOF_CPU_LIMIT} CPU-s or {PROOF_WALL_LIMIT} s"


def wait_proof(proof, limit):
    """Waits for a proof started in a session of its own; on a time-out stops the whole session.

    A process that the kernel stopped at its CPU limit counts as a time-out as well."""
    try:
        proof.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        stop_session(proof.pid)
        proof.wait()
        return False
    return proof.returncode not in (-signal.SIGXCPU, -signal.SIGKILL)


def write_aiger(script, side, log, start):
    """One side to AIGER with the row's Yosys script; None when it is written, else the row's result."""
    left = PROOF_WALL_LIMIT - (time.monotonic() - start)
    build = subprocess.Popen(["yosys", "-q", "-l", "yosys.log", "-s", str(script)], cwd=side,
                             stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                             preexec_fn=cpu_limit, env=dict(os.environ, TMPDIR="/tmp"))
    if not wait_proof(build, max(left, 1)):
        return TIMEOUT
    if build.returncode != 0 or not (side / "design.aig").exists():
        return "proof error: no AIGER"
    return None


# Rows of one script compare against one gold AIGER, written by the first of them in each run.
GOLD_LOCK = threading.Lock()
GOLD_AIGER = {}


def gold_aiger(script, build, start):
    """The unmutated side of a dsec script, as (folder, None) or (None, the row's result)."""
    with GOLD_LOCK:
        entry = GOLD_AIGER.setdefault(script.stem, {"lock": threading.Lock()})
    with entry["lock"]:
        if "result" not in entry:
            gold = build / f"gold-{script.stem}"
            if gold.exists():
                shutil.rmtree(gold)
            gold.mkdir(parents=True)
            for part in ("rtl", "dv"):
                shutil.copytree(ROOT / part, gold / part, ignore=shutil.ignore_patterns("__pycache__"))
            with (gold / "dsec.log").open("w") as log:
                entry["result"] = (gold, write_aiger(script, gold, log, start))
        gold, result = entry["result"]
        return (None, result) if result else (gold, None)


def prove_dsec(target, name):
    """Both sides to AIGER with one Yosys script, then ABC's dsec on the pair."""
    script = ROOT / "dv" / "mutants" / f"{name}.ys"
    start = time.monotonic()
    env = dict(os.environ, TMPDIR="/tmp")  # ABC hangs on a long TMPDIR
    gold, result = gold_aiger(script, target.parent, start)
    if result:
        return result
    with (target / "dsec.log").open("w") as log:
        result = write_aiger(script, target, log, start)
        if result:
            return result
        left = PROOF_WALL_LIMIT - (time.monotonic() - start)
        with (target / "abc.log").open("w") as abc_log:
            proof = subprocess.Popen(["yosys-abc", "-c", f"dsec {gold / 'design.aig'} design.aig"],
                                     cwd=target, stdout=abc_log, stderr=subprocess.STDOUT,
                                     start_new_session=True, preexec_fn=cpu_limit, env=env)
            if not wait_proof(proof, max(left, 1)):
                return TIMEOUT
    output = (target / "abc.log").read_text()
    verdicts = re.findall(r"^Networks are (.*)$", output, re.MULTILINE)
    if proof.returncode == 0 and len(verdicts) == 1 and verdicts[0].startswith("equivalent"):
        return "equivalent"
    return f"proof {verdicts[0].strip() if verdicts else 'error'}"


def prove(target, row):
    """Runs eqy, sby or dsec on the unmutated sources (gold) against the mutated copy (gate)."""
    tool, _, name = row["test"].partition(":")
    if tool == "dsec":
        return prove_dsec(target, name)
    gold = target / "gold"
    gold.mkdir()
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, gold / part, ignore=shutil.ignore_patterns("__pycache__"))
    (target / "gate").symlink_to(target)
    if tool == "sby":
        source = gold / row["file"]
        module = Path(row["file"]).stem
        text, count = re.subn(rf"^module {module}\b", f"module {module}_gold", source.read_text(),
                              flags=re.MULTILINE)
        if count != 1:
            return "proof error: module not renamed"
        source.write_text(text)
    config = ROOT / "dv" / "mutants" / f"{name}.{tool}"
    # The proof runs in a session of its own, so a time-out also stops the solvers it started.
    with (target / f"{tool}.log").open("w") as log:
        proof = subprocess.Popen([tool, "-f", "-d", "proof", str(config)], cwd=target,
                                 stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                 preexec_fn=cpu_limit)
        if not wait_proof(proof, PROOF_WALL_LIMIT):
            return TIMEOUT
    verdicts = [word for word in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if (target / "proof" / word).exists()]
    if proof.returncode == 0 and verdicts == ["PASS"]:
        return "equivalent"
    return f"proof {'/'.join(verdicts) or 'error'}"


# PROOF REUSE
RECORD_LOCK = threading.Lock()
SOURCE = re.compile(r"(?<![\w/.])(?:gold/|gate/)?((?:rtl|dv|tools)/[\w./-]+\.(?:sv|svh|v|f|sh))\b")


def read_paths(config):
    """The project files a proof script names, with file lists expanded, in order."""
    paths = []

    def add(path):
        if path in paths:
            return
        paths.append(path)
        if path.endswith(".f") and (ROOT / path).exists():
            folder = Path(path).parent
            for line in (ROOT / path).read_text().splitlines():
                line = line.split("//")[0].strip()
                if line and not line.startswith(("+", "-")):
                    add(str(folder / line))

    for match in SOURCE.finditer(config.read_text()):
        add(match[1])
    return paths


def proof_hash(target, row):
    """SHA-256 over the script and both copies of every file it reads, or None if one is missing."""
    tool, _, name = row["test"].partition(":")
    config = ROOT / "dv" / "mutants" / f"{name}.{'ys' if tool == 'dsec' else tool}"
    if not config.exists():
        return None
    paths = read_paths(config)
    if not paths:
        return None
    digest = hashlib.sha256()
    digest.update(f"{row['test']}\n".encode())
    digest.update(config.read_bytes())
    for path in paths:
        for side in (ROOT, target):
            if not (side / path).is_file():
                return None
            digest.update(f"\n{path}\n".encode())
            digest.update((side / path).read_bytes())
    return digest.hexdigest()


def proof_records():
    records = {}
    if PROOF_RECORD.exists():
        for line in PROOF_RECORD.read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and not line.startswith("#"):
                records[fields[0]] = (fields[1], fields[2])
    return records


def record_proof(row_id, digest):
    with RECORD_LOCK:
        records = proof_records()
        records[row_id] = (digest, "equivalent")
        order = sorted(records, key=int)
        PROOF_RECORD.write_text(RECORD_HEADER + "".join(f"{i} {records[i][0]} {records[i][1]}\n" for i in order))


BLOCKS = ("Lintel-ATTN", "Lintel-AFC", "Lintel-BF")
ALWAYS_COUNTED = ("waived", "open, listed as a known issue", "failed")


def block_of(row):
    """The block whose file list holds the row's file, by its prefix."""
    stem = Path(row["file"]).stem
    return "Lintel-BF" if stem.split("_")[1] == "bf" else \
        "Lintel-AFC" if stem.split("_")[1] == "afc" else "Lintel-ATTN"


def run_one(row, build, commit, baseline=False, rerun=False):
    target = build / f"{'b' if baseline else 'm'}{row['id']}"
    copy_tree(target)
    start = time.monotonic()
    number = int(row["line"]) if baseline else apply(target, row, commit)
    caught = ""
    reuse = ""
    if number is None:
        result = "line gone"
    elif row["test"].startswith(PROOFS):
        digest = proof_hash(target, row)
        recorded = proof_records().get(row["id"])
        if digest and recorded == (digest, "equivalent") and not rerun:
            result, reuse = "equivalent", "reused"
        else:
            why = ("asked" if rerun else "no record" if recorded is None
                   else "hash changed" if digest else "no hash")
            result = prove(target, row)
            reuse = f"rerun, {why}"
            if result == "equivalent" and digest:
                record_proof(row["id"], digest)
    else:
        make_target, _, test_filter = row["test"].partition(":")
        env = dict(os.environ)
        env.pop("COCOTB_TEST_FILTER", None)
        if test_filter:
            names = "|".join(re.escape(name) for name in test_filter.split("|"))
            env["COCOTB_TEST_FILTER"] = rf"\.(?:{names})$"
        with (target / "run.log").open("w") as log:
            try:
                run = subprocess.run(["make", "-C", str(target), make_target, f"BUILD={target}/build"],
                                     stdout=log, stderr=subprocess.STDOUT, timeout=TIME_LIMIT, env=env)
                result, caught = outcome(target / "build", run.returncode)
            except subprocess.TimeoutExpired:
                result = "timeout"
    seconds = time.monotonic() - start
    how = f" by {caught}" if caught else f" (proof {reuse})" if reuse else ""
    print(f"mutant {row['id']} {row['file']}:{number or row['line']} {row['test']}: {result}{how} "
          f"({seconds:.0f} s)", flush=True)
    return result, caught, seconds, reuse


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--proofs", action="store_true", help="only the rows proved by eqy, sby or dsec")
    parser.add_argument("--rerun-proofs", action="store_true",
                        help="run every proof even where its record matches")
    parser.add_argument("--baseline", action="store_true",
                        help="run the selected rows' tests on unmutated copies; every one must pass")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default=os.environ.get("BUILD", str(ROOT / "build")))
    parser.add_argument("--table", default=str(TABLE),
                        help="another table with the same ids, such as an earlier version for a time comparison")
    args = parser.parse_args()
    with Path(args.table).open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        prefixes = tuple(args.units.split(","))
        rows = [r for r in rows if Path(r["file"]).stem.startswith(prefixes)]
    if args.ids:
        ids = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in ids]
    if args.proofs:
        rows = [r for r in rows if r["test"].startswith(PROOFS)]
    if not rows:
        print("FAIL: no mutant selected")
        return 1
    waived = waivers()
    if len(waived) > MAX_WAIVED:
        print(f"FAIL: {len(waived)} mutants waived, at most {MAX_WAIVED} allowed")
        return 1
    commits = draw_commits()
    if not commits:
        print("warning: no history of the table, so moved lines are found by their text alone")
    # the proofs take longest, so they start first
    rows.sort(key=lambda row: not row["test"].startswith(PROOFS))
    build = Path(args.build).resolve() / "mutants"
    start = time.monotonic()
    if args.baseline:
        rows = [r for r in rows if not r["test"].startswith(PROOFS)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build, commits.get(row_key(row)), args.baseline,
                                                          args.rerun_proofs), rows))
    if args.baseline:
        bad = [row["id"] for row, (result, _, _, _) in zip(rows, results) if result != "survived"]
        print(f"baseline: {len(rows) - len(bad)} unmutated runs passed" + (f", failed: {bad}" if bad else ""))
        return 1 if bad else 0
    known = known_issues()
    failures = 0
    listed = 0
    counts = {}
    for row, (result, caught, _, _) in zip(rows, results):
        if result == "killed" and caught != row.get("caught", caught):
            print(f"mutant {row['id']} caught by {caught}, the table says {row['caught'] or 'nothing'}")
        if result == "killed":
            kind = "killed by the test alone" if caught == "test" else \
                "killed by an assertion alone" if caught == "assertion" else "killed by the test and an assertion"
        elif result == "equivalent":
            kind = f"proved equivalent by {row['test'].partition(':')[0]}"
        elif result == "survived" and row["id"] in waived:
            print(f"mutant {row['id']} survives and is waived: {waived[row['id']]}")
            kind = "waived"
        elif f"mutant.{row['id']}" in known:
            print(f"KNOWN ISSUE: mutant {row['id']} {result}")
            listed += 1
            kind = "open, listed as a known issue"
        else:
            print(f"FAIL: mutant {row['id']} {result}")
            failures += 1
            kind = "failed"
        block = block_of(row)
        counts.setdefault(block, {}).setdefault(kind, []).append(row["id"])
    for block in sorted(counts, key=BLOCKS.index):
        total = sum(len(ids) for ids in counts[block].values())
        print(f"{block}: {total} rows")
        for kind in sorted(set(counts[block]) | set(ALWAYS_COUNTED)):
            ids = counts[block].get(kind, [])
            print(f"  {kind}: {len(ids)}" + (f" ({', '.join(ids)})" if ids else ""))
    by_assertion = sum(1 for result, caught, _, _ in results if result == "killed" and "assertion" in caught)
    alone = sum(1 for result, caught, _, _ in results if result == "killed" and caught == "assertion")
    busy = sum(seconds for _, _, seconds, _ in results)
    reused = [row["id"] for row, (_, _, _, reuse) in zip(rows, results) if reuse == "reused"]
    rerun = [row["id"] for row, (_, _, _, reuse) in zip(rows, results) if reuse.startswith("rerun")]
    if reused or rerun:
        print(f"proofs reused: {', '.join(reused) or 'none'}; proofs rerun: {', '.join(rerun) or 'none'}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{by_assertion} kills with a failed assertion, {alone} of them by the assertion alone")
    print(f"{len(rows) - failures - listed} passed, {listed} known issues, {failures} failed, "
          f"{time.monotonic() - start:.0f} s wall, {busy:.0f} s of runs at {args.jobs} jobs, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
