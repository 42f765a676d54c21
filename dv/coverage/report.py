#!/usr/bin/env python3
# Line, branch and cover point report of the RTL

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
COVER_DECL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
MODULE_DECL = re.compile(r"^\s*module\s+(\w+)")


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
    """Line, branch and cover points of one merged data file."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    user_hits = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    unparsed = 0
    for raw in Path(path).read_text(errors="replace").splitlines():
        if not raw.startswith("C "):
            continue
        match = pattern.match(raw)
        if not match:
            unparsed += 1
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
        elif kind == "user":
            module = fields.get("page", "").split("/")[-1]
            user_hits[(module, fields.get("o", ""))] += count
    if unparsed:
        sys.exit(f"coverage: {unparsed} lines of {path} could not be read")
    return line_hits, branch_hits, user_hits


def declared_covers(files):
    """Cover points named in the checker sources, as (module, label, source)."""
    points = []
    for path in files:
        module = None
        for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
            found = MODULE_DECL.match(raw)
            if found:
                module = found.group(1)
            found = COVER_DECL.match(raw)
            if found:
                points.append((module, found.group(1), f"{path}:{number}"))
    return points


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
    parser.add_argument("--sources", required=True,
                        help="file list of the shipped design, for files never measured")
    parser.add_argument("--covers", nargs="+", required=True,
                        help="checker sources whose cover points must all be hit")
    parser.add_argument("--failed", help="file naming test runs that failed")
    parser.add_argument("--out", help="report file")
    args = parser.parse_args()

    root = str(Path.cwd()) + "/"
    rules = read_exclusions(args.exclusions)
    line_hits, branch_hits, user_hits = read_points(args.data, root)
    rows = []
    problems = []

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

    # Table per unit and in total
    rows.append(f"{'unit':<12} {'lines':>15} {'':>7} {'branches':>15}")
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
    if not units or totals[1] == 0 or totals[3] == 0:
        problems.append("no RTL line or branch points found, so no figure can be given")

    # Design files that no test build compiled
    shipped = list(design_files(args.sources))
    if not shipped:
        problems.append(f"no design files listed in {args.sources}")
    for name in shipped:
        if not Path(name).exists():
            problems.append(f"design file {name} is missing")
        elif (name not in measured and not excluded(rules, name, 0)
              and re.search(r"^[^/]*\balways", Path(name).read_text(errors="replace"), re.M)):
            problems.append(f"{name} has no data (in no test build), so the total is not complete")

    # Cover points, summed over every instance and test
    rows.append("")
    rows.append(f"{'cover point':<44} {'hits':>10}")
    declared = declared_covers(args.covers)
    if not declared:
        problems.append("no cover points declared")
    for module, label, source in declared:
        key = (module, label)
        name = f"{module}.{label}"
        if key not in user_hits:
            rows.append(f"{name:<44} {'no data':>10}")
            problems.append(f"cover point {name} ({source}) is in no test build")
            continue
        hits = user_hits[key]
        rows.append(f"{name:<44} {hits:>10}")
        if hits == 0:
            problems.append(f"cover point {name} ({source}) was not hit")
    known = {(module, label) for module, label, _ in declared}
    for module, label in sorted(user_hits):
        if (module, label) not in known and not module.endswith("_chk"):
            rows.append(f"{module + '.' + label:<44} {user_hits[(module, label)]:>10}")

    # Tests that failed in the coverage builds
    if args.failed and Path(args.failed).exists():
        for name in Path(args.failed).read_text().split():
            problems.append(f"test failed under coverage: {name}")

    if line_pct < TARGET:
        problems.append(f"lines {line_pct:.1f}% below the {TARGET:.0f}% target")
    if branch_pct < TARGET:
        problems.append(f"branches {branch_pct:.1f}% below the {TARGET:.0f}% target")

    rows.append("")
    for problem in problems:
        rows.append(f"coverage: FAILED: {problem}")
    rows.append(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                f"target {TARGET:.0f}%, {sum(1 for k in declared if user_hits.get(k[:2], 0))} "
                f"of {len(declared)} cover points hit: {'FAILED' if problems else 'passed'}")
    report = "\n".join(rows) + "\n"
    print(report, end="")
    if args.out:
        Path(args.out).write_text(report)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
