"""Writes rtl/lntl_tab_pkg.sv from the rules module and the SECDED code."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import lns8      # noqa: E402
import secded    # noqa: E402

OUT = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "lntl_tab_pkg.sv"


def table(name, width, values, signed=False):
    kind = "logic signed" if signed else "logic"
    lines = [f"  localparam {kind} [{width - 1}:0] {name} [{len(values)}] = '{{"]
    for i, value in enumerate(values):
        sep = "," if i + 1 < len(values) else ""
        literal = f"-{width}'sd{-value}" if value < 0 else f"{width}'d{value}"
        if signed and value >= 0:
            literal = f"{width}'sd{value}"
        lines.append(f"    {literal}{sep}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    body = [
        "// Constant tables of the LNS8 rules and the SECDED code, written by dv/model/gen_tables.py; do not edit.",
        "package lntl_tab_pkg;",
        "",
        "  // 2^(f/8), 16 fraction bits",
        table("EXP_TABLE", 17, lns8.EXP_TABLE),
        "",
        "  // 2^((k+0.5)/8), fraction bits only",
        table("ROUND_TABLE", 16, lns8.ROUND_TABLE),
        "",
        "  // sigmoid code steps on the logit, 16 fraction bits",
        table("SIGMOID_TABLE", 32, lns8.SIGMOID_TABLE, signed=True),
        "",
        "  // SECDED check bit rows over the data bits",
        table("SECDED_ROWS", 64, secded.ROW_MASKS),
        "",
        "  // SECDED syndrome of each data bit",
        table("SECDED_COLUMNS", 8, secded.COLUMNS),
        "",
        "endpackage",
        "",
    ]
    OUT.write_text("\n".join(body))


if __name__ == "__main__":
    main()
