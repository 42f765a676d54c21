#!/usr/bin/env python3
"""Prove a mutant equivalent to the product with eqy."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

from run import ROOT, load

# RAM wrappers are the same on both sides, so they stay black boxes
BLACKBOXES = ["mrs_ram_1p", "mrs_ram_1r1w"]


def sources(unit):
    files = [ROOT / "rtl/pkg/mrs_pkg.sv"]
    files += sorted((ROOT / "rtl/if").glob("*.sv"))
    files += sorted((ROOT / "rtl/common").glob("*.sv"))
    listing = ROOT / "rtl" / unit / f"{unit}.f"
    files += [ROOT / name for name in listing.read_text().split()]
    return files


def mutated(row, where):
    path = ROOT / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    where.write_text("".join(lines))
    return where


def read_step(files, top):
    options = " ".join(f"--blackboxed-module {name}" for name in BLACKBOXES)
    return (f"read_slang {' '.join(str(f) for f in files)} --top {top} {options}\n"
            f"prep -top {top}\n")


def prove(row, work, depth):
    folder = work / row["id"]
    folder.mkdir(parents=True, exist_ok=True)

    # Write the mutant file next to the proof
    gate_file = mutated(row, folder / Path(row["file"]).name)
    if gate_file is None:
        return "line-gone"
    top = re.search(r"^module\s+(\w+)", gate_file.read_text(), re.M).group(1)
    gold = sources(row["unit"])
    gate = [gate_file if f == ROOT / row["file"] else f for f in gold]

    # Compare the module that holds the line, port for port
    script = folder / f"{row['id']}.eqy"
    script.write_text("[gold]\n" + read_step(gold, top) + "\n"
                      "[gate]\n" + read_step(gate, top) + "\n"
                      f"[strategy sat]\nuse sat\ndepth {depth}\n")
    print(f"{row['id']}: proving {top} against the product", flush=True)
    result = subprocess.run(["eqy", "-f", "-d", str(folder / "eqy"), str(script)],
                            capture_output=True, text=True)
    log = folder / "eqy.log"
    log.write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else f"not proven (see {log})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--ids", nargs="+", required=True)
    parser.add_argument("--work", default=str(ROOT / "build/mutants/prove"))
    parser.add_argument("--depth", type=int, default=5)
    args = parser.parse_args()

    rows = [row for row in load(args.table) if row["id"] in args.ids]
    failures = 0
    for row in rows:
        verdict = prove(row, Path(args.work).resolve(), args.depth)
        print(f"{row['id']} {row['unit']:10s} {row['file']}:{row['line']} {verdict}", flush=True)
        failures += verdict != "equivalent"
    return 1 if failures or len(rows) != len(args.ids) else 0


if __name__ == "__main__":
    sys.exit(main())
