#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its test."""

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def load(table):
    lines = [line for line in Path(table).read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_one(row, work, timeout):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))

    # Apply the fault on its line only
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line-gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # Check that the mutant builds: it must pass the project's lint, as a change must to land
    unit = row["unit"]
    lint = subprocess.run(["make", "lint"], cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "no-build", (lint.stdout + lint.stderr)[-400:]

    # Run the named test; a failure kills the mutant. The output goes to a file,
    # because a mutant can make a test print without end.
    log = copy / "test.log"
    try:
        with log.open("wb") as sink:
            test = subprocess.run(["make", row["test"], f"BUILD={copy / 'build'}", "JOBS=2"],
                                  cwd=copy, stdout=sink, stderr=subprocess.STDOUT,
                                  timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    status = "killed" if test.returncode != 0 else "survived"
    with log.open("rb") as source:
        source.seek(max(0, log.stat().st_size - 400))
        tail = source.read().decode(errors="replace")
    return row, status, tail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers.tsv"))
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = [row for row in load(args.table)
            if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    waived = {}
    if Path(args.waivers).exists():
        for line in Path(args.waivers).read_text().splitlines()[1:]:
            if line.strip():
                mutant, reason = line.split("\t", 1)
                waived[mutant] = reason
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    print(f"mutants: running {len(rows)} rows with {args.jobs} jobs")

    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, tail in pool.map(lambda r: run_one(r, work, args.timeout), rows):
            verdict = status
            if status == "survived" and row["id"] in waived:
                verdict = "survived-waived"
            print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {verdict}", flush=True)
            if verdict not in ("killed", "survived-waived"):
                failures += 1
                if tail:
                    print("    " + tail.replace("\n", "\n    "))
    print(f"mutants: {len(rows) - failures} of {len(rows)} killed or waived")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
