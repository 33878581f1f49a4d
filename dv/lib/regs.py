import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "lntl_attn_regs.h"


def parse_header(path=HEADER):
    """All `#define NAME value` lines of the header with an integer value."""
    defines = {}
    if not path.exists():
        return defines
    pattern = re.compile(r"^\s*#define\s+(\w+)\s+\(?\s*((?:0x)?[0-9a-fA-F]+)[uUlL]*\s*\)?\s*(?:/[/*].*)?$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


class RegisterMap:
    def __init__(self):
        self.defines = parse_header()
        if not self.defines:
            raise FileNotFoundError(f"register header {HEADER.name} missing or without offsets")

    def get(self, *names):
        """Value of the first name found; fails when none of them is defined."""
        for name in names:
            if name in self.defines:
                return self.defines[name]
        raise KeyError(f"none of {names} is defined in {HEADER.name}")

    def has(self, name):
        return name in self.defines
