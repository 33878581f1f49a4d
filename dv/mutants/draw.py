"""Draws RTL lines for the mutant table and picks each one's fault.

Lines are drawn once with shuf, half from control logic and half from datapath
logic. The random source is a SHAKE-256 stream of the seed, so a draw is
reproduced from the seed alone. Existing rows are kept and a line already in the
table is never drawn again, so a new draw only adds rows.
Usage: draw.py COUNT_CONTROL COUNT_DATA SEED [FILE_LIST]
FILE_LIST is a shipped file list under rtl/ (rtl/lntl_attn.f when not given).
Files drawn from in an earlier block's list are left out of a later one.
"""

import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILE_LISTS = {"lntl_attn.f": (), "lntl_afc.f": ("lntl_attn.f",), "lntl_bf.f": ("lntl_attn.f", "lntl_afc.f")}
NOT_DRAWN = ("lntl_pkg", "lntl_tab_pkg", "lntl_attn", "lntl_afc_pkg", "lntl_afc_tab_pkg", "lntl_afc",
             "lntl_bf_pkg", "lntl_bf_rs_pkg", "lntl_bf")
SOURCE_BYTES = 1 << 20
TABLE = ROOT / "dv" / "mutants" / "table.csv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "caught"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r">=", ">"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![|])\|(?![|])", "&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"\^", "&"),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|state|valid|ready|busy|idle|abort|fire|done|last|fin|count|credit|full|empty"
    r"|pending|flush|bypass|begun|load|rst_ni|ptr|live|take|grant|select|active",
    re.IGNORECASE,
)

# the test that each unit's mutants run against
UNIT_TESTS = {
    "lntl_mac": "test-unit-mac",
    "lntl_csa_tree": "test-unit-mac",
    "lntl_split_add": "test-unit-mac",
    "lntl_lns8": "test-unit-mac",
    "lntl_res_fifo": "test-unit-mac",
    "lntl_smax": "test-unit-smax",
    "lntl_kv": "test-unit-kvpage",
    "lntl_csr": "test-top-test_top_regs",
    "lntl_ingress": "test-top-test_top_regs",
    "lntl_wmem": "test-top-test_top_errors:weight_stream_errors|weight_scrub_errors|load_failures",
    "lntl_fifo": "test-top-test_top_errors:weight_stream_errors|weight_scrub_errors|load_failures",
    "lntl_crc32": "test-top-test_top_errors:load_failures",
    "lntl_secded": "test-top-test_top_errors:kv_closed_pages|weight_stream_errors",
    "lntl_afc_lane": "test-afc-unit-lane",
    "lntl_afc_coef": "test-afc-unit-lane",
    "lntl_afc_hist": "test-afc-unit-lane",
    "lntl_ram_reg": "test-afc-unit-lane",
    "lntl_afc": "test-afc-top-test_afc_top",
    "lntl_bf_lane": "test-bf-unit-lane",
    "lntl_bf_hist": "test-bf-unit-lane",
    "lntl_bf_coef": "test-bf-unit-lane",
    "lntl_ram_256x32": "test-bf-unit-lane",
    "lntl_bf_jbuf": "test-bf-unit-jbuf",
    "lntl_bf": "test-bf-top-test_bf_top",
}


def unit_test(path):
    name = Path(path).stem
    for prefix, target in UNIT_TESTS.items():
        if name.startswith(prefix):
            return target
    return "test-top-test_top:smoke|silent_and_short"


def mutate(text):
    code = text.split("//")[0]
    if "<=" in code and re.search(r"\w\s*<=", code) and "if" not in code:
        # a nonblocking assignment: mutate only the right-hand side
        lhs, rhs = code.split("<=", 1)
        prefix = lhs + "<="
    else:
        prefix, rhs = "", code
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, rhs)
        if match:
            new_rhs = rhs[: match.start()] + replacement + rhs[match.end():]
            return prefix + new_rhs + text[len(code):]
    return None


def listed(name):
    return [ROOT / "rtl" / entry.strip() for entry in (ROOT / "rtl" / name).read_text().split() if entry.strip()]


def candidates(file_list):
    rows = []
    earlier = {path for other in FILE_LISTS[file_list] for path in listed(other)}
    files = sorted(p for p in listed(file_list)
                   if p not in earlier and not p.stem.endswith("_if") and p.stem not in NOT_DRAWN)
    for path in files:
        lines = path.read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            stripped = text.strip()
            if not stripped or stripped.startswith("//") or stripped.startswith(("import", "localparam", "parameter")):
                continue
            if stripped.startswith(("input", "output", "logic", "typedef", "module", "end", "begin")):
                continue
            new = mutate(text)
            if new is None or new == text:
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
            rows.append((str(path.relative_to(ROOT)), number, kind, text, new))
    return rows


def shuf(items, count, seed, stream):
    key = f"lntl-mutants:{seed}:{stream}".encode()
    with tempfile.NamedTemporaryFile(prefix="shuf-source-") as source:
        source.write(hashlib.shake_256(key).digest(SOURCE_BYTES))
        source.flush()
        text = "\n".join(str(i) for i in range(len(items))) + "\n"
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def main():
    count_control, count_data, seed = (int(a) for a in sys.argv[1:4])
    file_list = Path(sys.argv[4]).name if len(sys.argv) > 4 else "lntl_attn.f"
    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle))
    taken_lines = {(row["file"], int(row["line"])) for row in existing}
    taken_texts = {(row["file"], row["old"]) for row in existing}
    pool = [c for c in candidates(file_list)
            if (c[0], c[1]) not in taken_lines and (c[0], c[3].strip()) not in taken_texts]
    drawn = (shuf([c for c in pool if c[2] == "control"], count_control, seed, "control")
             + shuf([c for c in pool if c[2] == "data"], count_data, seed, "data"))
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    for path, number, kind, old, new in drawn:
        existing.append({"id": next_id, "file": path, "line": number, "kind": kind,
                         "old": old.strip(), "new": new.strip(), "test": unit_test(path)})
        next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(existing)
    print(f"{len(drawn)} rows drawn, {len(existing)} in the table")


if __name__ == "__main__":
    main()
