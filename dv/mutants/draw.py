#!/usr/bin/env python3
"""Draw RTL lines for mutation and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    ("eq_ne", r"==", "!="),
    ("ne_eq", r"!=", "=="),
    ("and_or", r"&&", "||"),
    ("or_and", r"\|\|", "&&"),
    ("lt_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("inc_dec", r"\+ 1'b1", "- 1'b1"),
    ("one_zero", r"1'b1", "1'b0"),
    ("zero_one", r"1'b0", "1'b1"),
    ("not_drop", r"!(?!=)", ""),
    ("add_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_add", r"(?<=\s)-(?=\s)", "+"),
    ("band_bor", r"(?<=\s)&(?=\s)", "|"),
]

CONTROL = re.compile(
    r"state|valid|ready|count|ptr|last|done|start|busy|owner|full|empty|"
    r"grant|req|stall|abort|pending|armed|hold|in_use|credit|outstanding")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|assign\s+\w+\s*=\s*'0;)")


def changed_lines(path, since):
    """Line numbers of path that were added or changed since the commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "ls-files", "--error-unmatch", str(path)],
                                   capture_output=True).returncode != 0:
        return None
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(units, since=None):
    """Yield (unit, file, line number, text) for lines that take an operator."""
    for unit in units:
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            if path.name.endswith("_chk.sv") or path.name.endswith("_bind.sv"):
                continue
            keep = changed_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if keep is not None and number not in keep:
                    continue
                if SKIP.match(text) or "<=" not in text and "=" not in text:
                    continue
                if any(re.search(pattern, code_part(text)) for _, pattern, _ in OPERATORS):
                    yield unit, str(path), number, text


def code_part(text):
    return text.split("//", 1)[0]


def mutate(text):
    code = code_part(text)
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return name, code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None, None


def shuffled(lines, seed):
    """Order lines with shuf and a fixed random source."""
    source = Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="motueka")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--kind", choices=["control", "datapath"])
    parser.add_argument("--since", help="draw only lines added or changed since this commit")
    parser.add_argument("--test", nargs="*", default=[],
                        help="unit=target pairs for units whose test is not test-<unit>")
    args = parser.parse_args()

    table = Path(args.table)
    notice = "# Deliberate test bugs: one-line RTL faults that run.py applies to a copy of the project, never to the product"
    rows = [row for row in table.read_text().splitlines() if not row.startswith("#")] if table.exists() else []
    taken = {tuple(row.split("\t")[2:4]) for row in rows[1:]}
    next_id = max([int(row.split("\t")[0][1:]) + 1 for row in rows[1:]], default=0)

    pools = {"control": [], "datapath": []}
    tests = dict(pair.split("=", 1) for pair in args.test)
    for unit, path, number, text in candidates(args.units, args.since):
        if (path, str(number)) in taken:
            continue
        kind = "control" if CONTROL.search(code_part(text)) else "datapath"
        pools[kind].append(f"{unit}\t{path}\t{number}")

    drawn = []
    for kind in ("control", "datapath"):
        share = args.count // 2 if kind == "control" else args.count - args.count // 2
        if args.kind:
            share = args.count if kind == args.kind else 0
        for entry in shuffled(pools[kind], args.seed + kind)[:share]:
            drawn.append((kind, entry))
    print(f"drew {len(drawn)} lines from {sum(len(p) for p in pools.values())} candidates")

    if not rows:
        rows = ["id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest"]
    for kind, entry in drawn:
        unit, path, number = entry.split("\t")
        text = Path(path).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text)
        rows.append("\t".join([f"m{next_id:02d}", unit, path, number, kind, operator,
                               text.strip(), new.strip(), tests.get(unit, f"test-{unit}")]))
        next_id += 1
    table.write_text("\n".join([notice] + rows) + "\n")
    print(f"table {table} has {len(rows) - 1} rows")


if __name__ == "__main__":
    sys.exit(main())
