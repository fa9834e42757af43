#!/usr/bin/env python3
"""Run the mutant table: each one-line fault is applied to a copy of its file
and the catching test is run against the copy.

These are deliberate test bugs. The product's sources are never changed: the
mutated file is written into the build folder and swapped into a private file
list. A mutant is killed when its test fails (a mismatch, an assertion or the
testbench's cycle watchdog); a build error or a wall-clock time-out is not a
kill. With --discover, a mutant without a test is run against the fast cases
until one fails, and that case is written into the table.

A test of the form eqy:MODULE is an equivalence proof instead of a case: the
mutated module is compared with the original by the open equivalence checker
(command in EQY_CMD, eqy by default) and the row counts only if the proof
passes. It is meant for faults that no stimulus can reveal.

A test of the form unit:BENCH:TEST runs one test of a unit testbench (BENCH
gna_NAME_tb, file list dv/unit/NAME/NAME.f) with the simulator command in
SIM_UNIT_CMD, which takes the file list, top, seed and test after it, and
unit:BENCH runs the whole bench. The mutant is killed when the bench reports a
failure and no pass: a FAIL line, its cycle watchdog or a failed assertion. A
compile error is a build error.
"""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "note"]
UNIT_SEED = 1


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


def flat_list(*filelists):
    return subprocess.run(
        [sys.executable, str(ROOT / "dv" / "flatten_filelist.py")] + list(filelists), cwd=ROOT,
        capture_output=True, text=True, check=True).stdout.splitlines()


def mutate(row, build):
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    # Follow a line that moved: take the occurrence nearest to the recorded number
    recorded = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    index = min(matches, key=lambda number: abs(number - recorded))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    folder = build / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / source.name
    copy.write_text("".join(lines))
    if row["test"].startswith("unit:"):
        lists = [str(unit_list(unit_bench(row["test"])[0]).relative_to(ROOT))]
    else:
        lists = ["rtl/gna.f", "rtl/gna_checkers.f", "dv/tb/tb.f"]
    flat = flat_list(*lists)
    if str(source) not in flat:
        return None, "not in %s" % " ".join(lists)
    flat = [str(copy) if line == str(source) else line for line in flat]
    filelist = folder / "tb.f"
    filelist.write_text("\n".join(flat) + "\n")
    return filelist, None


def unit_bench(test):
    """Split unit:BENCH:TEST or unit:BENCH into the bench's top and its test."""
    parts = test.split(":", 2)
    return parts[1], parts[2] if len(parts) > 2 else ""


def unit_list(bench):
    name = bench[len("gna_"):-len("_tb")]
    return ROOT / "dv" / "unit" / name / ("%s.f" % name)


def run_unit(row, filelist, build, timeout):
    bench, name = unit_bench(row["test"])
    if "SIM_UNIT_CMD" not in os.environ:
        return "not run (SIM_UNIT_CMD is not set)"
    command = shlex.split(os.environ["SIM_UNIT_CMD"]) + [
        "-f", str(filelist), "--top", bench, "--seed", str(UNIT_SEED)]
    if name:
        command.append("+test=%s" % name)
    log = build / row["id"] / "unit.log"
    try:
        proc = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout,
                              check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    text = proc.stdout + proc.stderr
    log.write_text(text)
    lines = text.splitlines()
    # A bench that reports a failure counts even if it exits 0
    failed = any(line.startswith("FAIL ") for line in lines) or "[ProcAssertFail]" in text
    passed = proc.returncode == 0 and any(line.startswith("PASS %s" % bench) for line in lines)
    if failed and not passed:
        return "killed"
    if passed and not failed:
        return "survived"
    if proc.returncode != 0 and ": error:" in text:
        return "build error"
    return "no verdict (exit %d, see %s)" % (proc.returncode, log)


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


def prove_equivalent(row, top, build, timeout):
    """Compare the mutated module with the original one by an equivalence proof."""
    folder = build / row["id"]
    source = ROOT / row["file"]
    copy = folder / source.name
    gold = flat_list("rtl/gna.f")
    gate = [str(copy) if line == str(source) else line for line in gold]
    if gate == gold:
        return "not proven (%s is not in rtl/gna.f)" % row["file"]
    sections = []
    for name, files in (("gold", gold), ("gate", gate)):
        sections += ["[%s]" % name, "plugin -i slang",
                     "read_slang %s --top %s" % (" ".join(files), top), "prep -top %s" % top, ""]
    sections += ["[strategy sat]", "use sat", "depth 1", ""]
    config = folder / "equivalence.eqy"
    config.write_text("\n".join(sections))
    command = os.environ.get("EQY_CMD", "eqy").split() + ["-f", "-d", str(folder / "eqy"),
                                                        str(config)]
    try:
        proc = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                              timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return "not proven (time-out)"
    except OSError as error:
        return "not proven (%s)" % error
    (folder / "equivalence.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
        return "proven equivalent"
    return "not proven (exit %d, see %s)" % (proc.returncode, folder / "equivalence.log")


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
    killed = survived = waived = proven = 0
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
        if row["test"].startswith("eqy:"):
            outcome = prove_equivalent(row, row["test"][len("eqy:"):], build, args.timeout)
            print("%s %s:%s %s -> %s: %s" % (row["id"], row["file"], row["line"], row["operator"],
                                             row["test"], outcome), flush=True)
            if outcome == "proven equivalent":
                proven += 1
            else:
                survived += 1
            continue
        if row["test"].startswith("unit:"):
            outcome = run_unit(row, filelist, build, args.timeout)
            print("%s %s:%s %s -> %s: %s" % (row["id"], row["file"], row["line"], row["operator"],
                                             row["test"], outcome), flush=True)
            if outcome == "killed":
                killed += 1
            else:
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
    print("%d killed, %d proven equivalent, %d waived" % (killed, proven, waived))
    print("%d passed, %d failed" % (killed + proven + waived, survived))
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
