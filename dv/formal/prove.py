#!/usr/bin/env python3
# Formal proof runner

import argparse
import re
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import session  # noqa: E402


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


def run_job(job, build, sby, timeout):
    """Run one harness:task in a work folder of its own and return its row."""
    name, _, task = job.partition(":")
    sby_file = Path("dv/formal") / name / f"{name}.sby"
    work = build / f"{name}_{task}"
    start = time.monotonic()
    if not task or not sby_file.exists():
        return name, task, "ERROR", f"no task {job} ({sby_file} missing or no task named)", 0.0
    mode, depth = task_options(sby_file, task)

    # Run sby in a session of its own, so that a time-out also stops its solvers
    shutil.rmtree(work, ignore_errors=True)
    status = "ERROR"
    try:
        with open(build / f"{name}_{task}.log", "w") as log:
            returncode = session.run([sby, "-f", "-d", str(work), str(sby_file), task], log, timeout)
    except OSError as error:
        return name, task, "ERROR", f"cannot run {sby}: {error}", time.monotonic() - start
    if returncode is None:
        status = "TIMEOUT"
    if status != "TIMEOUT":
        status_file = work / "status"
        words = status_file.read_text().split() if status_file.exists() else []
        status = words[0] if words else "ERROR"
        if status == "PASS" and returncode != 0:
            status = "ERROR"
    return name, task, status, bound_text(mode, depth, status), time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Run SymbiYosys jobs side by side")
    parser.add_argument("--build", required=True, help="folder for the proof work")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--jobs", type=int, default=1, help="jobs at once")
    parser.add_argument("--timeout", type=int, default=1200,
                        help="seconds for one job, after which it fails")
    parser.add_argument("tasks", nargs="+", metavar="harness:task")
    args = parser.parse_args()

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    session.stop_on_signals()
    print(f"== formal: {len(args.tasks)} jobs, {args.jobs} at once", flush=True)

    # Start the jobs in the order given and print each result as it ends
    rows = [None] * len(args.tasks)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_job, job, build, args.sby, args.timeout): index
                   for index, job in enumerate(args.tasks)}
        for future in as_completed(futures):
            name, task, status, result, seconds = future.result()
            rows[futures[future]] = (name, task, status, result, seconds)
            print(f"formal: {name} {task}: {status}, {result}, {seconds:.0f} s", flush=True)
            logfile = build / f"{name}_{task}" / "logfile.txt"
            if status != "PASS" and logfile.exists():
                print(f"formal: {name} {task}: see {logfile}", flush=True)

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
    print(f"formal: {len(rows) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
