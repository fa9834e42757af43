#!/usr/bin/env python3
"""Run the mutant table: each one-line fault is applied to a copy of its file
and the catching test is run against the copy.

These are deliberate test bugs. The product's sources are never changed: the
mutated file is written into the build folder and swapped into a private file
list. A mutant is killed when its test fails (a mismatch, an assertion or the
testbench's cycle watchdog); a build error or a wall-clock time-out is not a
kill. With --discover, a mutant without a test is run against the fast cases
until one fails, and that case is written into the table.
"""

import argparse
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "note"]


def read_table():
    lines = TABLE.read_text().splitlines()
    rows = []
    for line in lines[1:]:
        if line.strip():
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    out = ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(out) + "\n")


def mutate(row, build):
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    folder = build / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / source.name
    copy.write_text("".join(lines))
    flat = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "flatten_filelist.py"), "rtl/gna.f", "rtl/gna_checkers.f",
         "dv/tb/tb.f"], cwd=ROOT, capture_output=True, text=True, check=True).stdout.splitlines()
    flat = [str(copy) if line == str(source) else line for line in flat]
    filelist = folder / "tb.f"
    filelist.write_text("\n".join(flat) + "\n")
    return filelist, None


def run_case(row, case, filelist, build, timeout):
    env = dict(os.environ)
    env["SIM_CMD"] = "%s %s" % (os.environ["SIM_CMD_FILELIST"], filelist)
    proc = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--no-model-check", "--timeout",
         str(timeout), "--build", str(build / row["id"] / "tests"), case],
        cwd=ROOT, env=env, capture_output=True, text=True, check=False)
    text = proc.stdout + proc.stderr
    if "0 passed, 1 failed" not in text:
        return "survived"
    if "timed out" in text or "wall-clock" in text:
        return "time-out"
    sims = list((build / row["id"] / "tests" / case).glob("sim*.log"))
    log = "".join(p.read_text(errors="replace") for p in sims)
    if "error:" in log.lower() and "TB " not in log:
        return "build error"
    return "killed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--discover", action="store_true")
    parser.add_argument("--cases", nargs="*", default=[])
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if "SIM_CMD_FILELIST" not in os.environ:
        print("mutants: SIM_CMD_FILELIST is not set, nothing can run")
        return 1

    build = (ROOT / args.build).resolve()
    rows = read_table()
    killed = survived = waived = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        if row["note"].startswith(("waived", "equivalent")):
            print("%s %s: %s" % (row["id"], row["file"], row["note"]))
            waived += 1
            continue
        filelist, problem = mutate(row, build)
        if problem:
            print("%s %s:%s %s" % (row["id"], row["file"], row["line"], problem))
            survived += 1
            continue
        cases = [row["test"]] if row["test"] else (args.cases if args.discover else [])
        if not cases:
            print("%s has no catching test yet" % row["id"])
            survived += 1
            continue
        outcome = "survived"
        for case in cases:
            outcome = run_case(row, case, filelist, build, args.timeout)
            print("%s %s:%s %s -> %s: %s" % (row["id"], row["file"], row["line"], row["operator"],
                                             case, outcome), flush=True)
            if outcome == "killed":
                row["test"] = case
                break
        if outcome == "killed":
            killed += 1
        else:
            survived += 1
    if args.discover:
        write_table(rows)
    print("%d passed, %d failed" % (killed + waived, survived))
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
