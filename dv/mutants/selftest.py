#!/usr/bin/env python3
"""Apply mutant rows of the datapath units to copies of the project and run the
generated frames of the self-test on each"""

import argparse
import re
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import session  # noqa: E402
import run  # noqa: E402

ROOT = run.ROOT
UNITS = ["ingest", "range_fft", "doppler", "cfar", "snap", "bf", "dml", "dmle"]
THRESHOLD = 0.8
SCENE = "build/top/scenes/selftest"
BINARY = "build/top/obj/mrs_top_tb"

# Assertion failures are printed and the run goes on, because the figure is
# about what the block reports, not what the testbench checkers see
RUN_FLAGS = ["+test=selftest", "+verilator+rand+reset+2", "+verilator+seed+1", "+seed=1",
             "+verilator+error+limit+1000000"]

WATCHDOG = re.compile(r"^ERROR at cycle \d+: watchdog: .*$", re.M)
VERDICT = re.compile(r"^selftest: (detected|unseen)$", re.M)
FRAME = re.compile(r"^frame \d+ after .*$", re.M)
ASSERTION = re.compile(r"Assertion failed in (\S+?):")


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=shutil.ignore_patterns("build", ".git"))


def make(args, cwd, log_path, timeout):
    """Run make in a copy; return the exit code, or None after the time limit"""
    with log_path.open("wb") as log:
        return session.run(["make", "--no-print-directory", "BUILD=build"] + args, log, timeout, cwd=cwd)


def tail(path, size=600):
    with path.open("rb") as source:
        source.seek(max(0, path.stat().st_size - size))
        return source.read().decode(errors="replace")


def classify(log_path):
    """Result and note of a finished self-test run"""
    text = log_path.read_text(errors="replace")
    watchdog = WATCHDOG.search(text)
    if watchdog:
        return "detected", watchdog.group(0).split(": ", 1)[1]
    verdicts = VERDICT.findall(text)
    if not verdicts:
        return "unseen", "run ended without a self-test result"
    frames = FRAME.findall(text)
    if verdicts[-1] == "detected":
        failed = [line.split(":")[0] for line in frames if "FAILED" in line]
        return "detected", "failed check in " + (", ".join(failed) or "the summary")
    odd = [line.split(":")[0] for line in frames
           if "not made" in line or "no summary" in line or "holds no result" in line]
    if odd:
        return "unseen", "no result or check not made in " + ", ".join(odd)
    return "unseen", "every check passed"


def run_selftest(copy, scene, log_path, timeout):
    with log_path.open("wb") as log:
        return session.run([str(copy / BINARY), f"+scene={scene}"] + RUN_FLAGS, log, timeout, cwd=copy)


# Snapshot of the tree, its build and the run on the unchanged design

def prepare(work, build_jobs, build_timeout, timeout):
    base = work / "base"
    print(f"fault-detect: snapshot of the project in {base}", flush=True)
    copy_tree(ROOT, base)

    # Build the testbench and the scene once; every row starts from this build
    start = time.monotonic()
    code = make(["top-build", f"TOP_JOBS={build_jobs}", f"JOBS={build_jobs}", f"{SCENE}/scene.txt"],
                base, base / "build.log", build_timeout)
    if code != 0:
        print(f"fault-detect: the unchanged design does not build\n{tail(base / 'build.log')}")
        return None
    print(f"fault-detect: unchanged design built in {time.monotonic() - start:.0f} s", flush=True)

    # Check that every frame passes on the unchanged design
    start = time.monotonic()
    code = run_selftest(base, base / SCENE, base / "selftest.log", timeout)
    seconds = time.monotonic() - start
    text = (base / "selftest.log").read_text(errors="replace")
    for line in FRAME.findall(text):
        print("    " + line)
    if code != 0 or "selftest: unseen" not in text or "1 passed, 0 failed" not in text:
        print(f"fault-detect: the self-test fails on the unchanged design ({seconds:.0f} s)\n"
              f"{tail(base / 'selftest.log')}")
        return None
    print(f"fault-detect: every check passes on the unchanged design in {seconds:.0f} s", flush=True)

    # The rows run past failed assertions, so name those that the unchanged design already fails
    for name in sorted(set(ASSERTION.findall(text))):
        print(f"fault-detect: warning: {name} fails on the unchanged design", flush=True)
    return base


# One row

def apply_row(row, copy):
    """Replace the row's line in the copy; False when the line no longer holds the old text"""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def try_row(row, base, work, args):
    copy = work / row["id"]
    copy_tree(base, copy)
    if not apply_row(row, copy):
        return "line-gone", "the line no longer holds the old text"

    # Start from the unchanged build, so that only what the fault touches is compiled again
    shutil.copytree(base / "build/top/obj", copy / "build/top/obj", symlinks=True)
    code = make(["top-build", f"TOP_JOBS={args.build_jobs}", f"JOBS={args.build_jobs}"], copy,
                copy / "build.log", args.build_timeout)
    if code is None:
        return "timeout", f"build longer than {args.build_timeout} s"
    if code != 0:
        build_log = copy / "build/top/build.log"
        text = build_log.read_text(errors="replace") if build_log.exists() else ""
        match = run.BUILD_ERROR.search(text)
        return "no-build", match.group(0) if match else "testbench build failed"

    code = run_selftest(copy, base / SCENE, copy / "selftest.log", args.timeout)
    if code is None:
        return "timeout", f"run longer than {args.timeout} s"
    result = classify(copy / "selftest.log")
    if not args.keep:
        shutil.rmtree(copy / "build/top/obj", ignore_errors=True)
    return result


def run_row(row, base, work, args):
    start = time.monotonic()
    result, note = try_row(row, base, work, args)
    return row, result, note, time.monotonic() - start


# Figures

def report(rows, results, reasons):
    print("fault-detect: detected rows by unit")
    total = detected = 0
    for unit in UNITS:
        ids = [row["id"] for row in rows if row["unit"] == unit]
        if not ids:
            continue
        found = sum(results[mutant][0] == "detected" for mutant in ids)
        others = {}
        for mutant in ids:
            if results[mutant][0] != "detected":
                others[results[mutant][0]] = others.get(results[mutant][0], 0) + 1
        extra = ", ".join(f"{count} {name}" for name, count in sorted(others.items()))
        print(f"  {unit:10s} {found:3d} of {len(ids):3d}  {100.0 * found / len(ids):5.1f} %"
              + (f"  ({extra})" if extra else ""))
        total += len(ids)
        detected += found

    unseen = [row for row in rows if results[row["id"]][0] != "detected"]
    if unseen:
        print("fault-detect: rows that pass unseen")
        for row in unseen:
            result, note = results[row["id"]]
            reason = reasons.get(row["id"], "(reason to be given)")
            print(f"  {row['id']} {row['unit']:10s} {row['file']}:{row['line']} {result}: {note}")
            print(f"      old: {row['old']}")
            print(f"      new: {row['new']}")
            print(f"      reason: {reason}")
    share = detected / total if total else 0.0
    print(f"fault-detect: {detected} of {total} rows detected, {100.0 * share:.1f} % "
          f"(at least {100 * THRESHOLD:.0f} % required)")
    return share


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--reasons", default=str(ROOT / "dv/mutants/selftest_unseen.tsv"),
                        help="reasons of rows that pass unseen, one 'id<TAB>reason' a line")
    parser.add_argument("--units", nargs="*", default=UNITS)
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--work", default=str(ROOT / "build/fault-detect"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2, help="compiler jobs of each build")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds of one self-test run")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds of one build")
    parser.add_argument("--keep", action="store_true", help="keep the builds of the rows")
    args = parser.parse_args()

    rows = [row for row in run.load(args.table)
            if row["unit"] in args.units and (not args.ids or row["id"] in args.ids)]
    reasons = {}
    if Path(args.reasons).exists():
        for line in Path(args.reasons).read_text().splitlines()[1:]:
            if line.strip():
                mutant, reason = line.split("\t", 1)
                reasons[mutant] = reason
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    session.stop_on_signals()

    start = time.monotonic()
    base = prepare(work, args.build_jobs, args.build_timeout, args.timeout)
    if base is None:
        return 1

    print(f"fault-detect: running {len(rows)} rows with {args.jobs} jobs", flush=True)
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, base, work, args) for row in rows]
        for future in as_completed(futures):
            row, result, note, seconds = future.result()
            results[row["id"]] = (result, note)
            print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {result} "
                  f"({seconds:.0f} s): {note}", flush=True)

    with (work / "results.tsv").open("w") as table:
        table.write("id\tunit\tresult\tnote\n")
        for row in rows:
            table.write("\t".join([row["id"], row["unit"], *results[row["id"]]]) + "\n")
    share = report(rows, results, reasons)
    print(f"fault-detect: done in {time.monotonic() - start:.0f} s")
    return 0 if rows and share >= THRESHOLD else 1


if __name__ == "__main__":
    sys.exit(main())
