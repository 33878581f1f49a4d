"""Merges Verilator coverage files and reports line and branch coverage of every RTL file."""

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
        return excluded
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


def merge(data_files, out):
    merged = out / "merged.dat"
    info = out / "merged.info"
    annotated = out / "annotated"
    missing = [str(f) for f in data_files if not f.exists()]
    if missing:
        raise CoverageError("missing coverage data: " + ", ".join(missing))
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
        ["verilator_coverage", "--write-info", str(info), str(merged)],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverageError(f"{' '.join(command[:2])} failed: {result.stderr.strip()}")
    return info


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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, required=True, help="RTL file list")
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("data", type=Path, nargs="+")
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    args.out.mkdir(parents=True, exist_ok=True)
    try:
        excluded = exclusions(args.exclude, root)
        data = parse_info(merge(args.data, args.out))
        rows = []
        for path, has_module in rtl_files(args.rtl):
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
    except CoverageError as error:
        print(f"FAIL: {error}")
        return 1

    total = {key: sum(r[key] for r in rows) for key in ("lines", "lines_hit", "branches", "branches_hit")}
    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    def shown(hit, total):
        return f"{percent(hit, total):7.1f}" if total else f"{'-':>7}"

    def row(name, lines_hit, lines, branches_hit, branches):
        return (f"{name:<24} {lines_hit:>6} {lines:>6} {shown(lines_hit, lines)} "
                f"{branches_hit:>6} {branches:>6} {shown(branches_hit, branches)}")

    text = [f"{'file':<24} {'lines':>6} {'of':>6} {'line %':>7} {'branch':>6} {'of':>6} {'branch %':>7}"]
    for r in rows:
        if r["points"]:
            text.append(row(Path(r["file"]).name, r["lines_hit"], r["lines"], r["branches_hit"], r["branches"]))
        else:
            text.append(f"{Path(r['file']).name:<24} no line or branch point")
    text.append(row("total", total["lines_hit"], total["lines"], total["branches_hit"], total["branches"]))
    verdict = "PASS" if line_total >= TARGET and branch_total >= TARGET else "FAIL"
    text.append(f"{verdict}: line {line_total:.1f}%, branch {branch_total:.1f}%, target {TARGET:.0f}% each")
    text.append("")
    for data_file in args.data:
        timing = data_file.parent / "time.txt"
        text.append(timing.read_text().strip() if timing.exists() else f"{data_file.parent.name}: no run time recorded")
    (args.out / "summary.txt").write_text("\n".join(text) + "\n")
    (args.out / "summary.json").write_text(
        json.dumps({"files": rows, "total": total, "line_percent": line_total, "branch_percent": branch_total}, indent=2)
        + "\n"
    )
    print("\n".join(text))
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
