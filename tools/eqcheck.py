#!/usr/bin/env python3
# Equivalence of netlists with the RTL

import argparse
import json
import os
import shutil
import subprocess
import sys
import time

RESULTS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "could not run",
}


def parse_args():
    parser = argparse.ArgumentParser(description="Prove netlists equal to the RTL, unit by unit")
    parser.add_argument("--out", required=True, help="work folder, one subfolder per unit")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument(
        "--files",
        action="append",
        required=True,
        metavar="UNIT=LIST",
        help="file list of the unit's RTL, one for each unit",
    )
    parser.add_argument(
        "--module",
        action="append",
        default=[],
        metavar="UNIT=MODULE",
        help="module of the unit, if its name differs",
    )
    parser.add_argument(
        "--parameter",
        action="append",
        default=[],
        metavar="UNIT=NAME=VALUE",
        help="parameter of the unit's module",
    )
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--libs", nargs="+", required=True, help="standard-cell Liberty files")
    parser.add_argument("--macro-libs", nargs="*", default=[], help="Liberty files of the macros")
    parser.add_argument(
        "--netlist",
        action="append",
        required=True,
        metavar="KIND=PATH",
        help="netlist to prove, {unit} stands for the unit",
    )
    parser.add_argument("--stages", required=True, help="stages of synthesis, {unit} stands for the unit")
    parser.add_argument(
        "--blackbox",
        action="append",
        default=[],
        metavar="UNIT=MODULE",
        help="module that the reference and netlist of the unit keep as a black box, compared at its pins",
    )
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--wall", type=int, default=3600, help="wall-clock budget of one proof in s")
    parser.add_argument("--memory", type=int, default=8, help="memory budget of one proof in GB")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--synthesis", default="gatesyn")
    return parser.parse_args()


def log(message):
    print(f"eqcheck: {message}", flush=True)


def quoted_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# Read UNIT=VALUE words of an option, one for each unit of --units at most
def per_unit(args, option):
    values = {}
    for item in getattr(args, option.lstrip("-")):
        unit, _, value = item.partition("=")
        if not value or unit not in args.units:
            sys.exit(f"eqcheck: expected {option} UNIT=VALUE with a unit of --units, got {item}")
        if unit in values:
            sys.exit(f"eqcheck: two {option} values for {unit}")
        values[unit] = value
    return values


# Write the flat word-level reference of one unit
def write_reference(args, unit, folder):
    os.makedirs(folder, exist_ok=True)
    command = [args.synthesis, "ref", "--top", args.modules[unit], "-o", os.path.join(folder, "ref.v")]
    command += ["--findings", os.path.join(folder, "findings.txt")]
    for lib in args.libs + args.macro_libs:
        command += ["--lib", lib]
    for define in args.define:
        command += ["-D", define]
    # Name the boxes by their parameters, as synthesis does
    for module in args.boxes.get(unit, []):
        command += ["--blackbox", module]
    if unit in args.boxes:
        command.append("--boxes-by-parameters")
    for parameter in args.parameters.get(unit, []):
        command += ["-G", parameter]
    command += ["-f", args.files[unit]]
    with open(os.path.join(folder, "ref.log"), "w") as ref_log:
        status = subprocess.run(command, stdout=ref_log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        return f"reference failed with exit {status}, see {folder}/ref.log"

    # Report what the reference leaves open; the job still lets no x pass
    kinds = {}
    boxes = set()
    with open(os.path.join(folder, "findings.txt")) as findings:
        for line in findings:
            kind = line.split(" ", 1)[0]
            if kind == "box":
                boxes.add(line.split()[1])
            if kind in ("wire", "memory", "module", "file", "box"):
                continue
            kinds.setdefault(kind, []).append(line.strip())
    if "stop" in kinds:
        return "reference stopped: " + "; ".join(kinds["stop"])
    for kind, lines in sorted(kinds.items()):
        log(f"{unit}: reference finding {kind}: {len(lines)}, first {lines[0]}")

    # Refuse a black box that the unit does not hold, since the list is stale
    absent = [module for module in args.boxes.get(unit, []) if module not in boxes]
    if absent:
        return "black boxes not in the design: " + " ".join(absent)
    return None


# Put the inputs one folder below the folder of the proof
def stage_inputs(reference, netlist, stages, folder):
    inputs = os.path.join(folder, "in")
    shutil.rmtree(inputs, ignore_errors=True)
    os.makedirs(inputs)
    for name in ("ref.v", "ref.v.boxes"):
        shutil.copyfile(os.path.join(reference, name), os.path.join(inputs, name))
    shutil.copyfile(netlist, os.path.join(inputs, "net.v"))

    # Link the stages as files, since the checker refuses paths through a symbolic link
    shutil.copytree(os.path.realpath(stages), os.path.join(inputs, "stages"), copy_function=link_or_copy)


def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def write_job(args, unit, folder):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.modules[unit]}'",
        f"verilog_design2_top: '{args.modules[unit]}'",
        f"liberty_files: {quoted_list(os.path.abspath(lib) for lib in args.libs + args.macro_libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted_list(args.clock)}",
        "hints: ['in/stages']",
        "report_json: 'report.json'",
        "log_file: 'eq.log'",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.memory}",
        f"threads: {args.threads}",
    ]
    if len(args.clock) > 1:
        lines.append("control_rule: off")
    with open(os.path.join(folder, "job.yaml"), "w") as job:
        job.write("\n".join(lines) + "\n")


# Run one proof in its own folder and return result, detail and seconds
def prove(args, unit, kind, netlist, reference):
    folder = os.path.join(args.out, unit, kind)
    stages = args.stages.format(unit=unit)
    if not os.path.isfile(netlist):
        return "missing", f"no netlist {netlist}", 0.0
    if not os.path.isfile(os.path.join(stages, "hints.lec")):
        return "missing", f"no stages of synthesis in {stages}", 0.0
    os.makedirs(folder, exist_ok=True)
    for name in ("report.json", "eq.log", "run.log"):
        if os.path.exists(os.path.join(folder, name)):
            os.remove(os.path.join(folder, name))
    stage_inputs(reference, netlist, stages, folder)
    write_job(args, unit, folder)

    log(f"{unit}: proving the {kind} netlist {netlist}, log in {folder}/run.log")
    start = time.monotonic()
    with open(os.path.join(folder, "run.log"), "w") as run_log:
        status = subprocess.run(
            [args.checker, "--config", "job.yaml"], cwd=os.path.realpath(folder), stdout=run_log, stderr=subprocess.STDOUT
        ).returncode
    seconds = time.monotonic() - start
    result = RESULTS.get(status, f"exit {status}")

    # Take the verdict from the report, and refuse a pass that compared nothing
    report_path = os.path.join(folder, "report.json")
    if not os.path.isfile(report_path):
        return ("could not run" if status == 0 else result), "no report.json", seconds
    with open(report_path) as report_file:
        report = json.load(report_file)
    compared = report.get("counted", {}).get("outputs_compared", 0)
    detail = f"{report.get('verdict', '?')}, {compared} outputs compared"
    if status == 0 and (report.get("verdict") != "EQUIVALENT" or compared == 0):
        return "no answer", detail, seconds
    if status == 0:
        detail += f"; {report.get('claim', '')}"
    else:
        detail += f"; {report.get('why', '')}"
    return result, detail, seconds


def main():
    args = parse_args()
    kinds = []
    for item in args.netlist:
        kind, _, path = item.partition("=")
        if not path:
            sys.exit(f"eqcheck: expected KIND=PATH, got {item}")
        kinds.append((kind, path))
    args.boxes = {}
    for item in args.blackbox:
        unit, _, module = item.partition("=")
        if not module or unit not in args.units:
            sys.exit(f"eqcheck: expected UNIT=MODULE with a unit of --units, got {item}")
        args.boxes.setdefault(unit, []).append(module)

    # Give each unit its file list, module and parameters
    args.files, args.modules, args.parameters = per_unit(args, "--files"), {}, {}
    missing = [unit for unit in args.units if unit not in args.files]
    if missing:
        sys.exit(f"eqcheck: no --files for {' '.join(missing)}")
    for unit, module in per_unit(args, "--module").items():
        args.modules[unit] = module
    for unit in args.units:
        args.modules.setdefault(unit, unit)
    for item in args.parameter:
        unit, _, parameter = item.partition("=")
        if "=" not in parameter or unit not in args.units:
            sys.exit(f"eqcheck: expected UNIT=NAME=VALUE with a unit of --units, got {item}")
        args.parameters.setdefault(unit, []).append(parameter)

    rows = []
    for unit in args.units:
        reference = os.path.join(args.out, unit, "ref")
        boxes = " ".join(args.boxes.get(unit, []))
        log(f"{unit}: writing the reference in {reference}" + (f", black boxes {boxes}" if boxes else ""))
        failure = write_reference(args, unit, reference)
        for kind, pattern in kinds:
            netlist = pattern.format(unit=unit)
            if failure:
                rows.append((unit, kind, "no reference", failure, 0.0, netlist))
                continue
            result, detail, seconds = prove(args, unit, kind, netlist, reference)
            log(f"{unit}: {kind}: {result} in {seconds:.0f} s ({detail})")
            rows.append((unit, kind, result, detail, seconds, netlist))

    # Print the table and keep it with the details
    table = [f"{'unit':<16} {'netlist':<12} {'result':<16} {'time_s':>7}"]
    for unit, kind, result, _, seconds, _ in rows:
        table.append(f"{unit:<16} {kind:<12} {result:<16} {seconds:>7.0f}")
    details = ["", "Netlists and verdicts:"]
    for unit, kind, result, detail, _, netlist in rows:
        details.append(f"{unit} {kind}: {netlist}: {detail}")
    summary = os.path.join(args.out, "summary.txt")
    with open(summary, "w") as summary_file:
        summary_file.write("\n".join(table + details) + "\n")
    print("\n".join(table))
    log(f"table and verdicts in {summary}")
    failed = [row for row in rows if row[2] != "equivalent"]
    if failed:
        log(f"{len(failed)} of {len(rows)} proofs did not pass")
        return 1
    log(f"all {len(rows)} proofs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
