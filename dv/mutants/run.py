#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import session  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]

# Mean seconds of one row of each test, lint, build and run together, measured
# as processor time. Rows start longest first, and a test that is not listed
# starts before all of them, because its length is not known yet
TEST_SECONDS = {
    "test-dml": 220, "test-ctrl": 210, "test-doppler": 140, "test-range_fft": 115,
    "test-snap": 85, "test-mem": 80, "test-dmle": 60, "test-cfar": 55,
    "test-bf": 50, "test-ingest": 40, "formal-row": 30,
}

# Messages of the simulator's compiler and of the C++ compiler that end a build
BUILD_ERROR = re.compile(r"^%Error: Exiting due to \d+ (error|warning)|^\S+:\d+:\d+: (fatal )?error:", re.M)


def load(table):
    lines = [line for line in Path(table).read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_one(row, work, timeout):
    start = time.monotonic()
    status, tail = try_one(row, work, timeout)
    return row, status, tail, time.monotonic() - start


def compiler_cache(work):
    """Environment that lets the copies share compiled objects. The copies differ
    in one line of one module, so most of the simulator's C++ of a unit test is
    the same in every copy of that unit. Paths below the work folder are taken
    as relative, so that the copies hit each other's objects."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(work.resolve() / "ccache"), CCACHE_BASEDIR=str(work.resolve()),
                   CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def try_one(row, work, timeout):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))

    # Apply the fault on its line only
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line-gone", ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # Check that the mutant builds: it must pass the project's lint, as a change must to land
    lint = subprocess.run(["make", "lint"], cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return "no-build", (lint.stdout + lint.stderr)[-400:]

    # Run the named test; a failure kills the mutant. The output goes to a file,
    # because a mutant can make a test print without end. The test runs in a
    # session of its own, so that a time-out stops everything it started
    log = copy / "test.log"
    with log.open("wb") as sink:
        returncode = session.run(["make", row["test"], f"BUILD={copy / 'build'}", "JOBS=2"], sink,
                                 timeout, cwd=copy, env=compiler_cache(work))
    if returncode is None:
        return "timeout", ""
    with log.open("rb") as source:
        source.seek(max(0, log.stat().st_size - 400))
        tail = source.read().decode(errors="replace")
    if returncode == 0:
        return "survived", tail

    # A test build that fails is no kill, although the test's make fails with it
    with log.open("rb") as source:
        if BUILD_ERROR.search(source.read().decode(errors="replace")):
            return "no-build", tail
    return "killed", tail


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
    session.stop_on_signals()
    print(f"mutants: running {len(rows)} rows with {args.jobs} jobs", flush=True)

    # Longest tests first, and each row reported as it ends
    order = sorted(rows, key=lambda row: -TEST_SECONDS.get(row["test"], 10 ** 6))
    failures = 0
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, work, args.timeout) for row in order]
        for future in as_completed(futures):
            row, status, tail, seconds = future.result()
            verdict = status
            if status == "survived" and row["id"] in waived:
                verdict = "survived-waived"
            print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {verdict} "
                  f"({row['test']}, {seconds:.0f} s)", flush=True)
            if verdict not in ("killed", "survived-waived"):
                failures += 1
                if tail:
                    print("    " + tail.replace("\n", "\n    "))
    print(f"mutants: {len(rows) - failures} of {len(rows)} killed or waived "
          f"in {time.monotonic() - start:.0f} s")
    print(f"mutants: {len(rows) - failures} passed, {failures} failed")
    return 1 if failures or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
