"""Fails unless a cocotb results file exists, ran tests, and every failure is a listed known issue."""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def known_issues(path):
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                names.add(line.split()[0])
    return names


def main():
    results = Path(sys.argv[1])
    known = known_issues(Path(sys.argv[2])) if len(sys.argv) > 2 else set()
    if not results.exists():
        print(f"FAIL: no results file {results}")
        return 1
    root = ET.parse(results).getroot()
    passed = failed = known_failed = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if case.find("skipped") is not None:
            print(f"FAIL: {name} was skipped")
            failed += 1
        elif bad and name in known:
            print(f"KNOWN ISSUE: {name} fails")
            known_failed += 1
        elif bad:
            print(f"FAIL: {name}")
            failed += 1
        else:
            passed += 1
    if passed + failed + known_failed == 0:
        print("FAIL: no test ran")
        return 1
    if known_failed:
        print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
