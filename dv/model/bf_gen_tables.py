"""Writes rtl/lntl_bf_rs_pkg.sv from the BF rules module, or checks it with --check."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import bf_rules  # noqa: E402

OUT = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "lntl_bf_rs_pkg.sv"


def literal(value):
    width = bf_rules.SAMPLE_W
    return f"-{width}'sd{-value}" if value < 0 else f"{width}'sd{value}"


def render():
    table = bf_rules.RS_TABLE
    lines = [
        "// Resampler table of Lintel-BF, written by dv/model/bf_gen_tables.py; do not edit.",
        "package lntl_bf_rs_pkg;",
        "",
        f"  localparam int RsPhases = {bf_rules.RS_PHASES};",
        f"  localparam int RsTaps = {bf_rules.RS_TAPS};",
        "",
        "  // 0.9 sinc(0.9 t) with a Kaiser window (beta 6), each phase summing to 1, Q1.15",
        "  // The even and odd taps are two tables, one per multiplier, because synthesis refuses",
        "  // a constant table of more than 4,096 bits.",
    ]
    for name, first in (("RsTableEven", 0), ("RsTableOdd", 1)):
        lines.append(
            f"  localparam logic signed [{bf_rules.SAMPLE_W - 1}:0] {name} [RsPhases][RsTaps / 2] = '{{")
        for p, row in enumerate(table):
            sep = "," if p + 1 < len(table) else ""
            values = ", ".join(literal(value) for value in row[first::2])
            lines.append(f"    '{{{values}}}{sep}")
        lines += ["  };", ""]
    lines += ["endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="fail when the committed file differs from the generated one")
    args = parser.parse_args()
    text = render()
    if args.check:
        if not OUT.exists():
            print(f"{OUT} is missing", file=sys.stderr)
            return 1
        if OUT.read_text() != text:
            print(f"{OUT} differs from the output of {pathlib.Path(__file__).name}", file=sys.stderr)
            return 1
        print(f"{OUT.name} matches the rules module")
        return 0
    OUT.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
