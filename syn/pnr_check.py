"""Checks the sign-off reports of the routed block and writes summary.txt beside the layout."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LAYOUT_KEYS = (
    "die_area_um2",
    "core_area_um2",
    "macro_count",
    "standard_cell_count",
    "physical_cell_count",
    "macro_area_um2",
    "standard_cell_area_um2",
    "utilization_percent",
    "unrouted_nets",
    "routed",
)
DRC_LINES = (
    r"violation type: .+",
    r"\s+srcs:.*",
    r"\s+congestion information:.*",
    r"\s+bbox = .+",
    r"\s+comment:.*",
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


# SLACK
def worst_slack(path):
    text = read(path)
    found = re.findall(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)\s*$", text, re.MULTILINE)
    if not found:
        raise ReportError(f"{path.name}: no slack line")
    for value, verdict in found:
        if (float(value) < 0) != (verdict == "VIOLATED"):
            raise ReportError(f"{path.name}: slack {value} marked {verdict}")
    if len(re.findall(r"slack", text)) != len(found):
        raise ReportError(f"{path.name}: a slack line does not parse")
    return min(float(value) for value, _ in found)


# LAYOUT FIGURES
def layout_figures(path):
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?[\d.]+)", line)
        if not match:
            raise ReportError(f"{path.name} line {number} does not parse: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in LAYOUT_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path.name}: no {', '.join(missing)}")
    return figures


# FLOW'S FINAL REPORT
def one_line(pattern, text, where):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != 1:
        raise ReportError(f"{where}: expected one line matching {pattern!r}, found {len(found)}")
    return found[0]


def final_counts(path):
    text = read(path)
    counts = {}
    for kind in ("max slew", "max fanout", "max cap", "setup", "hold"):
        counts[kind] = int(one_line(rf"^{kind} violation count (\d+)$", text, path.name))
    return counts


# ROUTER DRC
def drc_count(path):
    count = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        if not any(re.fullmatch(pattern, line) for pattern in DRC_LINES):
            raise ReportError(f"{path.name} line {number} does not parse: {line!r}")
        count += line.startswith("violation type:")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    try:
        figures = layout_figures(args.reports / "signoff_layout.rpt")
        drc = drc_count(args.reports / "5_route_drc.rpt")
        counts = final_counts(args.reports / "6_finish.rpt")
        slack = {}
        port_slack = {}
        for corner in CORNERS:
            slack["setup", corner] = worst_slack(args.reports / f"signoff_setup_{corner}.rpt")
            slack["hold", corner] = worst_slack(args.reports / f"signoff_hold_{corner}.rpt")
            for check in ("setup", "hold"):
                port_slack[check, corner] = worst_slack(args.reports / f"signoff_ports_{check}_{corner}.rpt")
    except ReportError as error:
        print(f"pnr check: {error}", file=sys.stderr)
        return 1

    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
    if figures["unrouted_nets"] or not figures["routed"]:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    for kind, count in counts.items():
        if count:
            failures.append(f"{count} {kind} violations")
    for (check, corner), value in slack.items():
        if value < 0:
            failures.append(f"{check} slack {value:.1f} ps at {corner}")

    lines = [
        f"die area                {figures['die_area_um2']:.1f} um2",
        f"core area               {figures['core_area_um2']:.1f} um2",
        f"macros                  {figures['macro_count']:.0f} ({figures['macro_area_um2']:.1f} um2)",
        f"standard cells          {figures['standard_cell_count']:.0f} ({figures['standard_cell_area_um2']:.1f} um2),"
        f" and {figures['physical_cell_count']:.0f} tap and filler cells",
        f"utilization             {figures['utilization_percent']:.1f} % of the core (cells and macros)",
        f"router DRC violations   {drc}",
        f"unrouted nets           {figures['unrouted_nets']:.0f}",
        "slew, cap, fanout       "
        f"{counts['max slew']}, {counts['max cap']}, {counts['max fanout']} violations",
    ]
    for corner in CORNERS:
        lines.append(f"setup slack {corner}          {slack['setup', corner]:.1f} ps")
        lines.append(f"hold slack {corner}           {slack['hold', corner]:.1f} ps")
    for corner in CORNERS:
        lines.append(f"port setup slack {corner}     {port_slack['setup', corner]:.1f} ps")
        lines.append(f"port hold slack {corner}      {port_slack['hold', corner]:.1f} ps")
    lines.append("result                  " + ("pass" if not failures else "FAIL: " + "; ".join(failures)))

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
