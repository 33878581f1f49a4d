"""Merges the Verilator coverage of every run of each block and reports line and branch coverage per RTL file
and the test plan's cover points, block by block."""

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

TARGET = 90.0


class CoverageError(Exception):
    pass


def rtl_files(filelist):
    """RTL files of the list, each with a flag telling whether it holds a module."""
    files = []
    for line in filelist.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            path = (filelist.parent / line).resolve()
            files.append((path, bool(re.search(r"^\s*module\s", path.read_text(), re.MULTILINE))))
    return files


def function_lines(path, name):
    """Lines of a function, from its header to its endfunction."""
    text = path.read_text().splitlines()
    for number, line in enumerate(text, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
            for end in range(number, len(text) + 1):
                if re.match(r"^\s*endfunction\b", text[end - 1]):
                    return range(number, end + 1)
    raise CoverageError(f"no function {name} in {path.name}")


def exclusions(path, root):
    """Lines 'FILE LINE[-LINE] reason' or 'FILE function NAME reason', FILE from the repository root."""
    excluded = {}
    if not path.exists():
        raise CoverageError(f"no exclusion file {path}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        by_function = re.match(r"^(\S+)\s+function\s+(\w+)\s+(\S.*)$", line)
        by_line = re.match(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if by_function:
            name, function, _ = by_function.groups()
            lines = function_lines(root / name, function)
        elif by_line:
            name, first, last, _ = by_line.groups()
            lines = range(int(first), int(last or first) + 1)
        else:
            raise CoverageError(f"{path.name}:{number}: needs a file, a line, range or function, and a reason")
        excluded.setdefault((root / name).resolve(), set()).update(lines)
    return excluded


def plan_points(path):
    """Cover points of the test plan: 'NAME description', NAME as below the cover module."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) != 2:
            raise CoverageError(f"{path.name}:{number}: needs a cover point and its description")
        points.append((parts[0], parts[1]))
    if not points:
        raise CoverageError(f"no cover point in {path.name}")
    return points


def known_issues(path):
    names = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            parts = line.split(None, 1)
            names[parts[0]] = parts[1] if len(parts) > 1 else ""
    return names


def check_runs(runs):
    """Status of every run: its status file, written by the run script, must say 0."""
    failed = []
    for run in runs:
        status = run / "status"
        if not status.exists():
            failed.append(f"{run.name}: did not finish (no status file)")
        elif status.read_text().strip() != "0":
            failed.append(f"{run.name}: failed with status {status.read_text().strip()}")
    return failed


def merge(data_files, out):
    merged = out / "merged.dat"
    info = out / "merged.info"
    annotated = out / "annotated"
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverageError(f"{' '.join(command[:2])} failed: {result.stderr.strip()}")
    return merged, info


def parse_info(info):
    """Per source file: {line: count} for lines and {(line, block, branch): count} for branches."""
    files = {}
    current = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            current = files.setdefault(Path(os.path.normpath(raw[3:])).resolve(), {"lines": {}, "branches": {}})
        elif raw.startswith("DA:"):
            line, count = raw[3:].split(",")[:2]
            current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
        elif raw.startswith("BRDA:"):
            fields = raw[5:].split(",")
            key = (int(fields[0]), fields[1], fields[2])
            current["branches"][key] = current["branches"].get(key, 0) + (0 if fields[3] == "-" else int(fields[3]))
        elif raw in ("end_of_record", "") or raw.split(":")[0] in ("TN", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"):
            continue
        else:
            raise CoverageError(f"unparsed line in {info.name}: {raw}")
    return files


def user_points(merged, scope):
    """Hit counts of the cover points below the cover module, by name below it."""
    counts = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C "):
            continue
        found = pattern.match(raw)
        if not found:
            raise CoverageError(f"unparsed line in {merged.name}: {raw[:120]}")
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        hierarchy = fields.get("h", "")
        if f".{scope}." not in hierarchy:
            continue
        name = hierarchy.split(f".{scope}.", 1)[1]
        name = name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
        counts[name] = counts.get(name, 0) + int(found.group(2))
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    return f"{percent(hit, total):7.1f}" if total else f"{'-':>7}"


def row(name, lines_hit, lines, branches_hit, branches):
    return (f"{name:<24} {lines_hit:>6} {lines:>6} {shown(lines_hit, lines)} "
            f"{branches_hit:>6} {branches:>6} {shown(branches_hit, branches)}")


def file_rows(rtl, data, excluded, root):
    rows = []
    for path, has_module in rtl_files(rtl):
        if path not in data:
            # Verilator gives a module of bare instances and ports no point to count.
            if has_module:
                rows.append({"file": str(path.relative_to(root)), "lines": 0, "lines_hit": 0,
                             "branches": 0, "branches_hit": 0, "excluded_lines": 0, "points": False})
            continue
        skip = excluded.get(path, set())
        lines = {n: c for n, c in data[path]["lines"].items() if n not in skip}
        branches = [c for key, c in data[path]["branches"].items() if key[0] not in skip]
        rows.append({
            "file": str(path.relative_to(root)),
            "lines": len(lines),
            "lines_hit": sum(1 for c in lines.values() if c > 0),
            "branches": len(branches),
            "branches_hit": sum(1 for c in branches if c > 0),
            "excluded_lines": len(skip),
            "points": True,
        })
    return rows


def block_report(block, excluded, known, root):
    """Merges the runs of one block and returns its summary lines, its JSON record and its problems."""
    name, rtl, points_file, scope, rule = block["spec"]
    runs = block["runs"]
    out = block["out"]
    out.mkdir(parents=True, exist_ok=True)
    problems = check_runs(runs)
    data_files = [run / "coverage.dat" for run in runs]
    missing = [str(f) for f in data_files if not f.exists() or f.stat().st_size == 0]
    problems += [f"no coverage data {f}" for f in missing]
    text = [name, "=" * len(name), ""]
    points = plan_points(Path(points_file))
    present = [f for f in data_files if str(f) not in missing]
    if not present:
        raise CoverageError(f"{name}: no coverage data at all")
    merged, info = merge(present, out)
    rows = file_rows(Path(rtl), parse_info(info), excluded, root)
    hits = user_points(merged, scope)

    total = {key: sum(r[key] for r in rows) for key in ("lines", "lines_hit", "branches", "branches_hit")}
    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    text.append(f"{'file':<24} {'lines':>6} {'of':>6} {'line %':>7} {'branch':>6} {'of':>6} {'branch %':>7}")
    low = []
    for r in rows:
        file_name = Path(r["file"]).name
        if r["points"]:
            text.append(row(file_name, r["lines_hit"], r["lines"], r["branches_hit"], r["branches"]))
            for kind in ("lines", "branches"):
                if r[kind] and percent(r[f"{kind}_hit"], r[kind]) < TARGET:
                    low.append(f"{file_name} {kind} {percent(r[f'{kind}_hit'], r[kind]):.1f}%")
        else:
            text.append(f"{file_name:<24} no line or branch point")
    text.append(row("total", total["lines_hit"], total["lines"], total["branches_hit"], total["branches"]))
    text.append("")
    text.append("files under the target: " + (", ".join(low) if low else "none"))
    if rule == "every-file":
        problems += [f"file under the target: {item}" for item in low]

    # COVER POINTS
    text.append("")
    text.append(f"{'cover point':<34} {'hits':>8}  result")
    missed = []
    point_rows = []
    for point, description in points:
        if point not in hits:
            result = "not in the coverage data"
            problems.append(f"cover point {point} is not in the coverage data")
        elif hits[point] > 0:
            result = "hit"
        elif f"cover.{point}" in known:
            result = "missed (known issue)"
        else:
            result = "missed"
            missed.append(point)
        point_rows.append({"name": point, "description": description, "hits": hits.get(point), "result": result})
        shown_hits = "-" if point not in hits else str(hits[point])
        text.append(f"{point:<34} {shown_hits:>8}  {result}  ({description})")
    stray = sorted(set(hits) - {point for point, _ in points})
    if stray:
        problems.append("cover points in the model but not in the plan list: " + ", ".join(stray))
    problems += [f"cover point {point} missed and not a known issue" for point in missed]

    # VERDICT
    text.append("")
    for problem in problems:
        text.append(f"FAIL: {problem}")
    figures_ok = line_total >= TARGET and branch_total >= TARGET
    verdict = "PASS" if figures_ok and not problems else "FAIL"
    scope_text = "every file and the whole block" if rule == "every-file" else "the whole block"
    text.append(f"{verdict}: {name} line {line_total:.1f}%, branch {branch_total:.1f}%, target {TARGET:.0f}% "
                f"each over {scope_text}, {sum(1 for p in point_rows if p['result'] == 'hit')} of "
                f"{len(point_rows)} cover points hit")
    text.append("")
    record = {"files": rows, "total": total, "line_percent": line_total, "branch_percent": branch_total,
              "points": point_rows, "problems": problems, "verdict": verdict}
    return text, record, verdict == "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", nargs=5, action="append", required=True,
                        metavar=("NAME", "RTL_LIST", "POINTS", "COVER_SCOPE", "RULE"),
                        help="a block: its RTL file list, its cover points, the instance name of its cover "
                             "module, and 'total' or 'every-file' for where the target applies")
    parser.add_argument("--runs", nargs="+", action="append", required=True, metavar="NAME_OR_RUN",
                        help="a block name, then the run folders of that block")
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True, help="known issues")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--model", type=Path, action="append", default=[], help="shared model folder")
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    args.out.mkdir(parents=True, exist_ok=True)

    blocks = {}
    for spec in args.block:
        if spec[4] not in ("total", "every-file"):
            parser.error(f"block {spec[0]}: rule must be 'total' or 'every-file'")
        blocks[spec[0]] = {"spec": spec, "runs": [], "out": args.out / spec[0]}
    for group in args.runs:
        if group[0] not in blocks or len(group) < 2:
            parser.error(f"--runs {group[0]} needs a block named by --block and at least one run")
        blocks[group[0]]["runs"] += [Path(run) for run in group[1:]]

    text = []
    records = {}
    passed = True
    try:
        excluded = exclusions(args.exclude, root)
        known = known_issues(args.known)
    except CoverageError as error:
        print(f"FAIL: {error}")
        return 1
    for name, block in blocks.items():
        if not block["runs"]:
            text += [f"FAIL: {name}: no run given", ""]
            passed = False
            continue
        try:
            lines, record, ok = block_report(block, excluded, known, root)
        except CoverageError as error:
            lines, record, ok = [f"FAIL: {name}: {error}", ""], {"problems": [str(error)], "verdict": "FAIL"}, False
        text += lines
        records[name] = record
        passed = passed and ok

    text.append(f"{'PASS' if passed else 'FAIL'}: " + ", ".join(f"{name} {records[name]['verdict']}"
                                                               for name in records))
    text.append("")
    runs = [run for block in blocks.values() for run in block["runs"]]
    for folder in args.model + runs:
        for timing in (folder / "time.txt", folder / "obj" / "time.txt"):
            if timing.exists():
                text.append(timing.read_text().strip())
    (args.out / "summary.txt").write_text("\n".join(text) + "\n")
    (args.out / "summary.json").write_text(json.dumps({"blocks": records}, indent=2) + "\n")
    print("\n".join(text))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
