#!/usr/bin/env python3
"""Clock-gate tracing of synthesis-lint races."""

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict

RACE_TEXT = "clocks a block that reads registers of the same edge"
RACE_CODE = "SV-258"
GATE_MODULE = "gna_clock_gate"
REGISTER_TYPES = {"$dff", "$aldff", "$adff", "$dffe", "$sdff", "$sdffe", "$adffe", "$aldffe"}
REGISTERS_AND_GATES = REGISTER_TYPES | {GATE_MODULE}
BITWISE_TYPES = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf"}
CARRY_TYPES = {"$add", "$sub", "$neg", "$mul"}

# Cut the enable cones at registers and gates so that the traced netlist stays small
YOSYS_SCRIPT = """\
read_slang --top {top} --ignore-assertions --blackboxed-module {gate} -f {filelist}
hierarchy -top {top}
select -set gates t:{gate}
select -set enables @gates %ci1:+[en_i] @gates %d
select -set cone @enables %ci*:-{registers}[D,EN,CLK,SRST,ARST,AD,ALOAD,SET,CLR]:-{gate}[clk_i,en_i,test_en_i]
setattr -set keep 1 @gates
select -set keep @cone @gates %u
delete @keep %n t:* %i
opt_clean
write_json {json}
"""


def say(text):
    print(f"lint-gates: {text}", flush=True)


def fail(text):
    say(f"FAIL: {text}")
    sys.exit(1)


def parse_race(text):
    match = re.match(r"(\S+):(\d+): (\S+) " + RACE_TEXT, text)
    if not match:
        fail(f"unparsed race message: {text}")
    return match.group(1), int(match.group(2)), match.group(3)


def read_lint_log(path):
    if not os.path.isfile(path):
        fail(f"no lint log {path}; run the synthesis lint first")
    printed = []
    more = 0
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith(f"Warning: [{RACE_CODE}] "):
                printed.append(line[len(f"Warning: [{RACE_CODE}] "):])
            match = re.match(rf"Note: \[{RACE_CODE}\] (\d+) more like these", line)
            if match:
                more = int(match.group(1))
    return printed, len(printed) + more


def run(command, log_path):
    say("run: " + " ".join(command))
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        fail(f"exit code {status}, log in {log_path}")


def list_races(args):
    netlist = os.path.join(args.build, "reference.v")
    findings = os.path.join(args.build, "reference.found")
    run([args.synth_tool, "ref", "--top", args.top, "--blackbox", GATE_MODULE, "-o", netlist,
         "--findings", findings, "-f", args.filelist], os.path.join(args.build, "reference.log"))
    os.remove(netlist)
    races = []
    with open(findings) as handle:
        for line in handle:
            kind, _, text = line.rstrip("\n").partition(" ")
            if kind == "warning" and RACE_TEXT in text:
                races.append(text)
    return races


def check_declarations(races):
    for race in races:
        path, line, name = parse_race(race)
        with open(path) as handle:
            text = handle.read().splitlines()
        base = name.split(".")[-1]
        if line > len(text) or not re.search(rf"\b{re.escape(base)}\b", text[line - 1]):
            fail(f"{path}:{line} does not declare {base}")


def trace_netlist(args):
    json_path = os.path.join(args.build, "enable_cones.json")
    script_path = os.path.join(args.build, "enable_cones.ys")
    with open(script_path, "w") as handle:
        handle.write(YOSYS_SCRIPT.format(top=args.top, gate=GATE_MODULE, filelist=args.filelist,
                                         registers=",".join(sorted(REGISTER_TYPES)),
                                         json=json_path))
    run([args.yosys, "-q", "-l", os.path.join(args.build, "enable_cones.log"), script_path],
        os.path.join(args.build, "enable_cones.out"))
    with open(json_path) as handle:
        design = json.load(handle)
    return design["modules"][args.top]


def extended(bits, index, signed):
    if index < len(bits):
        return [bits[index]]
    if signed and bits:
        return [bits[-1]]
    return []


def cell_inputs(cell, port, index):
    kind = cell["type"]
    connections = cell["connections"]
    parameters = cell.get("parameters", {})
    inputs = [name for name, way in cell["port_directions"].items() if way == "input"]
    if kind in BITWISE_TYPES:
        found = []
        for name in inputs:
            signed = parameters.get(f"{name}_SIGNED", "0").strip("0") != ""
            found += extended(connections[name], index, signed)
        return found
    if kind in CARRY_TYPES:
        return [bit for name in inputs for bit in connections[name][:index + 1]]
    if kind == "$bwmux":
        return [connections[name][index] for name in ("A", "B", "S")]
    if kind == "$mux":
        return [connections["A"][index], connections["B"][index]] + connections["S"]
    if kind == "$pmux":
        width = len(connections["A"])
        cases = connections["B"][index::width]
        return [connections["A"][index]] + cases + connections["S"]
    if kind == "$memrd_v2":
        return connections["ADDR"] + connections["EN"]
    return [bit for name in inputs for bit in connections[name]]


def trace_cones(module):
    cells = module["cells"]

    # Map each bit to the cell output that drives it
    drivers = {}
    for name, cell in cells.items():
        for port, way in cell.get("port_directions", {}).items():
            if way == "output":
                for index, bit in enumerate(cell["connections"][port]):
                    if isinstance(bit, int):
                        drivers[bit] = (name, port, index)
    gates = sorted(name for name, cell in cells.items() if cell["type"] == GATE_MODULE)

    # Walk back from each enable to registers and gates
    cones = {}
    for gate in gates:
        registers = defaultdict(set)
        seen = set()
        stack = [bit for bit in cells[gate]["connections"]["en_i"] if isinstance(bit, int)]
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit not in drivers:
                continue
            name, port, index = drivers[bit]
            cell = cells[name]
            if cell["type"] in REGISTERS_AND_GATES:
                registers[name].add(bit)
                continue
            stack += [b for b in cell_inputs(cell, port, index) if isinstance(b, int)]
        cones[gate] = registers
    return gates, cones


def bit_names(module):
    names = defaultdict(list)
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                names[bit].append(name)
    return names


def explain(races, module, gates, cones):
    names = bit_names(module)
    cells = module["cells"]
    table = []
    for race in races:
        path, line, name = parse_race(race)
        places = defaultdict(set)
        for gate in gates:
            for register, bits in cones[gate].items():
                if path + ":" not in cells[register].get("attributes", {}).get("src", ""):
                    continue
                for bit in bits:
                    for net in names[bit]:
                        if net == name or net.endswith("." + name):
                            places[net].add(gate)
        table.append((path, line, name, places))
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lint-log", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--filelist", default="rtl/gna.f")
    parser.add_argument("--top", default="gna_top")
    parser.add_argument("--synth-tool", default="gatesyn")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    # Count the races of the lint run
    printed, total = read_lint_log(args.lint_log)
    say(f"lint log: {len(printed)} {RACE_CODE} shown, {total} in all")
    if total == 0:
        fail(f"no {RACE_CODE} in {args.lint_log}; the log or its format changed")

    # List every race from the findings of the reference build
    races = list_races(args)
    say(f"reference findings: {len(races)} {RACE_CODE}, {len(set(races))} distinct")
    if len(races) != total or len(set(races)) != total:
        fail(f"the findings list {len(races)} races, the lint counts {total}")
    if races[:len(printed)] != printed:
        fail("the findings do not begin with the races that the lint shows")
    check_declarations(races)

    # Trace the enable cones of the clock gates
    say("tracing the clock-gate enables with Yosys")
    module = trace_netlist(args)
    gates, cones = trace_cones(module)
    say(f"{len(gates)} clock gates: " + " ".join(gates))
    table = explain(races, module, gates, cones)

    # Report each race and the gates behind it
    report_path = os.path.join(args.build, "lint_gates.txt")
    unexplained = []
    per_gate = defaultdict(int)
    alone = defaultdict(int)
    with open(report_path, "w") as report:
        for path, line, name, places in table:
            reached = sorted(set().union(*places.values())) if places else []
            for gate in reached:
                per_gate[gate] += 1
            if len(reached) == 1:
                alone[reached[0]] += 1
            if not reached:
                unexplained.append(f"{path}:{line} {name}")
            report.write(f"{path}:{line} {name}\n")
            for net in sorted(places):
                report.write(f"    {net} -> {' '.join(sorted(places[net]))}\n")
            if not reached:
                report.write("    reaches no clock-gate enable\n")
        report.write("\nclock gate, races that reach its enable, races that reach no other\n")
        for gate in gates:
            report.write(f"{gate} {per_gate[gate]} {alone[gate]}\n")
    for gate in gates:
        say(f"{gate}: {per_gate[gate]} races, {alone[gate]} of them on this gate alone")
    say(f"report in {report_path}")
    if unexplained:
        for item in unexplained:
            say(f"not on a clock-gate enable: {item}")
        fail(f"{len(unexplained)} of {total} races reach no clock-gate enable")
    say(f"PASS: all {total} {RACE_CODE} registers reach a clock-gate enable")


if __name__ == "__main__":
    main()
