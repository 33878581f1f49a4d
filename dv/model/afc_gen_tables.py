"""Writes rtl/lntl_afc_tab_pkg.sv from the AFC rules module."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import afc_rules  # noqa: E402

OUT = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "lntl_afc_tab_pkg.sv"


def main():
    width = afc_rules.RECIP_W
    values = afc_rules.RECIP_TABLE
    lines = [
        "// Reciprocal table of the AFC step, written by dv/model/afc_gen_tables.py; do not edit.",
        "package lntl_afc_tab_pkg;",
        "",
        "  // 2^16 / (1 + (i + 0.5) / 64), rounded half up",
        f"  localparam logic [{width - 1}:0] RECIP_TABLE [{len(values)}] = '{{",
    ]
    for i, value in enumerate(values):
        sep = "," if i + 1 < len(values) else ""
        lines.append(f"    {width}'d{value}{sep}")
    lines += ["  };", "", "endpackage", ""]
    OUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
