#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic, spread over the units. Each drawn line
gets the first operator of the fixed list, in a per-line shuffled order,
that applies to it. Rows are only ever added to the table: an existing
table is read, and its lines are left alone.
"""

import argparse
import hashlib
import pathlib
import re
import shlex
import subprocess
import sys

UNITS = ["cmd", "mem", "edge", "sched", "gather", "simd", "abc", "comb"]

# Fixed list of operators: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=\-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=[\w\)\]] )\+(?= [\w\(])", "-"),
    ("minus-to-plus", r"(?<=[\w\)\]] )-(?= [\w\(])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|idle|stop|last|full|empty|busy|free|retire|final|rst_ni|flush|"
    r"issued|pending|grant|quota|credit|done|start|open|release|seen|wptr|rptr|head|tail|"
    r"room|take|load|fire|_en\b|_we\b|_re\b|bad_|loading|any_"
)
SKIP_LINE = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|typedef|"
                       r"\.|`|assert|else \$error|bind|function|endfunction|return|for \()")


def candidate_lines(root):
    rows = []
    for unit in UNITS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            if "checker" in path.name or path.name.endswith("_pkg.sv"):
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.split("//")[0]
                if not stripped.strip() or SKIP_LINE.match(stripped):
                    continue
                if not any(re.search(pattern, stripped) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(stripped) else "datapath"
                rows.append((unit, path.relative_to(root).as_posix(), number, kind))
    return rows


def shuf(lines, seed):
    command = f"shuf --random-source=<(yes {shlex.quote(seed)})"
    proc = subprocess.run(["bash", "-c", command], input="\n".join(lines).encode(),
                          capture_output=True, check=True)
    return proc.stdout.decode().splitlines()


def pick_operator(text, key):
    order = sorted(range(len(OPERATORS)), key=lambda i: hashlib.sha256(f"{key}:{i}".encode()).hexdigest())
    code = text.split("//")[0]
    for index in order:
        name, pattern, replacement = OPERATORS[index]
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new + text[len(code):]
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="andalusite-mutants-1")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    table = root / args.table
    existing = []
    if table.exists():
        existing = [line.split("\t") for line in table.read_text().splitlines()[1:] if line.strip()]
    taken = {(row[1], int(row[2])) for row in existing}

    rows = candidate_lines(root)
    by_kind = {"control": [], "datapath": []}
    for unit, path, number, kind in rows:
        if (path, number) not in taken:
            by_kind[kind].append(f"{unit}\t{path}\t{number}")

    wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    new_rows = []
    next_id = max([int(row[0][1:]) for row in existing], default=0) + 1
    for kind in ("control", "datapath"):
        drawn = shuf(by_kind[kind], f"{args.seed}-{kind}")
        per_unit = {}
        for entry in drawn:
            if wanted[kind] == 0:
                break
            unit, path, number = entry.split("\t")
            # Spread the draw: at most a fair share of each kind per unit
            limit = -(-wanted[kind] // len(UNITS)) + 1
            if per_unit.get(unit, 0) >= limit:
                continue
            text = (root / path).read_text().splitlines()[int(number) - 1]
            operator, new_text = pick_operator(text, f"{path}:{number}")
            if operator is None:
                continue
            per_unit[unit] = per_unit.get(unit, 0) + 1
            wanted[kind] -= 1
            new_rows.append([f"M{next_id:02d}", path, number, kind, operator, text.strip(),
                             new_text.strip(), "", ""])
            next_id += 1

    header = "id\tfile\tline\tkind\toperator\told\tnew\ttest\tnote"
    lines = [header] + ["\t".join(row) for row in existing] + ["\t".join(row) for row in new_rows]
    table.write_text("\n".join(lines) + "\n")
    print(f"mutants: {len(new_rows)} rows added, {len(existing) + len(new_rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
