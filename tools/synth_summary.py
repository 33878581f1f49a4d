"""Summarises a synthesis run; fails on any report section that is missing or does not parse."""

import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.exists():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def one(pattern, text, where):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != 1:
        raise ReportError(f"{where}: expected one line matching {pattern!r}, found {len(found)}")
    return found[0]


def unit_of(pin):
    parts = pin.split("/")
    return parts[0].split(".")[0] if len(parts) > 1 else "ports"


# CONSTRAINTS
def sdc_period(path):
    return float(one(r"^set\s+clk_period\s+([\d.]+)", read(path), path.name))


# LOG
def parse_log(path):
    text = read(path)
    note = one(r"^Note: \[FLOW-040\] (.*)$", text, "FLOW-040 note")
    match = re.match(
        r"(\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is "
        r"(met|missed) (?:with|by) ([\d.]+) ps",
        note,
    )
    if not match:
        raise ReportError(f"FLOW-040 note does not parse: {note}")
    cells, registers, area, period, verdict, margin = match.groups()
    margin = float(margin) if verdict == "met" else -float(margin)
    warnings = Counter(re.findall(r"^Warning: \[([A-Z]+-\d+)\]", text, re.MULTILINE))
    if warnings["SDC-002"]:
        raise ReportError("a constraint was not applied (SDC-002), see the log")
    return {
        "cells": int(cells),
        "registers": int(registers),
        "area_um2": float(area),
        "period_ps": float(period),
        "estimate_slack_ps": margin,
        "out_of_reach": "[FLOW-042]" in text,
        "ideal_worst_slack_ps": float(one(r"^worst slack (-?[\d.]+)$", text, "log")),
        "ideal_tns_ps": float(one(r"^total negative slack (-?[\d.]+)$", text, "log")),
        "warnings": dict(sorted(warnings.items())),
        "warning_lines": re.findall(r"^Warning: .*$", text, re.MULTILINE),
    }


# CELL USAGE
def parse_stat(path, want_macros):
    text = read(path)
    start = text.find("=== design hierarchy ===")
    if start < 0:
        raise ReportError("synth_stat.txt has no design hierarchy section")
    block = text[start:]
    cells, area = one(r"^\s+(\d+)\s+([\d.]+) cells$", block, "design hierarchy")
    macros = {name: int(count) for count, name in re.findall(r"^\s+(\d+)\s+[\d.]+\s+(fakeram\S+)$", block, re.MULTILINE)}
    macro_area = sum(float(a) for a in re.findall(r"^\s+\d+\s+([\d.]+)\s+fakeram\S+$", block, re.MULTILINE))
    if want_macros and not macros:
        raise ReportError("synth_stat.txt lists no RAM macro")
    if not want_macros and macros:
        raise ReportError("synth_stat.txt lists RAM macros in a design without them")
    return {"cells": int(cells), "area_um2": float(area), "macros": macros, "macro_area_um2": macro_area}


# PATHS
def parse_paths(path, count):
    text = read(path)
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        end, slack = one(r"^Endpoint (\S+), slack (-?[\d.]+)$", block, "paths.txt")
        start = one(r"^Startpoint ([^\s,]+)", block, "paths.txt")
        arrival = one(r"^\s+(-?[\d.]+)\s+arrival at ", block, "paths.txt")
        stages = len(re.findall(r"^\s+[\d.]+\s+[\d.]+ [v^]", block, re.MULTILINE))
        one(r"^\s+(-?[\d.]+)\s+required$", block, "paths.txt")
        closing = one(r"^\s+(-?[\d.]+)\s+slack\b", block, "paths.txt")
        if abs(float(closing) - float(slack)) > 0.01 or stages == 0:
            raise ReportError(f"paths.txt: the path to {end} is incomplete")
        paths.append(
            {"start": start, "end": end, "slack_ps": float(slack), "arrival_ps": float(arrival), "cells": stages}
        )
    if len(paths) != count:
        raise ReportError(f"paths.txt holds {len(paths)} paths, expected {count}")
    return paths


def parse_endpoints(path):
    ends = []
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
        if not match:
            raise ReportError(f"endpoints.txt: line does not parse: {line}")
        end, slack, start = match.groups()
        ends.append({"start": start, "end": end, "slack_ps": float(slack)})
    return ends


def parse_estimate(path):
    text = read(path)
    found = re.findall(r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
                       r"is needed at (-?[\d.]+), slack (-?[\d.]+)$", text, re.MULTILINE)
    if not found:
        raise ReportError("estimate.txt holds no path")
    return [{"start": s, "end": e, "slack_ps": float(k)} for s, e, _, _, _, k in found]


def register_name(pin):
    """A register or port name without bit indices, cell suffix and pin."""
    name = re.sub(r"\$_\w+_/\w+$", "", pin)
    name = re.sub(r"\[\d+\]", "[*]", name)
    return name


def per_unit(ends, groups=3):
    units = {}
    for item in ends:
        unit = units.setdefault(unit_of(item["end"]), {"worst": item, "failing": 0, "groups": {}})
        if item["slack_ps"] < units[unit_of(item["end"])]["worst"]["slack_ps"]:
            unit["worst"] = item
        if item["slack_ps"] < 0:
            unit["failing"] += 1
            key = (register_name(item["start"]), register_name(item["end"]))
            group = unit["groups"].setdefault(key, {"start": key[0], "end": key[1], "slack_ps": 0.0, "endpoints": 0})
            group["slack_ps"] = min(group["slack_ps"], item["slack_ps"])
            group["endpoints"] += 1
    result = []
    for name, unit in sorted(units.items(), key=lambda x: x[1]["worst"]["slack_ps"]):
        worst_groups = sorted(unit["groups"].values(), key=lambda g: g["slack_ps"])[:groups]
        result.append(dict(unit=name, failing_endpoints=unit["failing"], groups=worst_groups, **unit["worst"]))
    return result


# SUMMARY
def write_summary(out, data):
    log, stat = data["log"], data["stat"]
    lines = [
        f"clock period            {log['period_ps']:.0f} ps (constraints {data['sdc_period_ps']:.0f} ps)",
        f"cells                   {stat['cells']} ({log['registers']} registers)",
        f"area                    {stat['area_um2']:.1f} um2, of which macros {stat['macro_area_um2']:.1f} um2",
        "macros                  " + (", ".join(f"{n} x {c}" for c, n in sorted(stat["macros"].items())) or "none"),
        f"setup slack, estimate   {log['estimate_slack_ps']:.1f} ps (layout estimate with buffering)"
        + ("  CLOCK OUT OF REACH" if log["out_of_reach"] else ""),
        f"setup slack, ideal      {log['ideal_worst_slack_ps']:.1f} ps, TNS {log['ideal_tns_ps']:.1f} ps"
        " (ideal clock, fan-out wires, before repair)",
        "warnings                " + (", ".join(f"{k} x{v}" for k, v in log["warnings"].items()) or "none"),
        "",
        "five worst endpoints (ideal clock, before repair)",
    ]
    for item in data["paths"]:
        lines.append(f"  {item['slack_ps']:10.1f}  {item['start']}  ->  {item['end']}  ({item['cells']} cells)")
    lines += ["", "worst endpoint per unit (ideal clock, before repair; full paths in reports/path_<unit>.txt)"]
    for item in data["units"]:
        lines.append(
            f"  {item['unit']:<10} {item['slack_ps']:10.1f}  {item['failing_endpoints']:6d} failing  "
            f"{item['start']}  ->  {item['end']}"
        )
        for group in item["groups"]:
            lines.append(f"  {'':<10} {group['slack_ps']:10.1f}  {group['endpoints']:6d} ends     "
                         f"{group['start']}  ->  {group['end']}")
    lines += ["", "paths behind the estimate"]
    for item in data["estimate"]:
        lines.append(f"  {item['slack_ps']:10.1f}  {item['start']}  ->  {item['end']}")
    lines += ["", "warnings of the run"] + [f"  {w}" for w in data["log"].pop("warning_lines")]
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    (out / "summary.json").write_text(json.dumps(data, indent=2) + "\n")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--no-macros", action="store_true", help="the design has no RAM macro")
    args = parser.parse_args()
    try:
        data = {
            "sdc_period_ps": sdc_period(args.sdc),
            "log": parse_log(args.log),
            "stat": parse_stat(args.reports / "synth_stat.txt", not args.no_macros),
            "paths": parse_paths(args.reports / "paths.txt", 5),
            "units": per_unit(parse_endpoints(args.reports / "endpoints.txt")),
            "unit_paths": {},
            "estimate": parse_estimate(args.reports / "estimate.txt"),
        }
        for unit in data["units"]:
            path = parse_paths(args.reports / f"path_{unit['unit']}.txt", 1)[0]
            if path["end"] != unit["end"]:
                raise ReportError(f"path_{unit['unit']}.txt ends at {path['end']}, not at {unit['end']}")
            data["unit_paths"][unit["unit"]] = path
        worst = one(r"^worst slack (-?[\d.]+)$", read(args.reports / "worst_slack.txt"), "worst_slack.txt")
        if abs(float(worst) - data["log"]["ideal_worst_slack_ps"]) > 0.01:
            raise ReportError(f"worst slack {worst} differs from the log's {data['log']['ideal_worst_slack_ps']}")
        if data["log"]["period_ps"] != data["sdc_period_ps"]:
            raise ReportError("the clock synthesized for differs from the constraints")
        if data["stat"]["cells"] != data["log"]["cells"]:
            raise ReportError("cell counts of the log and of synth_stat.txt differ")
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1
    lines = write_summary(args.out, data)
    print("\n".join(lines[: lines.index("warnings of the run")]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
