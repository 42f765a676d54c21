#!/usr/bin/env python3
# Line and branch coverage of the RTL per unit

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


def read_exclusions(path):
    """Patterns with optional line ranges; every one needs a reason."""
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"coverage: {path}:{number}: exclusion without a reason")
        pattern, reason = parts
        first, last = None, None
        match = re.match(r"^(.*):(\d+)(?:-(\d+))?$", pattern)
        if match:
            pattern = match.group(1)
            first = int(match.group(2))
            last = int(match.group(3) or match.group(2))
        rules.append((pattern, first, last, reason))
    return rules


def excluded(rules, name, line):
    for pattern, first, last, _ in rules:
        if fnmatch.fnmatch(name, pattern) and (first is None or first <= line <= last):
            return True
    return False


def lines_of(span):
    for part in span.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        for line in range(int(low), int(high or low) + 1):
            yield line


def read_points(path, root):
    """Coverage points of one merged data file, keyed by source position."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(raw)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        count = int(match.group(2))
        name = fields.get("f", "")
        if name.startswith(root):
            name = name[len(root):]
        kind = fields.get("t", "")
        if kind == "line":
            for line in lines_of(fields.get("S", fields.get("l", "0"))):
                line_hits[(name, line)] += count
        elif kind == "branch":
            key = (name, int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count
    return line_hits, branch_hits


def design_files(list_file):
    """Source files of a file list, following nested -f lists."""
    for raw in Path(list_file).read_text().splitlines():
        words = raw.split()
        if len(words) == 2 and words[0] == "-f":
            yield from design_files(words[1])
        elif len(words) == 1 and words[0].endswith(".sv"):
            yield words[0]


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "."


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Coverage of rtl/ per unit")
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", help="file list of the shipped design, for files never measured")
    parser.add_argument("--failed", help="file naming test runs that failed")
    parser.add_argument("--out", help="report file")
    args = parser.parse_args()

    root = str(Path.cwd()) + "/"
    rules = read_exclusions(args.exclusions)
    line_hits, branch_hits = read_points(args.data, root)

    # Keep rtl/ only, without the excluded files and lines
    units = defaultdict(lambda: [0, 0, 0, 0])
    measured = set()
    excluded_count = 0
    for (name, line), count in line_hits.items():
        if not name.startswith("rtl/"):
            continue
        measured.add(name)
        if excluded(rules, name, line):
            excluded_count += 1
            continue
        units[unit_of(name)][0] += count > 0
        units[unit_of(name)][1] += 1
    for (name, line, _, _), count in branch_hits.items():
        if not name.startswith("rtl/"):
            continue
        measured.add(name)
        if excluded(rules, name, line):
            continue
        units[unit_of(name)][2] += count > 0
        units[unit_of(name)][3] += 1

    if not units:
        print("coverage: no RTL coverage points found; no figure can be given")
        return 1

    # Table per unit and in total
    rows = [f"{'unit':<12} {'lines':>15} {'':>7} {'branches':>15}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        hit, total, bhit, btotal = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        rows.append(f"{unit:<12} {hit:>7}/{total:<7} {percent(hit, total):6.1f}% "
                    f"{bhit:>7}/{btotal:<7} {percent(bhit, btotal):6.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    rows.append(f"{'total':<12} {totals[0]:>7}/{totals[1]:<7} {line_pct:6.1f}% "
                f"{totals[2]:>7}/{totals[3]:<7} {branch_pct:6.1f}%")
    rows.append(f"{excluded_count} lines excluded by {args.exclusions}")

    # Design files that no test build compiled
    if args.sources:
        shipped = list(design_files(args.sources))
        missing = [name for name in shipped
                   if name not in measured and not excluded(rules, name, 0)
                   and Path(name).exists()
                   and re.search(r"\balways", Path(name).read_text(errors="replace"))]
        for name in missing:
            rows.append(f"not measured: {name} (in no test build)")
        if missing:
            rows.append(f"coverage: {len(missing)} design files have no data, so the total "
                        "is not complete and the target cannot be judged")
            print("\n".join(rows))
            if args.out:
                Path(args.out).write_text("\n".join(rows) + "\n")
            return 1

    if args.failed and Path(args.failed).exists():
        for name in Path(args.failed).read_text().split():
            rows.append(f"test failed under coverage: {name}; its figures count what ran")

    met = line_pct >= TARGET and branch_pct >= TARGET
    verdict = (f"coverage: target of {TARGET:.0f}% lines and branches "
               f"{'met' if met else 'MISSED'} (lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
    rows.append(verdict)
    report = "\n".join(rows) + "\n"
    print(report, end="")
    if args.out:
        Path(args.out).write_text(report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
