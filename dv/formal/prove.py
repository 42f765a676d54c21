#!/usr/bin/env python3
# Formal proof runner

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path


def task_options(sby_path, task):
    """Mode and depth that apply to one task of an .sby file."""
    options = {}
    section = None
    for raw in Path(sby_path).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1].strip()
            continue
        if section != "options":
            continue
        match = re.match(r"^([\w\s]+):\s*(.*)$", line)
        if match:
            if task not in match.group(1).split():
                continue
            line = match.group(2)
        words = line.split()
        if len(words) >= 2:
            options[words[0]] = words[1]
    return options.get("mode", "bmc"), int(options.get("depth", "20"))


def bound_text(mode, depth, status):
    if status != "PASS":
        return "-"
    if mode == "prove":
        return f"unbounded (k-induction, k={depth})"
    return f"bounded, depth {depth}"


def main():
    parser = argparse.ArgumentParser(description="Run SymbiYosys jobs one after another")
    parser.add_argument("--build", required=True, help="folder for the proof work")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("jobs", nargs="+", help="harness:task")
    args = parser.parse_args()

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rows = []

    # Run each job in a work folder of its own
    for job in args.jobs:
        name, task = job.split(":")
        sby_file = Path("dv/formal") / name / f"{name}.sby"
        work = build / f"{name}_{task}"
        mode, depth = task_options(sby_file, task)
        print(f"== formal: {name} {task} ({mode}, depth {depth})", flush=True)
        start = time.monotonic()
        try:
            with open(build / f"{name}_{task}.log", "w") as log:
                subprocess.run([args.sby, "-f", "-d", str(work), str(sby_file), task],
                               stdout=log, stderr=subprocess.STDOUT, check=False)
            status_file = work / "status"
            status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        except OSError as error:
            print(f"formal: cannot run {args.sby}: {error}")
            status = "ERROR"
        seconds = time.monotonic() - start
        result = bound_text(mode, depth, status)
        print(f"   {status}, {result}, {seconds:.0f} s", flush=True)
        if status != "PASS":
            print(f"   see {work}/logfile.txt")
        rows.append((name, task, status, result, seconds))

    # Summary table
    width = max(len(f"{n} {t}") for n, t, *_ in rows)
    lines = [f"{'job':<{width}}  {'status':<7}  {'time':>6}  result"]
    for name, task, status, result, seconds in rows:
        lines.append(f"{name + ' ' + task:<{width}}  {status:<7}  {seconds:5.0f}s  {result}")
    summary = "\n".join(lines) + "\n"
    (build / "summary.txt").write_text(summary)
    print("== formal: summary")
    print(summary, end="")

    failed = [r for r in rows if r[2] != "PASS"]
    if failed:
        print(f"== formal: {len(failed)} of {len(rows)} jobs did not pass")
        return 1
    print(f"== formal: all {len(rows)} jobs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
