"""Selects the cocotb tests of a module for make ci or make regress from dv/regress_only.txt.

Usage: tiers.py run ci|regress MODULE COMMAND...   runs COMMAND with the tier's COCOTB_TEST_FILTER
       tiers.py check                              fails on a list entry that breaks the tier rules

In the ci tier a module runs every test except its listed ones, and in the regress tier only its
listed ones. A filter already in the environment (a mutant row's) is kept as it is. cocotb leaves
a filtered test out of the results file, so it never shows as passed, and the results check fails
a run in which no test is left.
"""

import csv
import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIST = ROOT / "dv" / "regress_only.txt"
TABLE = ROOT / "dv" / "mutants" / "table.csv"
REVIEW = ROOT / "doc" / "design_review.rst"


def entries():
    """The listed cases as (module, test, params, reason); a line without a reason is an error."""
    listed = []
    for number, line in enumerate(LIST.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        module, dot, test = name.partition(".")
        if not dot or not test or not reason.strip():
            raise SystemExit(f"FAIL: {LIST.name} line {number} is not 'module.test reason': {line}")
        test, _, params = test.partition("/")
        listed.append((module, test, params, reason.strip()))
    return listed


def pattern(module, listed):
    """A regular expression for the full names of the module's listed tests."""
    names = []
    for entry_module, test, params, _ in listed:
        if entry_module == module:
            name = re.escape(f"{module}.{test}")
            names.append(f"{name}/{re.escape(params)}$" if params else f"{name}(?:/.*)?$")
    return f"(?:{'|'.join(names)})" if names else None


def run(tier, module, command):
    env = dict(os.environ)
    if "COCOTB_TEST_FILTER" not in env:
        selected = pattern(module, entries())
        if tier == "regress":
            if selected is None:
                raise SystemExit(f"FAIL: {module} has no regress-only test")
            env["COCOTB_TEST_FILTER"] = f"^{selected}"
        elif tier == "ci":
            if selected is not None:
                env["COCOTB_TEST_FILTER"] = f"^(?!{selected})"
        else:
            raise SystemExit(f"FAIL: unknown tier {tier}")
    os.execvpe(command[0], command, env)


# CHECK
def module_tests(module):
    """The cocotb tests defined in a module's file, or None if no such module exists."""
    files = [path for path in (ROOT / "dv").rglob(f"{module}.py") if "mutants" not in path.parts]
    if len(files) != 1:
        return None
    text = files[0].read_text()
    return re.findall(r"^@cocotb\.test\(.*\)\n(?:@.*\n)*async def (\w+)", text, re.MULTILINE)


def mutant_tests():
    """The module.test names that the mutant table's rows run."""
    names = set()
    with TABLE.open() as handle:
        for row in csv.DictReader(handle):
            target, _, test = row["test"].partition(":")
            for prefix, module in (("test-top-", "{}"), ("test-afc-top-", "{}"), ("test-unit-", "test_{}"),
                                   ("test-afc-unit-", "test_afc_{}")):
                if target.startswith(prefix) and test:
                    names.update(f"{module.format(target[len(prefix):])}.{name}" for name in test.split("|"))
                    break
    return names


def review_names():
    """Every literal that the design review's tables name, such as module.test, test or module."""
    return set(re.findall(r"``([\w.]+)``", REVIEW.read_text()))


def check():
    listed = entries()
    mutants = mutant_tests()
    review = review_names()
    errors = []
    for module, test, params, _ in listed:
        tests = module_tests(module)
        name = f"{module}.{test}"
        if tests is None:
            errors.append(f"{name}: no module {module}")
        elif test not in tests:
            errors.append(f"{name}: no such test in {module}")
        if name in mutants:
            errors.append(f"{name}: a mutant row runs it")
        if review & {name, test, module}:
            errors.append(f"{name}: the design review names it")
    for module in sorted({entry[0] for entry in listed}):
        whole = {test for entry_module, test, params, _ in listed if entry_module == module and not params}
        tests = module_tests(module) or []
        if tests and not set(tests) - whole:
            errors.append(f"{module}: no test left for make ci")
    for error in errors:
        print(f"FAIL: {error}")
    print(f"{len(listed)} regress-only tests listed, {len(errors)} errors")
    return 1 if errors else 0


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "run":
        run(sys.argv[2], sys.argv[3], sys.argv[4:])
    if sys.argv[1:] == ["check"]:
        return check()
    raise SystemExit(__doc__)


if __name__ == "__main__":
    sys.exit(main())
