#!/usr/bin/env python3
"""Sign-off check of a routed unit."""

import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Lines of signoff.txt, each named once, in this order
FIELDS = [
    ("unit", r"mrs_[a-z0-9_]+"),
    ("cells", r"\d+"),
    ("RAM macros", r"\d+"),
    ("nets routed", r"(\d+) of (\d+)"),
    ("router DRC violations", r"\d+"),
    ("final DRC violations", r"\d+"),
] + [(f"{check} slack {corner} (ps)", NUMBER) for corner in CORNERS for check in CHECKS]


def fail(problems, text):
    problems.append(text)
    print(f"== pnr: check: {text}")


def read_figures(path, problems):
    """Parse every line of signoff.txt; a line of no known form is a fault."""
    figures = {}
    failures = []
    result = None
    known = {name: re.compile(rf"^{re.escape(name)}\s+({form})$") for name, form in FIELDS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.rstrip()
        if not line:
            continue
        match = re.match(r"^failure\s+(\S.*)$", line)
        if match:
            failures.append(match.group(1))
            continue
        match = re.match(r"^result\s+(pass|fail)$", line)
        if match and result is None:
            result = match.group(1)
            continue
        for name, pattern in known.items():
            match = pattern.match(line)
            if match and name not in figures:
                figures[name] = match
                break
        else:
            fail(problems, f"{path.name} line {number} does not parse: {line[:80]}")
    if result is None:
        fail(problems, f"{path.name} has no result line")
    if result == "fail" and not failures:
        fail(problems, f"{path.name} fails without a reason")
    return figures, failures, result


def worst_report_slack(path, problems):
    """Lowest slack of a timing report, or None where the report holds none."""
    if not path.is_file():
        fail(problems, f"timing report {path.name} is missing")
        return None
    slacks = []
    for line in path.read_text().splitlines():
        if re.search(r"\sslack \(", line):
            match = re.match(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)\s*$", line)
            if not match:
                fail(problems, f"{path.name}: slack line does not parse: {line.strip()[:80]}")
                continue
            slacks.append(float(match.group(1)))
    if not slacks:
        fail(problems, f"{path.name} holds no path")
        return None
    return min(slacks)


def main():
    if len(sys.argv) != 3:
        print("usage: signoff_check.py SIGNOFF_TXT REPORT_DIR")
        return 2
    signoff = Path(sys.argv[1])
    reports = Path(sys.argv[2])
    problems = []
    if not signoff.is_file():
        fail(problems, f"{signoff} is missing")
        return 1

    # Check that every figure is there and parses
    figures, failures, result = read_figures(signoff, problems)
    for name, _ in FIELDS:
        if name not in figures:
            fail(problems, f"{signoff.name} has no line '{name}'")

    # Check that the figures bear out the result
    passed = not failures
    routed = figures.get("nets routed")
    if routed and (int(routed.group(2)) == 0 or routed.group(2) != routed.group(3)):
        passed = False
    for name in ("router DRC violations", "final DRC violations"):
        violations = figures.get(name)
        if violations and int(violations.group(1)) != 0:
            passed = False

    # Compare each slack with the worst path of its report
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures.get(f"{check} slack {corner} (ps)")
            worst = worst_report_slack(reports / f"signoff_{check}_{corner}.rpt", problems)
            if slack is None or worst is None:
                passed = False
                continue
            value = float(slack.group(1))
            if value < 0:
                passed = False
            if abs(value - worst) > 0.1:
                fail(problems, f"{check} slack at {corner} is {value} ps, its report says {worst} ps")
    if result == "pass" and not passed:
        fail(problems, "the result is pass, but a figure fails")

    if problems or result != "pass" or not passed:
        print(f"== pnr: check: FAIL ({len(problems)} faults of the report, result {result})")
        return 1
    print("== pnr: check: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
